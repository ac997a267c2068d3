// Bound checker of the adaptation loop at the top: ownership, owner-only writes and phase answers.
module fuj_adapt_chk #(
    parameter int N_CHAIN = 8
) (
    input logic clk,
    input logic rst_n,
    input logic slot_clear,
    input logic owner_valid,
    input logic [2:0] owner_chain,
    input logic [1:0] owner_sb,
    input logic obs_edge,
    input logic orx_retune,
    input logic [2:0] orx_chain,
    input logic cap_start,
    input logic cap_done,
    input logic al_start,
    input logic al_done,
    input logic ca_start,
    input logic ca_done,
    input logic sv_start,
    input logic sv_done,
    input logic hw_wr_en,
    input logic sv_wr_valid,
    input logic coef_wr_valid,
    input logic [2:0] coef_wr_chain,
    input logic [1:0] coef_wr_sb,
    input logic [N_CHAIN-1:0] adv,
    input logic [N_CHAIN*2-1:0] reconfig
);

  // A phase runs inside one slot, and a slot lasts at most 65,535 cycles.
  localparam int ANSWER_LIMIT = 65536;

  // ONE OWNER
  ap_owner_range :
  assert property (@(posedge clk) disable iff (!rst_n) owner_valid |-> int'(owner_chain) < N_CHAIN);

  ap_owner_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {owner_valid, owner_chain, owner_sb}
  ) |-> slot_clear);

  ap_phase_needs_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_start || al_start || ca_start || sv_start) |-> owner_valid);

  // ORX RETUNE
  ap_retune_on_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      orx_retune
  ) |-> obs_edge && owner_valid && orx_chain == owner_chain && adv[owner_chain]);

  ap_retune_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      orx_retune
  ) |=> orx_retune ##1 !orx_retune);

  // OWNER-ONLY WRITES
  // The solver writes only inside the solve phase of its owner, so the gate
  // at the top drops a write only after a reconfiguration of the owner's pair
  // has stopped the slot.
  logic own_reconfig;
  logic own_reconfig_seen_q;

  assign own_reconfig = owner_valid && reconfig[2*int'(owner_chain)+int'(owner_sb[1])];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_reconfig_seen_q <= 1'b0;
    else if (slot_clear) own_reconfig_seen_q <= own_reconfig;
    else if (own_reconfig) own_reconfig_seen_q <= 1'b1;
  end

  ap_solver_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_wr_valid |-> owner_valid && coef_wr_chain == owner_chain && coef_wr_sb == owner_sb &&
      (hw_wr_en || own_reconfig_seen_q));

  ap_no_write_after_reconfig :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid |-> !own_reconfig && !own_reconfig_seen_q);

  ap_bus_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid |-> owner_valid && coef_wr_chain == owner_chain);

  // PHASE ANSWERS
  // Every start is answered by its done or by the next slot clear, and no
  // done comes without a start.
  logic [3:0] pend_q;  // capture, alignment, correlation, solve
  int wait_q[4];
  logic [3:0] start_v;
  logic [3:0] done_v;

  assign start_v = {sv_start, ca_start, al_start, cap_start};
  assign done_v  = {sv_done, ca_done, al_done, cap_done};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
      for (int i = 0; i < 4; i++) wait_q[i] <= 0;
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (slot_clear || done_v[i]) pend_q[i] <= 1'b0;
        else if (start_v[i]) pend_q[i] <= 1'b1;
        if (slot_clear || done_v[i] || start_v[i]) wait_q[i] <= 0;
        else if (pend_q[i]) wait_q[i] <= wait_q[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_phase
    ap_done_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) done_v[i] |-> pend_q[i] || slot_clear);

    ap_start_answered :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[i] < ANSWER_LIMIT);

    ap_one_start :
    assert property (@(posedge clk) disable iff (!rst_n) start_v[i] |-> !pend_q[i]);
  end
endmodule
