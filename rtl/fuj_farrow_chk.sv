// Bound checker of the Farrow stage: sample count, stalls and slot clear.
module fuj_farrow_chk (
    input logic clk,
    input logic rst_n,
    input logic slot_clear,
    input logic fa_valid_i,
    input logic fa_ready_o,
    input logic [95:0] fa_phi_i,
    input logic [31:0] fa_err_i,
    input logic fa_last_i,
    input logic fa_valid_o,
    input logic fa_ready_i,
    input logic [95:0] fa_phi_o,
    input logic [31:0] fa_err_o,
    input logic fa_last_o
);

  localparam int DEPTH = 5;  // pipeline stages

  int inside_q;  // samples taken and not yet delivered

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inside_q <= 0;
    else if (slot_clear) inside_q <= 0;
    else inside_q <= inside_q + int'(fa_valid_i && fa_ready_o) - int'(fa_valid_o && fa_ready_i);
  end

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q >= 0 && inside_q <= DEPTH)
  else $error("farrow: %0d samples inside a %0d-stage pipeline", inside_q, DEPTH);

  // At power-up the stage is cleared only by the first edge inside the reset.
  // The flag starts at zero so that the check waits for that edge.
  /* verilator lint_off PROCASSINIT */
  logic reset_edge_q = 1'b0;  // an edge has been seen inside the reset
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) reset_edge_q <= !rst_n;

  a_no_take_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_q |-> !fa_ready_o)
  else $error("farrow: input ready during reset");

  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) slot_clear |=> !fa_valid_o)
  else $error("farrow: output valid after slot_clear");

  a_no_take_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) slot_clear |-> !fa_ready_o)
  else $error("farrow: input taken during slot_clear");

  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n || slot_clear)
    fa_valid_o && !fa_ready_i |=> fa_valid_o && $stable(
      fa_phi_o
  ) && $stable(
      fa_err_o
  ) && $stable(
      fa_last_o
  ))
  else $error("farrow: output changed or withdrawn while waiting for ready");

  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n || slot_clear)
    fa_valid_i && !fa_ready_o |=> fa_valid_i && $stable(
      fa_phi_i
  ) && $stable(
      fa_err_i
  ) && $stable(
      fa_last_i
  ))
  else $error("farrow: input sample changed or withdrawn while waiting for ready");

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) fa_valid_o && !fa_ready_i);

endmodule
