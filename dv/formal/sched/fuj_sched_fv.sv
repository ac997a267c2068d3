// Formal harness of the scheduler: free adaptation units and register inputs, immediate assertions.
module fuj_sched_fv #(
    parameter integer N_CHAIN = 4,
    parameter integer FRAME_SLOTS = 8,
    parameter integer SLOT_LEN_W = 6,
    parameter integer SLOT_MIN = 4,
    parameter integer SLOT_MAX = 40,
    parameter integer SLOT_LEN_RESET = 2,
    parameter integer SLOT_GUARD = 2,
    parameter integer WD_W = 3,
    parameter integer WD_LIMIT = 5
) (
    input wire clk,
    input wire rst_n,
    input wire mode_i,
    input wire [5:0] frame_len_i,
    input wire [16:0] slot_len_i,
    input wire [FRAME_SLOTS*4-1:0] frame_table_i,
    input wire frame_commit_pend_i,
    input wire [N_CHAIN*1137-1:0] adapt_cfg_i,
    input wire [N_CHAIN-1:0] adapt_en_i,
    input wire [N_CHAIN*4-1:0] sb_en_i,
    input wire [N_CHAIN*4-1:0] sw_touch_i,
    input wire [N_CHAIN-1:0] quar_release_i,
    input wire [N_CHAIN-1:0] beat_i,
    input wire [N_CHAIN*2-1:0] reconfig_i,
    input wire [N_CHAIN*2-1:0] closed_i,
    input wire obs_edge_i,
    input wire orx_lost_i,
    input wire cap_done_i,
    input wire [3:0] cap_outcome_i,
    input wire al_done_i,
    input wire [3:0] al_outcome_i,
    input wire [47:0] al_energy_i,
    input wire ca_done_i,
    input wire [3:0] ca_outcome_i,
    input wire [47:0] ca_res_i,
    input wire [47:0] ca_energy_i,
    input wire sv_done_i,
    input wire [3:0] sv_outcome_i
);
  localparam [3:0] OUT_UPDATE = 4'd0;
  localparam [3:0] OUT_STREAM_GAP = 4'd3;
  localparam [3:0] OUT_ORX_TIMEOUT = 4'd6;
  localparam [3:0] OUT_ROLLBACK = 4'd13;
  localparam [2:0] CHAINS = N_CHAIN;
  localparam [4:0] LAST_IDX = FRAME_SLOTS - 1;

  wire commit_done;
  wire [4:0] slot_idx;
  wire owner_valid;
  wire [2:0] owner_chain;
  wire [1:0] owner_sb;
  wire [N_CHAIN-1:0] adapt_active;
  wire [N_CHAIN*4-1:0] hw_swap;
  wire [N_CHAIN*4-1:0] rollback;
  wire [N_CHAIN*4-1:0] provisional;
  wire [N_CHAIN*9-1:0] last_outcome;
  wire retune;
  wire [2:0] orx_chain;
  wire [15:0] orx_tune;
  wire [15:0] orx_settle;
  wire slot_clear;
  wire cap_start;
  wire al_start;
  wire ca_start;
  wire sv_start;
  wire hw_wr_en;

  fuj_sched #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .FIFTH_EN(1),
      .SLOT_LEN_W(SLOT_LEN_W),
      .SLOT_LEN_RESET(SLOT_LEN_RESET),
      .SLOT_GUARD(SLOT_GUARD),
      .WD_W(WD_W),
      .WD_WAIT(WD_LIMIT),
      .WD_CAPTURE(WD_LIMIT),
      .WD_ALIGN(WD_LIMIT),
      .WD_CORR(WD_LIMIT),
      .WD_SOLVE(WD_LIMIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sc_mode_i(mode_i),
      .sc_frame_len_i(frame_len_i),
      .sc_slot_len_i(slot_len_i),
      .sc_frame_table_i(frame_table_i),
      .sc_frame_commit_pend_i(frame_commit_pend_i),
      .sc_frame_commit_done_o(commit_done),
      .sc_slot_idx_o(slot_idx),
      .sc_owner_valid_o(owner_valid),
      .sc_owner_chain_o(owner_chain),
      .sc_owner_sb_o(owner_sb),
      .sc_adapt_cfg_i(adapt_cfg_i),
      .sc_adapt_en_i(adapt_en_i),
      .sc_sb_en_i(sb_en_i),
      .sc_sw_touch_i(sw_touch_i),
      .sc_quar_release_i(quar_release_i),
      .sc_adapt_active_o(adapt_active),
      .sc_quarantined_o(),
      .sc_provisional_o(provisional),
      .sc_irq_evt_o(),
      .sc_last_outcome_o(last_outcome),
      .sc_fail_cnt_o(),
      .sc_res_power_o(),
      .sc_ref_energy_o(),
      .sc_update_cnt_o(),
      .sc_beat_i(beat_i),
      .sc_reconfig_i(reconfig_i),
      .sc_closed_i(closed_i),
      .sc_hw_swap_o(hw_swap),
      .sc_rollback_o(rollback),
      .sc_obs_edge_i(obs_edge_i),
      .sc_orx_lost_i(orx_lost_i),
      .sc_orx_retune_o(retune),
      .sc_orx_chain_o(orx_chain),
      .sc_orx_tune_o(orx_tune),
      .sc_orx_settle_o(orx_settle),
      .sc_slot_clear_o(slot_clear),
      .sc_cap_start_o(cap_start),
      .sc_cap_done_i(cap_done_i),
      .sc_cap_outcome_i(cap_outcome_i),
      .sc_al_start_o(al_start),
      .sc_al_done_i(al_done_i),
      .sc_al_outcome_i(al_outcome_i),
      .sc_al_energy_i(al_energy_i),
      .sc_ca_start_o(ca_start),
      .sc_ca_done_i(ca_done_i),
      .sc_ca_outcome_i(ca_outcome_i),
      .sc_ca_res_i(ca_res_i),
      .sc_ca_energy_i(ca_energy_i),
      .sc_sv_start_o(sv_start),
      .sc_sv_done_i(sv_done_i),
      .sc_sv_outcome_i(sv_outcome_i),
      .sc_hw_wr_en_o(hw_wr_en)
  );

  // RESET AND INPUT RANGES
  // Reset is held in the first cycle only. The slot length range is cut down
  // to SLOT_MIN..SLOT_MAX with a timer of SLOT_LEN_W bits; the register file
  // enforces 16384..65535 in the product.
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);
    assume (slot_len_i >= SLOT_MIN && slot_len_i <= SLOT_MAX);
    assume (frame_len_i >= 1 && frame_len_i <= FRAME_SLOTS);
  end

  // SHADOW OF THE PREVIOUS CYCLE
  reg past_q = 1'b0;
  reg first_slot_q = 1'b1;
  reg [5:0] owner_q = 6'd0;
  reg clear_q = 1'b0;
  reg [N_CHAIN*4-1:0] flips_q = 0;
  reg flip_owner_ok_q = 1'b0;
  reg commit_q = 1'b0;
  reg [16:0] slot_len_q = 0;
  reg [FRAME_SLOTS*4-1:0] table_in_q = 0;
  reg mode_in_q = 1'b0;
  reg [5:0] frame_len_in_q = 0;
  reg [N_CHAIN*4-1:0] sb_en_q = 0;
  reg [34:0] orx_q = 0;
  reg [1:0] retune_run_q = 2'd0;

  wire [5:0] owner_now = {owner_valid, owner_chain, owner_sb};
  wire [N_CHAIN*4-1:0] flips = hw_swap | rollback;
  wire [N_CHAIN*4-1:0] owner_field = owner_valid ? (4'hf << (4 * owner_chain)) : 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      past_q <= 1'b0;
    end else begin
      past_q <= 1'b1;
    end
    owner_q <= owner_now;
    clear_q <= slot_clear;
    flips_q <= flips;
    flip_owner_ok_q <= (flips & ~owner_field) == 0;
    commit_q <= commit_done;
    slot_len_q <= slot_len_i;
    table_in_q <= frame_table_i;
    mode_in_q <= mode_i;
    frame_len_in_q <= frame_len_i;
    sb_en_q <= sb_en_i;
    orx_q <= {orx_chain, orx_tune, orx_settle};
    retune_run_q <= retune ? ((retune_run_q == 2'd3) ? 2'd3 : retune_run_q + 2'd1) : 2'd0;
  end

  // FRAME MODEL
  // Active frame copy, slot index and slot length, loaded from the inputs
  // of the cycle in which the scheduler reports the frame commit.
  reg [FRAME_SLOTS*4-1:0] table_m = 0;
  reg mode_m = 1'b0;
  reg [5:0] frame_len_m = FRAME_SLOTS;
  reg [16:0] len_active_m = SLOT_LEN_RESET;
  reg [16:0] len_cur_m = SLOT_LEN_RESET;
  reg [4:0] idx_m = 5'd0;
  reg [16:0] cnt_m = 17'd0;

  wire frame_wrap = ({1'b0, idx_m} + 6'd1 >= frame_len_m) || (idx_m == LAST_IDX);
  wire [4:0] idx_n = frame_wrap ? 5'd0 : idx_m + 5'd1;
  wire [FRAME_SLOTS*4-1:0] table_n = commit_q ? table_in_q : table_m;
  wire mode_n = commit_q ? mode_in_q : mode_m;
  wire [16:0] len_n = commit_q ? slot_len_q : len_active_m;
  wire [32*4-1:0] table_pad = {{((32 - FRAME_SLOTS) * 4) {1'b0}}, table_n};
  wire [3:0] entry_n = table_pad[4*idx_n+:4];

  always @(posedge clk) begin
    if (!rst_n) begin
      table_m <= 0;
      mode_m <= 1'b0;
      frame_len_m <= FRAME_SLOTS;
      len_active_m <= SLOT_LEN_RESET;
      len_cur_m <= SLOT_LEN_RESET;
      idx_m <= 5'd0;
      cnt_m <= 17'd0;
      first_slot_q <= 1'b1;
    end else if (slot_clear) begin
      cnt_m <= 17'd1;
      first_slot_q <= 1'b0;
      if (!first_slot_q) begin
        idx_m   <= idx_n;
        table_m <= table_n;
        mode_m  <= mode_n;
        if (commit_q) frame_len_m <= frame_len_in_q;
        len_active_m <= len_n;
        len_cur_m <= len_n;
      end
    end else begin
      cnt_m <= cnt_m + 17'd1;
    end
  end

  // PHASE MODEL
  // ph counts the unit starts of the slot, ok_q holds a successful answer
  // of the unit started last.
  reg [2:0] ph_q = 3'd0;
  reg ok_q = 1'b0;
  reg retuned_q = 1'b0;

  wire [3:0] starts = {cap_start, al_start, ca_start, sv_start};
  wire any_start = |starts;
  wire unit_ok = (ph_q == 3'd1 && cap_done_i && cap_outcome_i == OUT_UPDATE) ||
      (ph_q == 3'd2 && al_done_i && al_outcome_i == OUT_UPDATE) ||
      (ph_q == 3'd3 && ca_done_i && ca_outcome_i == OUT_UPDATE);

  always @(posedge clk) begin
    if (!rst_n || slot_clear) begin
      ph_q <= 3'd0;
      ok_q <= 1'b0;
      retuned_q <= 1'b0;
    end else begin
      if (any_start) begin
        ph_q <= ph_q + 3'd1;
        ok_q <= 1'b0;
      end else if (unit_ok) begin
        ok_q <= 1'b1;
      end
      if (retune && retune_run_q == 2'd1) retuned_q <= 1'b1;
    end
  end

  // RETUNE WAIT MODEL
  // Wait cycles are slot cycles 1 to WD_LIMIT, and the limit cycle follows.
  // A slot counts only when no observation reset or reconfiguration falls in
  // it and the guard point lies well after the limit cycle.
  reg w_edge_q = 1'b0;
  reg w_hit_q = 1'b0;
  reg w_clean_q = 1'b0;
  reg w_limit_q = 1'b0;  // the wait of this slot reached its limit
  reg [3:0] w_expect_q = 4'd0;
  reg [1:0] w_chain_q = 2'd0;

  wire w_cycle = !slot_clear && cnt_m >= 17'd1 && cnt_m <= WD_LIMIT;
  wire w_limit_cycle = owner_valid && !slot_clear && cnt_m == WD_LIMIT + 1;
  wire w_owner_beat = beat_i[owner_chain[1:0]];
  wire w_owner_prov = provisional[4*owner_chain[1:0]+owner_sb];
  wire [3:0] w_seen = last_outcome[9*w_chain_q+:4];

  always @(posedge clk) begin
    if (!rst_n || slot_clear) begin
      w_edge_q <= 1'b0;
      w_hit_q <= 1'b0;
      w_limit_q <= 1'b0;
      w_clean_q <= !(orx_lost_i || |reconfig_i || |closed_i);
      w_chain_q <= owner_chain[1:0];
    end else begin
      if (w_cycle && obs_edge_i) w_edge_q <= 1'b1;
      if (w_cycle && obs_edge_i && w_owner_beat) w_hit_q <= 1'b1;
      if (orx_lost_i || |reconfig_i || |closed_i) w_clean_q <= 1'b0;
      if (w_limit_cycle) begin
        w_limit_q <= !w_hit_q && len_cur_m >= WD_LIMIT + SLOT_GUARD + 4;
        w_expect_q <= w_edge_q ? OUT_STREAM_GAP : (w_owner_prov ? OUT_ROLLBACK : OUT_ORX_TIMEOUT);
      end
    end
  end

`ifdef FUJ_FV_WAIT
  // RETUNE WAIT OUTCOME
  // Checked in the clear cycle of the next slot, from LAST_OUTCOME.
  always @(posedge clk) begin
    if (rst_n && past_q && !first_slot_q && slot_clear && w_limit_q && w_clean_q) begin
      assert (w_seen == w_expect_q);
    end
  end

  // SLOT TIMER HELPERS
  // The slot timer and length registers are read by hierarchical name
  // (read_slang only) and tied to the frame model, so that every induction
  // trace longer than one slot starts a slot with the sequencer cleared.
  wire [SLOT_LEN_W-1:0] rtl_len = dut.u_frame.sf_slot_len_q;
  wire [SLOT_LEN_W-1:0] rtl_cnt = dut.u_frame.sf_cnt_q;
  wire rtl_end = dut.u_frame.sf_end_q;
  wire rtl_guard = dut.u_frame.sf_guard_q;
  wire [SLOT_LEN_W:0] rtl_cnt_guard = {1'b0, rtl_cnt} + SLOT_GUARD;

  always @(posedge clk) begin
    if (rst_n && past_q) begin
      assert (len_active_m == SLOT_LEN_RESET || (len_active_m >= SLOT_MIN && len_active_m <= SLOT_MAX));
      assert (len_cur_m == SLOT_LEN_RESET || (len_cur_m >= SLOT_MIN && len_cur_m <= SLOT_MAX));
      assert (slot_clear || len_cur_m == {{(17 - SLOT_LEN_W) {1'b0}}, rtl_len});
      assert (slot_clear || len_active_m == {{(17 - SLOT_LEN_W) {1'b0}}, rtl_len});
      assert (slot_clear || cnt_m == {{(17 - SLOT_LEN_W) {1'b0}}, rtl_cnt});
      assert (slot_clear || cnt_m < len_cur_m);
      assert (!slot_clear || rtl_cnt == {SLOT_LEN_W{1'b0}});
      assert (rtl_end == (rtl_cnt == rtl_len - 1'b1));
      assert (rtl_guard == (rtl_cnt_guard >= {1'b0, rtl_len}));
    end
  end
`endif

`ifdef FUJ_FV_OWN
  // EXCLUSIVE OWNERSHIP AND PHASE ORDER
  always @(posedge clk) begin
    if (rst_n && past_q) begin
      assert (!owner_valid || owner_chain < CHAINS);
      assert (owner_now == owner_q || slot_clear);
      assert (!(retune || any_start || hw_wr_en) || owner_valid);
      assert (!(retune || any_start || hw_wr_en) || orx_chain == owner_chain);
      assert ({orx_chain, orx_tune, orx_settle} == orx_q || clear_q);
      assert (!slot_clear || !(retune || any_start || hw_wr_en));
      assert ((starts & (starts - 4'd1)) == 4'd0);
      assert (!cap_start || (ph_q == 3'd0 && retuned_q && !retune));
      assert (!al_start || (ph_q == 3'd1 && ok_q));
      assert (!ca_start || (ph_q == 3'd2 && ok_q));
      assert (!sv_start || (ph_q == 3'd3 && ok_q));
      assert (!hw_wr_en || ph_q == 3'd4 || sv_start);
      assert (!(retune && retune_run_q == 2'd2));
      assert (!(!retune && retune_run_q == 2'd1));
      assert (flips_q == 0 || (slot_clear && flip_owner_ok_q));
      assert ((rollback & ~provisional) == 0);
      assert ((hw_swap & ~(owner_field & (1 << (4 * owner_chain + owner_sb)))) == 0);
    end
  end
`endif

`ifdef FUJ_FV_COVER
  // REACHABILITY
  // A slot that commits an update, one that rolls one back and a solver
  // start show that the properties are not met vacuously.
  always @(posedge clk) begin
    if (rst_n && past_q) begin
      cover (sv_start);
      cover (|hw_swap);
      cover (|rollback);
      cover (slot_clear && w_limit_q && w_clean_q && w_expect_q == OUT_STREAM_GAP);
      cover (slot_clear && w_limit_q && w_clean_q && w_expect_q == OUT_ORX_TIMEOUT);
    end
  end
`endif

`ifdef FUJ_FV_LEN
  // SLOT LENGTH, FAULTED SLOTS INCLUDED
  // fault_q marks a slot in which a unit failed, hung past its watchdog, the
  // observation side was lost or the owner's pair was reconfigured.
  reg fault_q = 1'b0;
  wire unit_fail = (cap_done_i && cap_outcome_i != OUT_UPDATE) ||
      (al_done_i && al_outcome_i != OUT_UPDATE) || (ca_done_i && ca_outcome_i != OUT_UPDATE) ||
      (sv_done_i && sv_outcome_i != OUT_UPDATE);
  wire fault_now = owner_valid && (unit_fail || orx_lost_i || |reconfig_i || |closed_i ||
      cnt_m > WD_LIMIT);

  always @(posedge clk) begin
    if (!rst_n || slot_clear) fault_q <= 1'b0;
    else if (fault_now) fault_q <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && past_q && !first_slot_q) begin
      assert (!slot_clear || cnt_m == len_cur_m);
      assert (!slot_clear || !fault_q || cnt_m == len_cur_m);
      assert (slot_clear || cnt_m < len_cur_m);
      assert (!slot_clear || slot_idx == idx_n);
      assert (slot_clear || slot_idx == idx_m);
      assert (!commit_q || (slot_clear && frame_wrap));
    end
  end
`endif

`ifdef FUJ_FV_COUNT
  // STRICT MODE SLOT COUNT
  // A chain is ready for a slot when its adaptation is active after the
  // boundary and it had an enabled sub-band in the boundary cycle.
  wire [2:0] entry_chain = entry_n[2:0];
  wire entry_ok = entry_n[3] && entry_chain < CHAINS;
  wire entry_ready = entry_ok && adapt_active[entry_chain[1:0]] && |sb_en_q[4*entry_chain[1:0]+:4];

  reg [3:0] got_q[0:N_CHAIN-1];
  reg [3:0] due_q[0:N_CHAIN-1];
  reg [N_CHAIN-1:0] missed_q = 0;
  integer c;

  initial begin
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      got_q[c] = 4'd0;
      due_q[c] = 4'd0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && past_q && !first_slot_q && slot_clear && !mode_n) begin
      assert (owner_valid == entry_ready);
      assert (!owner_valid || owner_chain == entry_chain);
    end
    // count per frame, checked when the next frame starts
    if (rst_n && past_q && !first_slot_q && slot_clear && idx_n == 5'd0 && !mode_m) begin
      for (c = 0; c < N_CHAIN; c = c + 1) begin
        assert (missed_q[c] || got_q[c] == due_q[c]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      missed_q <= 0;
      for (c = 0; c < N_CHAIN; c = c + 1) begin
        got_q[c] <= 4'd0;
        due_q[c] <= 4'd0;
      end
    end else if (slot_clear && !first_slot_q) begin
      for (c = 0; c < N_CHAIN; c = c + 1) begin
        if (idx_n == 5'd0) begin
          got_q[c] <= (owner_valid && owner_chain == c) ? 4'd1 : 4'd0;
          due_q[c] <= (entry_ok && entry_chain == c) ? 4'd1 : 4'd0;
          missed_q[c] <= entry_ok && entry_chain == c && !entry_ready;
        end else begin
          if (owner_valid && owner_chain == c) got_q[c] <= got_q[c] + 4'd1;
          if (entry_ok && entry_chain == c) due_q[c] <= due_q[c] + 4'd1;
          if (entry_ok && entry_chain == c && !entry_ready) missed_q[c] <= 1'b1;
        end
      end
    end
  end
`endif
endmodule
