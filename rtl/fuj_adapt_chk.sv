// Bound checker of the adaptation loop at the top: ownership, owner-only writes and phase answers.
module fuj_adapt_chk #(
    parameter int N_CHAIN = 8
) (
    input logic clk,
    input logic clk_obs,
    input logic rst_n,
    input logic slot_clear,
    input logic owner_valid,
    input logic [2:0] owner_chain,
    input logic [1:0] owner_sb,
    input logic obs_edge,
    input logic orx_retune,
    input logic [2:0] orx_chain,
    input logic [15:0] orx_tune,
    input logic [15:0] orx_settle,
    input logic [15:0] slot_tune,  // the adaptation unit's copy of the slot
    input logic [15:0] slot_settle,
    input logic cap_start,
    input logic cap_done,
    input logic [3:0] cap_outcome,
    input logic ref_end,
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
    input logic [N_CHAIN-1:0] stall,
    input logic [N_CHAIN-1:0] tap_valid,
    input logic [N_CHAIN*2-1:0] reconfig
);

  // A phase runs inside one slot, and a slot lasts at most 65,535 cycles.
  localparam int ANSWER_LIMIT = 65536;
  localparam logic [3:0] OUT_UPDATE = 4'd0;
  localparam logic [3:0] OUT_STREAM_GAP = 4'd3;
  // The fourth beat after the last reference beat leaves m_axis 46 cycles
  // after the capture writes the last reference beat.
  localparam int STALL_TAIL = 46;
  // The capture phase ends two cycles after a gap, and its done follows.
  localparam int GAP_TO_DONE = 3;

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

  // SLOT SETTINGS
  ap_retune_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      orx_retune |-> orx_tune == slot_tune && orx_settle == slot_settle)
  else $error("adapt: ORx tuned with settings other than the slot copy of the adaptation unit");

  // CLK_OBS EDGES
  // The checker times clk_obs itself instead of trusting the edge marker. Both
  // edge times are stored by nonblocking assignment and compared in sampled
  // values, so the order in which a simulator runs the two clocks' processes
  // in a common time step cannot change the result.
  realtime obs_rise_q;  // last rising clk_obs edge
  realtime dp_rise_q;  // rising clk edge that started this cycle
  logic live_q;  // this cycle started out of reset

  wire obs_starts_cycle = obs_rise_q == dp_rise_q;

  always_ff @(posedge clk_obs) obs_rise_q <= $realtime;

  always_ff @(posedge clk) dp_rise_q <= $realtime;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // The reset release reaches the marker's toggle at the common edge, so a
  // clk_obs edge that starts the first cycle out of reset is not marked.
  ap_edge_marker :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> obs_edge == obs_starts_cycle)
  else $error("adapt: edge marker differs from the rising clk_obs edges");

  // ORX RETUNE
  ap_retune_on_obs_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(orx_retune) |-> obs_starts_cycle)
  else $error("adapt: orx_retune rose in a cycle that no rising clk_obs edge starts");

  ap_retune_on_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      orx_retune
  ) |-> obs_edge && owner_valid && orx_chain == owner_chain && adv[owner_chain]);

  ap_retune_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      orx_retune
  ) |=> orx_retune ##1 !orx_retune);

  // STREAM WATCH
  // Stalls count from the retune's first cycle to the end of the tail, idle
  // beats at the capture tap from the next cycle to the last reference beat.
  logic retune_q;
  logic watch_stall_q;
  logic watch_idle_q;
  int tail_q;
  logic gap_seen_q;
  int gap_age_q;  // cycles since the first gap of the slot

  wire retune_rise = orx_retune && !retune_q;
  wire stall_on = retune_rise || watch_stall_q;
  wire idle_on = watch_idle_q && !ref_end;
  wire own_adv = adv[owner_chain];
  wire own_stall = stall[owner_chain];
  wire own_valid = tap_valid[owner_chain];
  wire gap_now = owner_valid && ((stall_on && (!own_adv || own_stall)) ||
      (idle_on && own_adv && !own_valid));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retune_q <= 1'b0;
    else retune_q <= orx_retune;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_stall_q <= 1'b0;
      watch_idle_q <= 1'b0;
      tail_q <= 0;
      gap_seen_q <= 1'b0;
      gap_age_q <= 0;
    end else if (slot_clear) begin
      watch_stall_q <= 1'b0;
      watch_idle_q <= 1'b0;
      tail_q <= 0;
      gap_seen_q <= 1'b0;
      gap_age_q <= 0;
    end else begin
      if (retune_rise) watch_stall_q <= 1'b1;
      else if (tail_q == 1) watch_stall_q <= 1'b0;
      if (retune_rise) watch_idle_q <= 1'b1;
      else if (ref_end) watch_idle_q <= 1'b0;
      if (ref_end) tail_q <= STALL_TAIL;
      else if (tail_q != 0) tail_q <= tail_q - 1;
      if (gap_now) gap_seen_q <= 1'b1;
      if (gap_seen_q || gap_now) gap_age_q <= gap_age_q + 1;
    end
  end

  ap_gap_ends_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done && gap_seen_q && gap_age_q >= GAP_TO_DONE |-> cap_outcome == OUT_STREAM_GAP)
  else $error("adapt: capture phase ended with outcome %0d after a stream gap", cap_outcome);

  ap_stream_gap_needs_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done && cap_outcome == OUT_STREAM_GAP |-> gap_seen_q && gap_age_q >= GAP_TO_DONE)
  else $error("adapt: STREAM_GAP without a gap in the stream watch");

  ap_watch_before_capture_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done && cap_outcome == OUT_UPDATE |-> !watch_stall_q && !watch_idle_q)
  else $error("adapt: capture phase passed before the stream watch ended");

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

  // A solve that outlives its phase is aborted, so it neither writes nor
  // answers once the write enable has fallen.
  ap_solver_done_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n) sv_done |-> hw_wr_en);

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
