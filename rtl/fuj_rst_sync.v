// Reset synchronizer with asynchronous assertion and two-flop release.
module fuj_rst_sync (
    clk,
    rst_n_i,
    rst_n_o
);
  input wire clk;
  input wire rst_n_i;
  output wire rst_n_o;

  reg rs_meta_q;
  reg rs_sync_q;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rs_meta_q <= 1'b0;
      rs_sync_q <= 1'b0;
    end else begin
      rs_meta_q <= 1'b1;
      rs_sync_q <= rs_meta_q;
    end
  end

  assign rst_n_o = rs_sync_q;
endmodule
