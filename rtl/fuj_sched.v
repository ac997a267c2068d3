// Scheduler and isolation manager of the shared adaptation engine.
module fuj_sched #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 32,
    parameter integer FIFTH_EN = 1,
    parameter integer SLOT_LEN_W = 17,
    parameter integer SLOT_LEN_RESET = 40960,
    parameter integer SLOT_GUARD = 8,
    parameter integer WD_W = 15,
    parameter integer WD_WAIT = 256,
    parameter integer WD_CAPTURE = 16384,
    parameter integer WD_ALIGN = 12288,
    parameter integer WD_CORR = 14336,
    parameter integer WD_SOLVE = 4096
) (
    clk,
    rst_n,
    sc_mode_i,
    sc_frame_len_i,
    sc_slot_len_i,
    sc_frame_table_i,
    sc_frame_commit_pend_i,
    sc_frame_commit_done_o,
    sc_slot_idx_o,
    sc_owner_valid_o,
    sc_owner_chain_o,
    sc_owner_sb_o,
    sc_adapt_cfg_i,
    sc_adapt_en_i,
    sc_sb_en_i,
    sc_sw_touch_i,
    sc_quar_release_i,
    sc_adapt_active_o,
    sc_quarantined_o,
    sc_provisional_o,
    sc_irq_evt_o,
    sc_last_outcome_o,
    sc_fail_cnt_o,
    sc_res_power_o,
    sc_ref_energy_o,
    sc_update_cnt_o,
    sc_beat_i,
    sc_reconfig_i,
    sc_closed_i,
    sc_hw_swap_o,
    sc_rollback_o,
    sc_obs_edge_i,
    sc_orx_lost_i,
    sc_orx_retune_o,
    sc_orx_chain_o,
    sc_orx_tune_o,
    sc_orx_settle_o,
    sc_slot_clear_o,
    sc_cap_start_o,
    sc_cap_done_i,
    sc_cap_outcome_i,
    sc_al_start_o,
    sc_al_done_i,
    sc_al_outcome_i,
    sc_al_energy_i,
    sc_ca_start_o,
    sc_ca_done_i,
    sc_ca_outcome_i,
    sc_ca_res_i,
    sc_ca_energy_i,
    sc_sv_start_o,
    sc_sv_done_i,
    sc_sv_outcome_i,
    sc_hw_wr_en_o,
    sc_slot_live_o
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer NSB = FUJ_NSB;
  localparam integer RES_W = FUJ_RES_W;
  localparam integer OUT_W = FUJ_OUT_W;
  localparam integer CHAIN_W = 3;
  localparam integer FRAME_LEN_W = 6;
  localparam integer REG_SLOT_W = 17;
  localparam integer ENTRY_W = FUJ_FRAME_ENTRY_W;
  localparam integer ENERGY_CMP_LSB = 16;  // MIN_ENERGY is compared with bits 47:16

  // phase states
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_HOLD = 4'd0;  // no phase runs, outcome known
  localparam [ST_W-1:0] ST_CLEAR = 4'd1;
  localparam [ST_W-1:0] ST_WAIT = 4'd2;
  localparam [ST_W-1:0] ST_RETUNE = 4'd3;
  localparam [ST_W-1:0] ST_CAP = 4'd4;
  localparam [ST_W-1:0] ST_ALIGN = 4'd5;
  localparam [ST_W-1:0] ST_CORR = 4'd6;
  localparam [ST_W-1:0] ST_CHECK = 4'd7;
  localparam [ST_W-1:0] ST_SOLVE = 4'd8;

  localparam [WD_W-1:0] WD_WAIT_LIM = WD_WAIT[WD_W-1:0];
  localparam [WD_W-1:0] WD_CAPTURE_LIM = WD_CAPTURE[WD_W-1:0];
  localparam [WD_W-1:0] WD_ALIGN_LIM = WD_ALIGN[WD_W-1:0];
  localparam [WD_W-1:0] WD_CORR_LIM = WD_CORR[WD_W-1:0];
  localparam [WD_W-1:0] WD_SOLVE_LIM = WD_SOLVE[WD_W-1:0];

  input wire clk;
  input wire rst_n;

  // FRAME, GLOBAL WINDOW
  input wire sc_mode_i;
  input wire [FRAME_LEN_W-1:0] sc_frame_len_i;
  input wire [REG_SLOT_W-1:0] sc_slot_len_i;
  input wire [FRAME_SLOTS*ENTRY_W-1:0] sc_frame_table_i;
  input wire sc_frame_commit_pend_i;
  output wire sc_frame_commit_done_o;
  output wire [FUJ_SLOT_IDX_W-1:0] sc_slot_idx_o;
  output wire sc_owner_valid_o;
  output wire [CHAIN_W-1:0] sc_owner_chain_o;
  output wire [1:0] sc_owner_sb_o;

  // CHAIN WINDOWS
  // Only the fields that the scheduler acts on are read from the settings.
  // verilator lint_off UNUSEDSIGNAL
  input wire [N_CHAIN*FUJ_AC_W-1:0] sc_adapt_cfg_i;
  // verilator lint_on UNUSEDSIGNAL
  input wire [N_CHAIN-1:0] sc_adapt_en_i;
  input wire [N_CHAIN*NSB-1:0] sc_sb_en_i;
  input wire [N_CHAIN*NSB-1:0] sc_sw_touch_i;
  input wire [N_CHAIN-1:0] sc_quar_release_i;
  output wire [N_CHAIN-1:0] sc_adapt_active_o;
  output wire [N_CHAIN-1:0] sc_quarantined_o;
  output wire [N_CHAIN*NSB-1:0] sc_provisional_o;
  output wire [N_CHAIN*FUJ_IRQ_W-1:0] sc_irq_evt_o;
  output wire [N_CHAIN*FUJ_LAST_OUTCOME_W-1:0] sc_last_outcome_o;
  output wire [N_CHAIN*FUJ_FAIL_CNT_W-1:0] sc_fail_cnt_o;
  output wire [N_CHAIN*NSB*RES_W-1:0] sc_res_power_o;
  output wire [N_CHAIN*NSB*RES_W-1:0] sc_ref_energy_o;
  output wire [N_CHAIN*NSB*FUJ_UPDATE_CNT_W-1:0] sc_update_cnt_o;

  // CHAINS
  input wire [N_CHAIN-1:0] sc_beat_i;  // a beat enters the chain this cycle
  input wire [N_CHAIN*FUJ_NPAIR-1:0] sc_reconfig_i;
  input wire [N_CHAIN*FUJ_NPAIR-1:0] sc_closed_i;  // pair closed, or its RTAP just changed
  output wire [N_CHAIN*NSB-1:0] sc_hw_swap_o;
  output wire [N_CHAIN*NSB-1:0] sc_rollback_o;

  // OBSERVATION RECEIVER
  input wire sc_obs_edge_i;  // this cycle starts on a rising clk_obs edge
  input wire sc_orx_lost_i;  // observation side in reset or flush
  output wire sc_orx_retune_o;
  output wire [CHAIN_W-1:0] sc_orx_chain_o;
  output wire [FUJ_ORX_TUNE_W-1:0] sc_orx_tune_o;
  output wire [FUJ_SETTLE_W-1:0] sc_orx_settle_o;

  // PHASE HANDSHAKE
  output wire sc_slot_clear_o;
  output wire sc_cap_start_o;
  input wire sc_cap_done_i;
  input wire [OUT_W-1:0] sc_cap_outcome_i;
  output wire sc_al_start_o;
  input wire sc_al_done_i;
  input wire [OUT_W-1:0] sc_al_outcome_i;
  // verilator lint_off UNUSEDSIGNAL
  input wire [RES_W-1:0] sc_al_energy_i;  // reference energy over the alignment window, bits 47:16 used
  // verilator lint_on UNUSEDSIGNAL
  output wire sc_ca_start_o;
  input wire sc_ca_done_i;
  input wire [OUT_W-1:0] sc_ca_outcome_i;
  input wire [RES_W-1:0] sc_ca_res_i;
  input wire [RES_W-1:0] sc_ca_energy_i;
  output wire sc_sv_start_o;
  input wire sc_sv_done_i;
  input wire [OUT_W-1:0] sc_sv_outcome_i;
  output wire sc_hw_wr_en_o;  // solver writes may reach the owner's bank
  output wire sc_slot_live_o;  // owned slot still running, no outcome decided this cycle

  integer c;

  // FRAME AND OWNER
  wire sf_slot_start;
  wire sf_slot_end;
  wire sf_guard;
  wire [N_CHAIN-1:0] sf_take;
  wire sf_owner_valid;
  wire [CHAIN_W-1:0] sf_owner_chain;
  wire [1:0] sf_owner_sb;
  wire sf_entry_valid;
  wire [CHAIN_W-1:0] sf_entry_chain;
  wire [N_CHAIN-1:0] sh_ready;
  wire [N_CHAIN*2-1:0] sh_next_sb;

  fuj_sched_frame #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .SLOT_LEN_W(SLOT_LEN_W),
      .SLOT_LEN_RESET(SLOT_LEN_RESET),
      .SLOT_GUARD(SLOT_GUARD)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .sf_mode_i(sc_mode_i),
      .sf_frame_len_i(sc_frame_len_i),
      .sf_slot_len_i(sc_slot_len_i),
      .sf_table_i(sc_frame_table_i),
      .sf_commit_pend_i(sc_frame_commit_pend_i),
      .sf_commit_done_o(sc_frame_commit_done_o),
      .sf_ready_i(sh_ready),
      .sf_next_sb_i(sh_next_sb),
      .sf_slot_start_o(sf_slot_start),
      .sf_slot_end_o(sf_slot_end),
      .sf_guard_o(sf_guard),
      .sf_slot_idx_o(sc_slot_idx_o),
      .sf_take_o(sf_take),
      .sf_owner_valid_o(sf_owner_valid),
      .sf_owner_chain_o(sf_owner_chain),
      .sf_owner_sb_o(sf_owner_sb),
      .sf_entry_valid_o(sf_entry_valid),
      .sf_entry_chain_o(sf_entry_chain)
  );

  // OWNER VIEWS
  reg [FUJ_FAIL_LIMIT_W-1:0] sq_fail_limit[0:N_CHAIN-1];
  reg [FUJ_RB_MARGIN_W-1:0] sq_margin;
  reg [FUJ_MIN_ENERGY_W-1:0] sq_min_energy;
  reg [FUJ_ORX_TUNE_W-1:0] sq_tune;
  reg [FUJ_SETTLE_W-1:0] sq_settle;
  reg [FUJ_AC_W-1:0] sq_cfg;
  reg sq_beat;
  reg [FUJ_NPAIR-1:0] sq_reconfig;
  reg sq_prov;
  reg [RES_W-1:0] sq_res_old;
  reg [RES_W-1:0] sq_energy_old;
  wire [N_CHAIN*NSB-1:0] sh_prov;

  integer s;  // chain and sub-band, flat

  always @(*) begin
    sq_cfg = {FUJ_AC_W{1'b0}};
    sq_beat = 1'b0;
    sq_reconfig = {FUJ_NPAIR{1'b0}};
    sq_prov = 1'b0;
    sq_res_old = {RES_W{1'b0}};
    sq_energy_old = {RES_W{1'b0}};
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      sq_fail_limit[c] = sc_adapt_cfg_i[FUJ_AC_W*c+FUJ_AC_FAIL_LIMIT+:FUJ_FAIL_LIMIT_W];
      if (sf_owner_chain == c[CHAIN_W-1:0]) begin
        sq_cfg = sc_adapt_cfg_i[FUJ_AC_W*c+:FUJ_AC_W];
        sq_beat = sc_beat_i[c];
        sq_reconfig = sc_reconfig_i[FUJ_NPAIR*c+:FUJ_NPAIR] | sc_closed_i[FUJ_NPAIR*c+:FUJ_NPAIR];
      end
    end
    for (s = 0; s < N_CHAIN * NSB; s = s + 1) begin
      if ({sf_owner_chain, sf_owner_sb} == s[CHAIN_W+1:0]) begin
        sq_prov = sh_prov[s];
        sq_res_old = sc_res_power_o[RES_W*s+:RES_W];
        sq_energy_old = sc_ref_energy_o[RES_W*s+:RES_W];
      end
    end
    sq_margin = sq_cfg[FUJ_AC_RB_MARGIN+:FUJ_RB_MARGIN_W];
    sq_min_energy = sq_cfg[FUJ_AC_MIN_ENERGY+:FUJ_MIN_ENERGY_W];
    sq_tune = sq_cfg[FUJ_AC_ORX_TUNE+FUJ_ORX_TUNE_W*sf_owner_sb+:FUJ_ORX_TUNE_W];
    sq_settle = sq_cfg[FUJ_AC_SETTLE+:FUJ_SETTLE_W];
  end

  // PHASE SEQUENCER
  reg [ST_W-1:0] sq_state_q;
  reg [OUT_W-1:0] sq_out_q;
  reg sq_first_q;  // first cycle of a phase, its start pulse
  reg sq_checking_q;
  reg [WD_W-1:0] sq_wd_q;
  reg [RES_W-1:0] sq_res_q;
  reg [RES_W-1:0] sq_energy_q;
  reg sq_edge_seen_q;  // rising clk_obs edge in the retune wait

  wire rc_done;
  wire rc_grown;

  wire sq_own = sf_owner_valid;
  wire sq_run = sq_own & (sq_state_q != ST_HOLD);
  wire sq_pair_reconfig = sq_own & sq_reconfig[sf_owner_sb[1]];
  wire sq_hit = sq_beat & sc_obs_edge_i;
  wire sq_low = sc_al_energy_i[RES_W-1:ENERGY_CMP_LSB] < sq_min_energy;

  reg [WD_W-1:0] sq_wd_lim;
  reg sq_wd_on;

  always @(*) begin
    sq_wd_on = 1'b1;
    case (sq_state_q)
      ST_WAIT:  sq_wd_lim = WD_WAIT_LIM;
      ST_CAP:   sq_wd_lim = WD_CAPTURE_LIM;
      ST_ALIGN: sq_wd_lim = WD_ALIGN_LIM;
      ST_CORR:  sq_wd_lim = WD_CORR_LIM;
      ST_SOLVE: sq_wd_lim = WD_SOLVE_LIM;
      default: begin
        sq_wd_lim = {WD_W{1'b0}};
        sq_wd_on  = 1'b0;
      end
    endcase
  end

  // A unit's done counts from the cycle after its start.
  wire sq_cap_done = (sq_state_q == ST_CAP) & ~sq_first_q & sc_cap_done_i;
  wire sq_al_done = (sq_state_q == ST_ALIGN) & ~sq_first_q & sc_al_done_i;
  wire sq_ca_done = (sq_state_q == ST_CORR) & ~sq_first_q & sc_ca_done_i;
  wire sq_sv_done = (sq_state_q == ST_SOLVE) & ~sq_first_q & sc_sv_done_i;
  wire sq_check_end = (sq_state_q == ST_CHECK) & (~sq_checking_q | rc_done);
  wire sq_check_fail = sq_checking_q & rc_grown;

  // RETUNE WAIT EDGES
  // A wait that sees clk_obs edges can only have been held by the owner's
  // stream, whether or not a beat entered in a cycle without an edge. The
  // limit cycle itself is not part of the wait.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sq_edge_seen_q <= 1'b0;
    else if (sf_slot_end) sq_edge_seen_q <= 1'b0;
    else if (sq_run && sq_state_q == ST_WAIT && sc_obs_edge_i) sq_edge_seen_q <= 1'b1;
  end

  // OUTCOME DECISION
  // Events are taken in this order: observation reset, guard point and phase
  // watchdogs, then the answer of the running phase. A counted outcome while
  // the sub-band's check is still pending becomes ROLLBACK.
  // The lost flag is not taken in the clear cycle, where it still holds the
  // slot before. A reset that covers the clear cycle sets it again in the
  // next cycle.
  reg sq_end_now;
  reg [OUT_W-1:0] sq_code;

  wire sq_lost = sc_orx_lost_i & ~sf_slot_start;

  always @(*) begin
    sq_end_now = 1'b1;
    sq_code = FUJ_OUT_UPDATE;
    if (sq_lost) sq_code = FUJ_OUT_ORX_LOST;
    else if (sf_guard) sq_code = FUJ_OUT_OVERRUN;
    else if (sq_wd_on && sq_wd_q >= sq_wd_lim)
      sq_code = (sq_state_q != ST_WAIT) ? FUJ_OUT_OVERRUN :
          sq_edge_seen_q ? FUJ_OUT_STREAM_GAP : FUJ_OUT_ORX_TIMEOUT;
    else if (sq_cap_done && sc_cap_outcome_i != FUJ_OUT_UPDATE) sq_code = sc_cap_outcome_i;
    else if (sq_al_done && sq_low) sq_code = FUJ_OUT_LOW_SIGNAL;
    else if (sq_al_done && sc_al_outcome_i != FUJ_OUT_UPDATE) sq_code = sc_al_outcome_i;
    else if (sq_ca_done && sc_ca_outcome_i != FUJ_OUT_UPDATE) sq_code = sc_ca_outcome_i;
    else if (sq_check_end && sq_check_fail) sq_code = FUJ_OUT_ROLLBACK;
    else if (sq_sv_done) sq_code = sc_sv_outcome_i;
    else sq_end_now = 1'b0;
    if (sq_code >= FUJ_OUT_ORX_TIMEOUT && sq_prov) sq_code = FUJ_OUT_ROLLBACK;
  end

  wire sq_stop = sq_run & (sq_pair_reconfig | sq_end_now);
  wire sq_retune_first = sq_run & (sq_state_q == ST_WAIT) & sq_hit & ~sq_stop;
  wire sq_commit_res = sq_run & sq_check_end & ~sq_check_fail & ~sq_stop;

  // outcome of the slot as it ends, including events of the last cycle
  reg [OUT_W-1:0] sq_out_n;

  always @(*) begin
    if (sq_own && sq_pair_reconfig) sq_out_n = FUJ_OUT_RECONFIG;
    else if (sq_run && sq_end_now) sq_out_n = sq_code;
    else sq_out_n = sq_out_q;
  end

  reg [ST_W-1:0] sq_state_n;

  always @(*) begin
    sq_state_n = sq_state_q;
    if (sq_stop) begin
      sq_state_n = ST_HOLD;
    end else if (sq_run) begin
      case (sq_state_q)
        ST_CLEAR: sq_state_n = ST_WAIT;
        ST_WAIT: if (sq_retune_first) sq_state_n = ST_RETUNE;
        ST_RETUNE: sq_state_n = ST_CAP;
        ST_CAP: if (sq_cap_done) sq_state_n = ST_ALIGN;
        ST_ALIGN: if (sq_al_done) sq_state_n = ST_CORR;
        ST_CORR: if (sq_ca_done) sq_state_n = ST_CHECK;
        ST_CHECK: if (sq_check_end) sq_state_n = ST_SOLVE;
        default: sq_state_n = sq_state_q;
      endcase
    end
  end

  wire sq_any_take = |sf_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state_q <= ST_HOLD;
      sq_out_q <= FUJ_OUT_IDLE;
      sq_first_q <= 1'b0;
      sq_checking_q <= 1'b0;
      sq_wd_q <= {WD_W{1'b0}};
    end else if (sf_slot_end) begin
      sq_state_q <= sq_any_take ? ST_CLEAR : ST_HOLD;
      sq_out_q <= FUJ_OUT_IDLE;
      sq_first_q <= 1'b0;
      sq_checking_q <= 1'b0;
      sq_wd_q <= {WD_W{1'b0}};
    end else begin
      sq_state_q <= sq_state_n;
      sq_out_q   <= sq_out_n;
      sq_first_q <= (sq_state_n != sq_state_q) & (sq_state_n >= ST_CAP) & (sq_state_n != ST_CHECK);
      if (sq_ca_done && !sq_stop) sq_checking_q <= sq_prov;
      if (sq_state_n != sq_state_q) sq_wd_q <= {WD_W{1'b0}};
      else if (sq_wd_on && sq_wd_q != {WD_W{1'b1}}) sq_wd_q <= sq_wd_q + 1'b1;
    end
  end

  // measured residual and energy of the slot, stored when the check allows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_res_q <= {RES_W{1'b0}};
      sq_energy_q <= {RES_W{1'b0}};
    end else if (sq_ca_done) begin
      sq_res_q <= sc_ca_res_i;
      sq_energy_q <= sc_ca_energy_i;
    end
  end

  fuj_sched_resid u_resid (
      .clk(clk),
      .rst_n(rst_n),
      .rc_clear_i(sf_slot_start | sq_stop),
      .rc_start_i(sq_ca_done & sq_run & ~sq_stop & sq_prov),
      .rc_res_new_i(sc_ca_res_i),
      .rc_energy_new_i(sc_ca_energy_i),
      .rc_res_old_i(sq_res_old),
      .rc_energy_old_i(sq_energy_old),
      .rc_margin_i(sq_margin),
      .rc_done_o(rc_done),
      .rc_grown_o(rc_grown)
  );

  // ORX CONTROL
  // The settings are taken in the clear cycle of an owned slot and held to its end.
  reg sq_retune_q;
  reg [CHAIN_W-1:0] sq_orx_chain_q;
  reg [FUJ_ORX_TUNE_W-1:0] sq_orx_tune_q;
  reg [FUJ_SETTLE_W-1:0] sq_orx_settle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_retune_q <= 1'b0;
      sq_orx_chain_q <= {CHAIN_W{1'b0}};
      sq_orx_tune_q <= {FUJ_ORX_TUNE_W{1'b0}};
      sq_orx_settle_q <= {FUJ_SETTLE_W{1'b0}};
    end else begin
      sq_retune_q <= sq_retune_first;
      if (sf_slot_start && sq_own) begin
        sq_orx_chain_q  <= sf_owner_chain;
        sq_orx_tune_q   <= sq_tune;
        sq_orx_settle_q <= sq_settle;
      end
    end
  end

  // CHAIN STATE
  wire [N_CHAIN-1:0] sh_own;
  wire [N_CHAIN-1:0] sh_idle;

  genvar g;
  generate
    for (g = 0; g < N_CHAIN; g = g + 1) begin : g_chain
      assign sh_own[g]  = sq_own & (sf_owner_chain == g);
      assign sh_idle[g] = ~sq_own & sf_entry_valid & (sf_entry_chain == g);

      fuj_sched_chain #(
          .FIFTH_EN(FIFTH_EN)
      ) u_chain (
          .clk(clk),
          .rst_n(rst_n),
          .sh_slot_end_i(sf_slot_end),
          .sh_own_i(sh_own[g]),
          .sh_sb_i(sf_owner_sb),
          .sh_outcome_i(sq_out_n),
          .sh_idle_i(sh_idle[g]),
          .sh_take_i(sf_take[g]),
          .sh_res_wr_i(sh_own[g] & sq_commit_res),
          .sh_res_i(sq_res_q),
          .sh_energy_i(sq_energy_q),
          .sh_prov_clr_i(sh_own[g] & sq_commit_res & sq_checking_q),
          .sh_adapt_en_i(sc_adapt_en_i[g]),
          .sh_sb_en_i(sc_sb_en_i[NSB*g+:NSB]),
          .sh_sw_touch_i(sc_sw_touch_i[NSB*g+:NSB]),
          .sh_release_i(sc_quar_release_i[g]),
          .sh_reconfig_i(sc_reconfig_i[FUJ_NPAIR*g+:FUJ_NPAIR]),
          .sh_fail_limit_i(sq_fail_limit[g]),
          .sh_ready_o(sh_ready[g]),
          .sh_next_sb_o(sh_next_sb[2*g+:2]),
          .sh_active_o(sc_adapt_active_o[g]),
          .sh_quar_o(sc_quarantined_o[g]),
          .sh_prov_o(sh_prov[NSB*g+:NSB]),
          .sh_res_o(sc_res_power_o[NSB*RES_W*g+:NSB*RES_W]),
          .sh_energy_o(sc_ref_energy_o[NSB*RES_W*g+:NSB*RES_W]),
          .sh_update_cnt_o(sc_update_cnt_o[NSB*FUJ_UPDATE_CNT_W*g+:NSB*FUJ_UPDATE_CNT_W]),
          .sh_fail_cnt_o(sc_fail_cnt_o[FUJ_FAIL_CNT_W*g+:FUJ_FAIL_CNT_W]),
          .sh_last_outcome_o(sc_last_outcome_o[FUJ_LAST_OUTCOME_W*g+:FUJ_LAST_OUTCOME_W]),
          .sh_irq_evt_o(sc_irq_evt_o[FUJ_IRQ_W*g+:FUJ_IRQ_W]),
          .sh_swap_o(sc_hw_swap_o[NSB*g+:NSB]),
          .sh_rollback_o(sc_rollback_o[NSB*g+:NSB])
      );
    end
  endgenerate

  // OUTPUTS
  assign sc_owner_valid_o = sf_owner_valid;
  assign sc_owner_chain_o = sf_owner_chain;
  assign sc_owner_sb_o = sf_owner_sb;
  assign sc_provisional_o = sh_prov;
  assign sc_orx_retune_o = sq_retune_first | sq_retune_q;
  assign sc_orx_chain_o = sq_orx_chain_q;
  assign sc_orx_tune_o = sq_orx_tune_q;
  assign sc_orx_settle_o = sq_orx_settle_q;
  assign sc_slot_clear_o = sf_slot_start;
  assign sc_cap_start_o = sq_first_q & (sq_state_q == ST_CAP);
  assign sc_al_start_o = sq_first_q & (sq_state_q == ST_ALIGN);
  assign sc_ca_start_o = sq_first_q & (sq_state_q == ST_CORR);
  assign sc_sv_start_o = sq_first_q & (sq_state_q == ST_SOLVE);
  assign sc_hw_wr_en_o = sq_run & (sq_state_q == ST_SOLVE);
  assign sc_slot_live_o = sq_run & ~sq_stop & ~sf_slot_start;
endmodule
