// Marker of the clk_dp cycles that start on a rising clk_obs edge.
module fuj_obs_edge (
    clk_obs,
    clk_dp,
    rst_dp_n,
    oe_edge_o
);
  input wire clk_obs;
  input wire clk_dp;
  input wire rst_dp_n;
  output wire oe_edge_o;

  // OBSERVATION SIDE TOGGLE
  // Reset with the datapath, not the observation side, because an observation
  // reset would change the toggle at any instant and mark a cycle without an
  // edge. The release is timed at the 2:1 edge relation like the data paths.
  reg oe_toggle_q;

  always @(posedge clk_obs or negedge rst_dp_n) begin
    if (!rst_dp_n) oe_toggle_q <= 1'b0;
    else oe_toggle_q <= ~oe_toggle_q;
  end

  // DATAPATH SIDE
  // Timed crossing without a synchronizer. At a common edge the copy takes the
  // toggle from before that edge, so the two differ exactly in the cycle that
  // a clk_obs edge starts.
  reg oe_toggle_dp_q;

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) oe_toggle_dp_q <= 1'b0;
    else oe_toggle_dp_q <= oe_toggle_q;
  end

  assign oe_edge_o = oe_toggle_q ^ oe_toggle_dp_q;
endmodule
