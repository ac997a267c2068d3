// Bound checker of the scheduler: ownership, slot timing, strict slot counts and phase order.
module fuj_sched_chk #(
    parameter int N_CHAIN = 8,
    parameter int FRAME_SLOTS = 32,
    parameter int FIFTH_EN = 1,
    parameter int SLOT_LEN_RESET = 40960
) (
    input logic clk,
    input logic rst_n,
    input logic slot_end,
    input logic slot_clear,
    input logic [4:0] slot_idx,
    input logic owner_valid,
    input logic [2:0] owner_chain,
    input logic mode_i,
    input logic [5:0] frame_len_i,
    input logic [16:0] slot_len_i,
    input logic [FRAME_SLOTS*4-1:0] frame_table_i,
    input logic commit_done,
    input logic [N_CHAIN-1:0] adapt_active,
    input logic [N_CHAIN*4-1:0] sb_en_i,
    input logic orx_retune,
    input logic [2:0] orx_chain,
    input logic cap_start,
    input logic cap_done,
    input logic [3:0] cap_outcome,
    input logic al_start,
    input logic al_done,
    input logic [3:0] al_outcome,
    input logic ca_start,
    input logic ca_done,
    input logic [3:0] ca_outcome,
    input logic sv_start,
    input logic hw_wr_en,
    input logic [N_CHAIN*4-1:0] hw_swap,
    input logic [N_CHAIN*4-1:0] rollback
);

  `include "fuj_dpd_defs.vh"

  localparam logic [3:0] OUT_UPDATE = 4'd0;
  localparam logic [3:0] SB_BUILT = (FIFTH_EN != 0) ? 4'b1111 : 4'b0011;

  // RESET RELEASE
  logic live_q;
  logic first_q;  // first slot after reset, no previous slot to check

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // FRAME MODEL
  logic [FRAME_SLOTS*4-1:0] table_q;
  logic mode_q;
  logic [5:0] frame_len_q;
  logic [16:0] len_active_q;
  logic [16:0] len_cur_q;
  logic [4:0] idx_q;
  int cnt_q;
  logic commit_q;
  logic [FRAME_SLOTS*4-1:0] table_in_q;
  logic mode_in_q;
  logic [5:0] frame_len_in_q;
  logic [16:0] slot_len_in_q;
  logic [N_CHAIN*4-1:0] sb_en_q;

  wire frame_wrap = (int'(idx_q) + 1 >= int'(frame_len_q)) || (int'(idx_q) == FRAME_SLOTS - 1);
  wire [4:0] idx_n = frame_wrap ? 5'd0 : idx_q + 5'd1;
  wire [FRAME_SLOTS*4-1:0] table_n = commit_q ? table_in_q : table_q;
  wire mode_n = commit_q ? mode_in_q : mode_q;
  wire [16:0] len_n = commit_q ? slot_len_in_q : len_active_q;
  wire [32*4-1:0] table_pad = (32 * 4)'(table_n);
  wire [3:0] entry_n = table_pad[4*idx_n+:4];
  wire [2:0] entry_chain = entry_n[2:0];
  wire entry_ok = entry_n[3] && int'(entry_chain) < N_CHAIN;
  logic entry_ready;

  always_comb begin
    entry_ready = 1'b0;
    for (int c = 0; c < N_CHAIN; c++) begin
      if (entry_ok && int'(entry_chain) == c)
        entry_ready = adapt_active[c] && |(sb_en_q[4*c+:4] & SB_BUILT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
      mode_q <= 1'b0;
      frame_len_q <= 6'(FRAME_SLOTS);
      len_active_q <= 17'(SLOT_LEN_RESET);
      len_cur_q <= 17'(SLOT_LEN_RESET);
      idx_q <= '0;
      cnt_q <= 0;
      first_q <= 1'b1;
      commit_q <= 1'b0;
      table_in_q <= '0;
      mode_in_q <= 1'b0;
      frame_len_in_q <= '0;
      slot_len_in_q <= '0;
      sb_en_q <= '0;
    end else begin
      commit_q <= commit_done;
      table_in_q <= frame_table_i;
      mode_in_q <= mode_i;
      frame_len_in_q <= frame_len_i;
      slot_len_in_q <= slot_len_i;
      sb_en_q <= sb_en_i;
      if (slot_clear) begin
        cnt_q   <= 1;
        first_q <= 1'b0;
        if (!first_q) begin
          idx_q   <= idx_n;
          table_q <= table_n;
          mode_q  <= mode_n;
          if (commit_q) frame_len_q <= frame_len_in_q;
          len_active_q <= len_n;
          len_cur_q <= len_n;
        end
      end else begin
        cnt_q <= cnt_q + 1;
      end
    end
  end

  // PHASE MODEL
  logic [2:0] ph_q;
  logic ok_q;
  logic [1:0] retune_run_q;
  logic retuned_q;
  wire [3:0] starts = {cap_start, al_start, ca_start, sv_start};
  wire unit_ok = (ph_q == 3'd1 && cap_done && cap_outcome == OUT_UPDATE) ||
      (ph_q == 3'd2 && al_done && al_outcome == OUT_UPDATE) ||
      (ph_q == 3'd3 && ca_done && ca_outcome == OUT_UPDATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_q <= '0;
      ok_q <= 1'b0;
      retune_run_q <= '0;
      retuned_q <= 1'b0;
    end else begin
      retune_run_q <= orx_retune ? ((retune_run_q == 2'd3) ? 2'd3 : retune_run_q + 2'd1) : 2'd0;
      if (slot_clear) begin
        ph_q <= '0;
        ok_q <= 1'b0;
        retuned_q <= 1'b0;
      end else begin
        if (|starts) begin
          ph_q <= ph_q + 3'd1;
          ok_q <= 1'b0;
        end else if (unit_ok) begin
          ok_q <= 1'b1;
        end
        if (orx_retune && retune_run_q == 2'd1) retuned_q <= 1'b1;
      end
    end
  end

  // STRICT SLOT COUNT PER FRAME
  int got_q[N_CHAIN];
  int due_q[N_CHAIN];
  logic [N_CHAIN-1:0] missed_q;
  logic [N_CHAIN-1:0] count_ok;

  always_comb begin
    for (int c = 0; c < N_CHAIN; c++) count_ok[c] = missed_q[c] || got_q[c] == due_q[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_q <= '0;
      for (int c = 0; c < N_CHAIN; c++) begin
        got_q[c] <= 0;
        due_q[c] <= 0;
      end
    end else if (slot_clear && !first_q) begin
      for (int c = 0; c < N_CHAIN; c++) begin
        if (idx_n == 5'd0) begin
          got_q[c] <= (owner_valid && int'(owner_chain) == c) ? 1 : 0;
          due_q[c] <= (entry_ok && int'(entry_chain) == c) ? 1 : 0;
          missed_q[c] <= entry_ok && int'(entry_chain) == c && !entry_ready;
        end else begin
          if (owner_valid && int'(owner_chain) == c) got_q[c] <= got_q[c] + 1;
          if (entry_ok && int'(entry_chain) == c) due_q[c] <= due_q[c] + 1;
          if (entry_ok && int'(entry_chain) == c && !entry_ready) missed_q[c] <= 1'b1;
        end
      end
    end
  end

  // RETUNE WAIT MODEL
  // Wait cycles are slot cycles 1 to WD_WAIT, and the limit cycle follows. A
  // slot counts only when no observation loss or reconfiguration falls in it
  // and its guard point lies well after the limit cycle. The inputs that the
  // bind does not connect are read from the bound scheduler by upward name.
  wire [16:0] wait_limit = 17'(fuj_sched.WD_WAIT);
  wire [16:0] guard = 17'(fuj_sched.SLOT_GUARD);

  wire obs_edge = fuj_sched.sc_obs_edge_i;
  wire orx_lost = fuj_sched.sc_orx_lost_i;
  wire [N_CHAIN-1:0] beat = fuj_sched.sc_beat_i;
  wire [N_CHAIN*2-1:0] reconfig = fuj_sched.sc_reconfig_i;
  wire [N_CHAIN*4-1:0] provisional = fuj_sched.sc_provisional_o;
  wire [N_CHAIN*9-1:0] last_outcome = fuj_sched.sc_last_outcome_o;
  wire [1:0] owner_sb = fuj_sched.sc_owner_sb_o;

  logic w_edge_q;
  logic w_hit_q;
  logic w_clean_q;
  logic w_limit_q;
  logic [3:0] w_expect_q;
  logic [2:0] w_chain_q;

  wire w_cycle = !slot_clear && cnt_q >= 1 && cnt_q <= int'(wait_limit);
  wire w_limit_cycle = owner_valid && !slot_clear && cnt_q == int'(wait_limit) + 1;
  wire w_owner_beat = beat[owner_chain];
  wire w_owner_prov = provisional[4*owner_chain+owner_sb];
  wire [3:0] w_seen = last_outcome[9*w_chain_q+:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_edge_q <= 1'b0;
      w_hit_q <= 1'b0;
      w_clean_q <= 1'b0;
      w_limit_q <= 1'b0;
      w_expect_q <= '0;
      w_chain_q <= '0;
    end else if (slot_clear) begin
      w_edge_q  <= 1'b0;
      w_hit_q   <= 1'b0;
      w_limit_q <= 1'b0;
      w_clean_q <= !(|reconfig);
      w_chain_q <= owner_chain;
    end else begin
      if (w_cycle && obs_edge) w_edge_q <= 1'b1;
      if (w_cycle && obs_edge && w_owner_beat) w_hit_q <= 1'b1;
      if (orx_lost || |reconfig) w_clean_q <= 1'b0;
      if (w_limit_cycle) begin
        w_limit_q <= !w_hit_q && len_cur_q >= wait_limit + guard + 17'd4;
        w_expect_q <= w_edge_q ? FUJ_OUT_STREAM_GAP :
            (w_owner_prov ? FUJ_OUT_ROLLBACK : FUJ_OUT_ORX_TIMEOUT);
      end
    end
  end

  wire [N_CHAIN*4-1:0] owner_field = owner_valid ? ((N_CHAIN * 4)'(4'hf) << (4 * owner_chain)) : '0;
  wire new_slot = slot_clear && !first_q;

  // OWNERSHIP
  a_owner_range :
  assert property (@(posedge clk) disable iff (!rst_n) owner_valid |-> int'(owner_chain) < N_CHAIN);
  a_owner_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && !slot_clear |-> $stable(
      {owner_valid, owner_chain}
  ));
  a_orx_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      orx_retune || (|starts) || hw_wr_en |-> owner_valid && orx_chain == owner_chain);

  // SLOT TIMING
  a_clear_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) slot_end |=> slot_clear);
  a_clear_only_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && slot_clear |-> $past(slot_end));
  a_slot_length :
  assert property (@(posedge clk) disable iff (!rst_n) new_slot |-> cnt_q == int'(len_cur_q));
  a_slot_not_long :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && !slot_clear |-> cnt_q < int'(len_cur_q));
  a_slot_index :
  assert property (@(posedge clk) disable iff (!rst_n) new_slot |-> slot_idx == idx_n);
  a_frame_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> slot_end && frame_wrap);
  // the registered owner order needs a slot of at least two cycles
  a_slot_len_two :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> slot_len_i >= 17'd2);

  // STRICT MODE
  a_strict_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_slot && !mode_n |-> owner_valid == entry_ready && (!owner_valid || owner_chain == entry_chain));
  a_strict_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_slot && idx_n == 5'd0 && !mode_q |-> &count_ok);

  // PHASE ORDER
  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(starts));
  a_start_quiet_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) slot_clear |-> !(|starts) && !orx_retune && !hw_wr_en);
  a_cap_order :
  assert property (@(posedge clk) disable iff (!rst_n) cap_start |-> ph_q == 3'd0 && retuned_q && !orx_retune);
  a_al_order :
  assert property (@(posedge clk) disable iff (!rst_n) al_start |-> ph_q == 3'd1 && ok_q);
  a_ca_order :
  assert property (@(posedge clk) disable iff (!rst_n) ca_start |-> ph_q == 3'd2 && ok_q);
  a_sv_order :
  assert property (@(posedge clk) disable iff (!rst_n) sv_start |-> ph_q == 3'd3 && ok_q);
  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n) hw_wr_en |-> ph_q == 3'd4 || sv_start);
  a_retune_two :
  assert property (@(posedge clk) disable iff (!rst_n) orx_retune && retune_run_q == 2'd0 |=> orx_retune);
  a_retune_max :
  assert property (@(posedge clk) disable iff (!rst_n) retune_run_q == 2'd2 |-> !orx_retune);

  // FLIP REQUESTS
  a_flip_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) |(hw_swap | rollback) |-> slot_end);
  a_flip_owner :
  assert property (@(posedge clk) disable iff (!rst_n) ((hw_swap | rollback) & ~owner_field) == '0);
  a_swap_owner_sb :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hw_swap & ~(owner_field & ((N_CHAIN * 4)'(1) << (4 * owner_chain + owner_sb)))) == '0)
  else $error("hardware swap for a sub-band other than the owner's");
  a_rollback_provisional :
  assert property (@(posedge clk) disable iff (!rst_n) (rollback & ~provisional) == '0)
  else $error("rollback of a sub-band that is not provisional");

  // ORX SETTINGS HELD FOR THE SLOT
  wire [34:0] orx_settings = {orx_chain, fuj_sched.sc_orx_tune_o, fuj_sched.sc_orx_settle_o};
  logic [34:0] orx_settings_q;
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orx_settings_q <= '0;
      clear_q <= 1'b0;
    end else begin
      orx_settings_q <= orx_settings;
      clear_q <= slot_clear;
    end
  end

  a_orx_held :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && !clear_q |-> orx_settings == orx_settings_q)
  else $error("ORx control changed inside a slot");

  // RETUNE WAIT OUTCOME
  a_wait_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) new_slot && w_limit_q && w_clean_q |->
      w_seen == w_expect_q)
  else $error("retune wait ended with outcome %0d, expected %0d", w_seen, w_expect_q);
endmodule
