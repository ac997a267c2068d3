// Two-flop synchronizer for one level signal.
module fuj_sync #(
    parameter [0:0] RESET_VALUE = 1'b0
) (
    clk,
    rst_n,
    sy_d_i,
    sy_q_o
);
  input wire clk;
  input wire rst_n;
  input wire sy_d_i;
  output wire sy_q_o;

  reg sy_meta_q;
  reg sy_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_meta_q <= RESET_VALUE;
      sy_sync_q <= RESET_VALUE;
    end else begin
      sy_meta_q <= sy_d_i;
      sy_sync_q <= sy_meta_q;
    end
  end

  assign sy_q_o = sy_sync_q;
endmodule
