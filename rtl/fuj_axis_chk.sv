// AXI4-Stream rules on one port.
module fuj_axis_chk #(
    parameter int DATA_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic tvalid,
    input logic tready,
    input logic [DATA_W-1:0] tdata
);

  // HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("tvalid dropped before the handshake");

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(tdata))
  else $error("tdata changed while stalled");

  // KNOWN CONTROLS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("tvalid is X out of reset");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("tready is X out of reset");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(tdata))
  else $error("tdata is X in a valid beat");
endmodule
