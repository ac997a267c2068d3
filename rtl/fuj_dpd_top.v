// Top level of the DPD subsystem.
module fuj_dpd_top #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 32,
    parameter integer CFR_EN = 1,
    parameter integer FIFTH_EN = 1,
    parameter integer FARROW_EN = 1
) (
    clk_dp,
    rst_dp_n,
    clk_obs,
    rst_obs_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    s_axis_orx_tvalid,
    s_axis_orx_tready,
    s_axis_orx_tdata,
    s_axis_orx_tuser,
    orx_retune,
    orx_chain,
    orx_tune,
    orx_settle,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer CHAIN_W = 3;
  localparam integer SB_W = 2;
  localparam integer IDX_W = 4;
  localparam integer TAG_W = SB_W + CHAIN_W;
  localparam integer TUNE_W = 16;
  localparam integer SETTLE_W = 16;
  localparam integer APB_AW = 16;
  localparam integer APB_DW = 32;
  localparam integer FRAME_LEN_W = 6;
  localparam integer SLOT_LEN_W = 17;
  localparam integer LAG_W = 12;  // signed delay in sub-band samples

  // CLOCKS AND RESETS
  input wire clk_dp;
  input wire rst_dp_n;
  input wire clk_obs;
  input wire rst_obs_n;

  // CHAIN STREAMS
  input wire [N_CHAIN-1:0] s_axis_tvalid;
  output wire [N_CHAIN-1:0] s_axis_tready;
  input wire [N_CHAIN*FUJ_BEAT_W-1:0] s_axis_tdata;
  output wire [N_CHAIN-1:0] m_axis_tvalid;
  input wire [N_CHAIN-1:0] m_axis_tready;
  output wire [N_CHAIN*FUJ_BEAT_W-1:0] m_axis_tdata;

  // OBSERVATION
  input wire s_axis_orx_tvalid;
  output wire s_axis_orx_tready;
  input wire [FUJ_ORX_W-1:0] s_axis_orx_tdata;
  input wire [TAG_W-1:0] s_axis_orx_tuser;

  // ORX CONTROL
  output wire orx_retune;
  output wire [CHAIN_W-1:0] orx_chain;
  output wire [TUNE_W-1:0] orx_tune;
  output wire [SETTLE_W-1:0] orx_settle;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_AW-1:0] paddr;
  input wire [APB_DW-1:0] pwdata;
  input wire [APB_DW/8-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  output wire [N_CHAIN-1:0] irq;

  // RESET SYNCHRONIZERS
  wire rst_dp_sync_n;
  wire rst_obs_sync_n;

  fuj_rst_sync u_rst_sync_dp (
      .clk(clk_dp),
      .rst_n_i(rst_dp_n),
      .rst_n_o(rst_dp_sync_n)
  );

  fuj_rst_sync u_rst_sync_obs (
      .clk(clk_obs),
      .rst_n_i(rst_obs_n),
      .rst_n_o(rst_obs_sync_n)
  );

  // CHAIN TAPS AND SCHEDULER WIRES
  wire [N_CHAIN*FUJ_BEAT_W-1:0] ch_beat;
  wire [N_CHAIN-1:0] ch_valid;
  wire [N_CHAIN-1:0] ch_even;
  wire [N_CHAIN*FUJ_NPAIR*FUJ_PHASE_W-1:0] ch_phase;
  wire [N_CHAIN*FUJ_NPAIR*FUJ_PHASE_IDX_W-1:0] ch_theta;
  wire [N_CHAIN*FUJ_FC_W-1:0] ch_cfg;
  wire [N_CHAIN*FUJ_NSB*FUJ_BANK_W-1:0] ch_active;
  wire [N_CHAIN*FUJ_NSB-1:0] ch_zero;
  wire [N_CHAIN*FUJ_NPAIR-1:0] ch_reconfig;
  wire [N_CHAIN*FUJ_NPAIR-1:0] ch_closed;

  wire sc_slot_clear;
  wire sc_owner_valid;
  wire [CHAIN_W-1:0] sc_owner_chain;
  wire [SB_W-1:0] sc_owner_sb;
  wire [N_CHAIN*FUJ_NSB-1:0] sc_hw_swap;
  wire [N_CHAIN*FUJ_NSB-1:0] sc_rollback;
  wire sc_hw_wr_en;
  wire sc_slot_live;

  wire sv_wr_valid;
  wire [CHAIN_W-1:0] coef_wr_chain;
  wire [SB_W-1:0] coef_wr_sb;
  wire [IDX_W-1:0] coef_wr_idx;
  wire [FUJ_COEF_W-1:0] coef_wr_data;

  // OWNER PAIR RECONFIGURATION
  // A bank write in the cycle of a pair clear would land after the clear, so
  // the solver's writes are cut from that cycle to the end of the slot.
  reg wr_own_reconfig;
  reg wr_block_q;
  integer p;

  always @(*) begin
    wr_own_reconfig = 1'b0;
    for (p = 0; p < N_CHAIN * FUJ_NPAIR; p = p + 1) begin
      if ({sc_owner_chain, sc_owner_sb[1]} == p[CHAIN_W:0])
        wr_own_reconfig = sc_owner_valid & ch_reconfig[p];
    end
  end

  always @(posedge clk_dp or negedge rst_dp_sync_n) begin
    if (!rst_dp_sync_n) wr_block_q <= 1'b0;
    else if (sc_slot_clear) wr_block_q <= wr_own_reconfig;
    else if (wr_own_reconfig) wr_block_q <= 1'b1;
  end

  // The bus reaches the banks only for the owner and only in its solve phase.
  wire coef_wr_valid = sv_wr_valid & sc_hw_wr_en & sc_owner_valid &
      (coef_wr_chain == sc_owner_chain) & ~wr_own_reconfig & ~wr_block_q;

  // REGISTER FILE
  wire [N_CHAIN*FUJ_FC_W-1:0] rg_fwd_cfg;
  wire [N_CHAIN-1:0] rg_commit_pend;
  wire [N_CHAIN-1:0] rg_commit_done;
  wire [N_CHAIN-1:0] rg_coef_wr;
  wire [SB_W-1:0] rg_coef_sb;
  wire rg_coef_bank;
  wire [IDX_W-1:0] rg_coef_idx;
  wire [FUJ_COEF_W-1:0] rg_coef_wdata;
  wire [N_CHAIN*FUJ_COEF_W-1:0] rg_coef_rdata;
  wire [N_CHAIN*FUJ_NSB-1:0] rg_swap;
  wire [N_CHAIN*FUJ_NSB-1:0] rg_flip_pend;
  wire [N_CHAIN*FUJ_NSB-1:0] rg_bank_sel;
  wire [N_CHAIN-1:0] rg_idle_evt;
  wire [N_CHAIN-1:0] rg_stall_evt;
  wire [N_CHAIN-1:0] rg_sat_evt;

  wire [N_CHAIN*FUJ_NSB-1:0] rg_sw_touch;
  wire [N_CHAIN*FUJ_NPAIR-1:0] rg_rtap_change;
  wire [N_CHAIN*FUJ_AC_W-1:0] rg_adapt_cfg;
  wire [N_CHAIN-1:0] rg_adapt_en;
  wire [N_CHAIN*FUJ_NSB-1:0] rg_sb_en;
  wire [N_CHAIN-1:0] rg_quar_release;
  wire rg_mode;
  wire [FRAME_LEN_W-1:0] rg_frame_len;
  wire [SLOT_LEN_W-1:0] rg_slot_len;
  wire [FRAME_SLOTS*FUJ_FRAME_ENTRY_W-1:0] rg_frame_table;
  wire rg_frame_commit_pend;

  wire [N_CHAIN-1:0] sc_adapt_active;
  wire [N_CHAIN-1:0] sc_quarantined;
  wire [N_CHAIN*FUJ_NSB-1:0] sc_provisional;
  wire [N_CHAIN*FUJ_IRQ_W-1:0] sc_irq_evt;
  wire [N_CHAIN*FUJ_LAST_OUTCOME_W-1:0] sc_last_outcome;
  wire [N_CHAIN*FUJ_FAIL_CNT_W-1:0] sc_fail_cnt;
  wire [N_CHAIN*FUJ_NSB*FUJ_RES_W-1:0] sc_res_power;
  wire [N_CHAIN*FUJ_NSB*FUJ_RES_W-1:0] sc_ref_energy;
  wire [N_CHAIN*FUJ_NSB*FUJ_UPDATE_CNT_W-1:0] sc_update_cnt;
  wire sc_frame_commit_done;
  wire [FUJ_SLOT_IDX_W-1:0] sc_slot_idx;

  wire [N_CHAIN*FUJ_NSB*FUJ_DELAY_W-1:0] rg_delay;

  fuj_regs #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FARROW_EN)
  ) u_regs (
      .clk(clk_dp),
      .rst_n(rst_dp_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .rg_fwd_cfg_o(rg_fwd_cfg),
      .rg_commit_pend_o(rg_commit_pend),
      .rg_commit_done_i(rg_commit_done),
      .rg_coef_wr_o(rg_coef_wr),
      .rg_coef_sb_o(rg_coef_sb),
      .rg_coef_bank_o(rg_coef_bank),
      .rg_coef_idx_o(rg_coef_idx),
      .rg_coef_wdata_o(rg_coef_wdata),
      .rg_coef_rdata_i(rg_coef_rdata),
      .rg_swap_o(rg_swap),
      .rg_flip_pend_i(rg_flip_pend),
      .rg_bank_sel_i(rg_bank_sel),
      .rg_idle_evt_i(rg_idle_evt),
      .rg_stall_evt_i(rg_stall_evt),
      .rg_sat_evt_i(rg_sat_evt),
      .rg_adapt_active_i(sc_adapt_active),
      .rg_sw_touch_o(rg_sw_touch),
      .rg_rtap_change_o(rg_rtap_change),
      .rg_irq_o(irq),
      .rg_adapt_cfg_o(rg_adapt_cfg),
      .rg_adapt_en_o(rg_adapt_en),
      .rg_sb_en_o(rg_sb_en),
      .rg_quar_release_o(rg_quar_release),
      .rg_quarantined_i(sc_quarantined),
      .rg_provisional_i(sc_provisional),
      .rg_irq_evt_i(sc_irq_evt),
      .rg_last_outcome_i(sc_last_outcome),
      .rg_fail_cnt_i(sc_fail_cnt),
      .rg_res_power_i(sc_res_power),
      .rg_update_cnt_i(sc_update_cnt),
      .rg_ref_energy_i(sc_ref_energy),
      .rg_delay_i(rg_delay),
      .rg_mode_o(rg_mode),
      .rg_frame_len_o(rg_frame_len),
      .rg_slot_len_o(rg_slot_len),
      .rg_frame_table_o(rg_frame_table),
      .rg_frame_commit_pend_o(rg_frame_commit_pend),
      .rg_frame_commit_done_i(sc_frame_commit_done),
      .rg_slot_idx_i(sc_slot_idx),
      .rg_owner_chain_i(sc_owner_chain),
      .rg_owner_valid_i(sc_owner_valid)
  );

  // CHAINS
  genvar c;
  generate
    for (c = 0; c < N_CHAIN; c = c + 1) begin : g_chain
      fuj_chain #(
          .CFR_EN  (CFR_EN),
          .FIFTH_EN(FIFTH_EN),
          .CHAIN_ID(c)
      ) u_chain (
          .clk(clk_dp),
          .rst_n(rst_dp_sync_n),
          .s_axis_tvalid(s_axis_tvalid[c]),
          .s_axis_tready(s_axis_tready[c]),
          .s_axis_tdata(s_axis_tdata[c*FUJ_BEAT_W+:FUJ_BEAT_W]),
          .m_axis_tvalid(m_axis_tvalid[c]),
          .m_axis_tready(m_axis_tready[c]),
          .m_axis_tdata(m_axis_tdata[c*FUJ_BEAT_W+:FUJ_BEAT_W]),
          .ch_fwd_cfg_i(rg_fwd_cfg[c*FUJ_FC_W+:FUJ_FC_W]),
          .ch_commit_pend_i(rg_commit_pend[c]),
          .ch_commit_done_o(rg_commit_done[c]),
          .ch_reconfig_o(ch_reconfig[c*FUJ_NPAIR+:FUJ_NPAIR]),
          .ch_closed_o(ch_closed[c*FUJ_NPAIR+:FUJ_NPAIR]),
          .ch_coef_wr_i(rg_coef_wr[c]),
          .ch_coef_sb_i(rg_coef_sb),
          .ch_coef_bank_i(rg_coef_bank),
          .ch_coef_idx_i(rg_coef_idx),
          .ch_coef_wdata_i(rg_coef_wdata),
          .ch_coef_rdata_o(rg_coef_rdata[c*FUJ_COEF_W+:FUJ_COEF_W]),
          .ch_hw_wr_i(coef_wr_valid),
          .ch_hw_chain_i(coef_wr_chain),
          .ch_hw_sb_i(coef_wr_sb),
          .ch_hw_idx_i(coef_wr_idx),
          .ch_hw_data_i(coef_wr_data),
          .ch_sw_swap_i(rg_swap[c*FUJ_NSB+:FUJ_NSB]),
          .ch_hw_swap_i(sc_hw_swap[c*FUJ_NSB+:FUJ_NSB]),
          .ch_rollback_i(sc_rollback[c*FUJ_NSB+:FUJ_NSB]),
          .ch_flip_pend_o(rg_flip_pend[c*FUJ_NSB+:FUJ_NSB]),
          .ch_bank_sel_o(rg_bank_sel[c*FUJ_NSB+:FUJ_NSB]),
          .ch_idle_evt_o(rg_idle_evt[c]),
          .ch_stall_evt_o(rg_stall_evt[c]),
          .ch_sat_evt_o(rg_sat_evt[c]),
          .ch_beat_o(ch_beat[c*FUJ_BEAT_W+:FUJ_BEAT_W]),
          .ch_valid_o(ch_valid[c]),
          .ch_even_o(ch_even[c]),
          .ch_phase_o(ch_phase[c*FUJ_NPAIR*FUJ_PHASE_W+:FUJ_NPAIR*FUJ_PHASE_W]),
          .ch_theta_o(ch_theta[c*FUJ_NPAIR*FUJ_PHASE_IDX_W+:FUJ_NPAIR*FUJ_PHASE_IDX_W]),
          .ch_cfg_o(ch_cfg[c*FUJ_FC_W+:FUJ_FC_W]),
          .ch_active_o(ch_active[c*FUJ_NSB*FUJ_BANK_W+:FUJ_NSB*FUJ_BANK_W]),
          .ch_zero_o(ch_zero[c*FUJ_NSB+:FUJ_NSB])
      );
    end
  endgenerate

  // SCHEDULER
  wire sc_obs_edge;
  wire sc_orx_lost;
  wire sc_cap_start;
  wire sc_cap_done;
  wire [FUJ_OUT_W-1:0] sc_cap_outcome;
  wire sc_al_start;
  wire sc_al_done;
  wire [FUJ_OUT_W-1:0] sc_al_outcome;
  wire [FUJ_RES_W-1:0] sc_al_energy;
  wire sc_ca_start;
  wire sc_ca_done;
  wire [FUJ_OUT_W-1:0] sc_ca_outcome;
  wire [FUJ_RES_W-1:0] sc_ca_res;
  wire [FUJ_RES_W-1:0] sc_ca_energy;
  wire sc_sv_start;
  wire sc_sv_done;
  wire [FUJ_OUT_W-1:0] sc_sv_outcome;

  wire sc_orx_retune;
  wire [CHAIN_W-1:0] sc_orx_chain;
  wire [TUNE_W-1:0] sc_orx_tune;
  wire [SETTLE_W-1:0] sc_orx_settle;

  fuj_obs_edge u_obs_edge (
      .clk_obs(clk_obs),
      .clk_dp(clk_dp),
      .rst_dp_n(rst_dp_sync_n),
      .oe_edge_o(sc_obs_edge)
  );

  // REGION FILTER CHANGE
  // A commit that changed a pair's RTAP clears the residuals and provisional
  // flags of both its sub-bands, as a software coefficient write does, and
  // ends an owned slot of the pair with RECONFIG, as a closed pair does.
  // Banks and stored delays are kept.
  wire [N_CHAIN*FUJ_NSB-1:0] rtap_touch;

  generate
    for (c = 0; c < N_CHAIN * FUJ_NSB; c = c + 1) begin : g_rtap_touch
      assign rtap_touch[c] = rg_rtap_change[c/2];
    end
  endgenerate

  fuj_sched #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .FIFTH_EN(FIFTH_EN),
      .SLOT_LEN_W(SLOT_LEN_W),
      .SLOT_LEN_RESET(FUJ_SLOT_LEN_DEF)
  ) u_sched (
      .clk(clk_dp),
      .rst_n(rst_dp_sync_n),
      .sc_mode_i(rg_mode),
      .sc_frame_len_i(rg_frame_len),
      .sc_slot_len_i(rg_slot_len),
      .sc_frame_table_i(rg_frame_table),
      .sc_frame_commit_pend_i(rg_frame_commit_pend),
      .sc_frame_commit_done_o(sc_frame_commit_done),
      .sc_slot_idx_o(sc_slot_idx),
      .sc_owner_valid_o(sc_owner_valid),
      .sc_owner_chain_o(sc_owner_chain),
      .sc_owner_sb_o(sc_owner_sb),
      .sc_adapt_cfg_i(rg_adapt_cfg),
      .sc_adapt_en_i(rg_adapt_en),
      .sc_sb_en_i(rg_sb_en),
      .sc_sw_touch_i(rg_sw_touch | rtap_touch),
      .sc_quar_release_i(rg_quar_release),
      .sc_adapt_active_o(sc_adapt_active),
      .sc_quarantined_o(sc_quarantined),
      .sc_provisional_o(sc_provisional),
      .sc_irq_evt_o(sc_irq_evt),
      .sc_last_outcome_o(sc_last_outcome),
      .sc_fail_cnt_o(sc_fail_cnt),
      .sc_res_power_o(sc_res_power),
      .sc_ref_energy_o(sc_ref_energy),
      .sc_update_cnt_o(sc_update_cnt),
      .sc_beat_i(s_axis_tready),
      .sc_reconfig_i(ch_reconfig),
      .sc_closed_i(ch_closed | rg_rtap_change),
      .sc_hw_swap_o(sc_hw_swap),
      .sc_rollback_o(sc_rollback),
      .sc_obs_edge_i(sc_obs_edge),
      .sc_orx_lost_i(sc_orx_lost),
      .sc_orx_retune_o(sc_orx_retune),
      .sc_orx_chain_o(sc_orx_chain),
      .sc_orx_tune_o(sc_orx_tune),
      .sc_orx_settle_o(sc_orx_settle),
      .sc_slot_clear_o(sc_slot_clear),
      .sc_cap_start_o(sc_cap_start),
      .sc_cap_done_i(sc_cap_done),
      .sc_cap_outcome_i(sc_cap_outcome),
      .sc_al_start_o(sc_al_start),
      .sc_al_done_i(sc_al_done),
      .sc_al_outcome_i(sc_al_outcome),
      .sc_al_energy_i(sc_al_energy),
      .sc_ca_start_o(sc_ca_start),
      .sc_ca_done_i(sc_ca_done),
      .sc_ca_outcome_i(sc_ca_outcome),
      .sc_ca_res_i(sc_ca_res),
      .sc_ca_energy_i(sc_ca_energy),
      .sc_sv_start_o(sc_sv_start),
      .sc_sv_done_i(sc_sv_done),
      .sc_sv_outcome_i(sc_sv_outcome),
      .sc_hw_wr_en_o(sc_hw_wr_en),
      .sc_slot_live_o(sc_slot_live)
  );

  // ORX CONTROL OUTPUTS
  // The controls are gated with the reset pin and a run flag, because the
  // scheduler's state is only cleared at the first clock edge when the reset
  // is already low at power-up. The flag keeps the synchronized reset net,
  // which drives every clear of the domain, off the data paths.
  reg orx_run_q;

  always @(posedge clk_dp or negedge rst_dp_sync_n) begin
    if (!rst_dp_sync_n) orx_run_q <= 1'b0;
    else orx_run_q <= 1'b1;
  end

  wire orx_out_en = rst_dp_n & orx_run_q;

  assign orx_retune = orx_out_en & sc_orx_retune;
  assign orx_chain  = orx_out_en ? sc_orx_chain : {CHAIN_W{1'b0}};
  assign orx_tune   = orx_out_en ? sc_orx_tune : {TUNE_W{1'b0}};
  assign orx_settle = orx_out_en ? sc_orx_settle : {SETTLE_W{1'b0}};

  // ADAPTATION ENGINE
  wire al_start;
  wire [CHAIN_W-1:0] al_chain;
  wire [SB_W-1:0] al_sb;
  wire [FUJ_NOM_DELAY_W-1:0] al_nom_delay;
  wire [FUJ_ALIGN_Q_W-1:0] al_align_q;
  wire al_zero;
  wire al_half;
  wire al_done;
  wire [FUJ_OUT_W-1:0] al_outcome;
  wire [LAG_W-1:0] al_delay_int;
  wire [2:0] al_delay_frac;
  wire [FUJ_RES_W-1:0] al_energy;
  wire al_rp_start;
  wire [LAG_W-1:0] al_rp_delay;
  wire [LAG_W-1:0] al_rp_len;
  wire al_rp_done;
  wire al_ready;
  wire ca_valid;
  wire [FUJ_NORD*FUJ_CPLX_W-1:0] ca_phi;
  wire [FUJ_CPLX_W-1:0] ca_err;
  wire ca_last;

  fuj_adapt #(
      .N_CHAIN  (N_CHAIN),
      .FARROW_EN(FARROW_EN)
  ) u_adapt (
      .clk_dp(clk_dp),
      .rst_dp_n(rst_dp_sync_n),
      .clk_obs(clk_obs),
      .rst_obs_n(rst_obs_sync_n),
      .s_axis_orx_tvalid(s_axis_orx_tvalid),
      .s_axis_orx_tready(s_axis_orx_tready),
      .s_axis_orx_tdata(s_axis_orx_tdata),
      .s_axis_orx_tuser(s_axis_orx_tuser),
      .slot_clear(sc_slot_clear),
      .ad_owner_chain_i(sc_owner_chain),
      .ad_owner_sb_i(sc_owner_sb),
      .ad_retune_i(orx_retune),
      .ad_orx_lost_o(sc_orx_lost),
      .ad_cap_start_i(sc_cap_start),
      .ad_cap_done_o(sc_cap_done),
      .ad_cap_outcome_o(sc_cap_outcome),
      .ad_al_start_i(sc_al_start),
      .ad_al_done_o(sc_al_done),
      .ad_al_outcome_o(sc_al_outcome),
      .ad_al_energy_o(sc_al_energy),
      .ad_ca_start_i(sc_ca_start),
      .ad_ca_done_o(sc_ca_done),
      .ad_ca_outcome_o(sc_ca_outcome),
      .ad_ca_res_o(sc_ca_res),
      .ad_ca_energy_o(sc_ca_energy),
      .ad_sv_start_i(sc_sv_start),
      .ad_sv_done_o(sc_sv_done),
      .ad_sv_outcome_o(sc_sv_outcome),
      .ad_wr_en_i(sc_hw_wr_en),
      .ad_beat_i(ch_beat),
      .ad_valid_i(ch_valid),
      .ad_even_i(ch_even),
      .ad_adv_i(s_axis_tready),
      .ad_stall_i(rg_stall_evt),
      .ad_phase_i(ch_phase),
      .ad_theta_i(ch_theta),
      .ad_fc_i(ch_cfg),
      .ad_ac_i(rg_adapt_cfg),
      .ad_active_i(ch_active),
      .ad_zero_i(ch_zero),
      .coef_wr_valid(sv_wr_valid),
      .coef_wr_chain(coef_wr_chain),
      .coef_wr_sb(coef_wr_sb),
      .coef_wr_idx(coef_wr_idx),
      .coef_wr_data(coef_wr_data),
      .al_start(al_start),
      .al_chain(al_chain),
      .al_sb(al_sb),
      .al_nom_delay(al_nom_delay),
      .al_align_q(al_align_q),
      .al_zero(al_zero),
      .al_half(al_half),
      .al_done(al_done),
      .al_outcome(al_outcome),
      .al_delay_int(al_delay_int),
      .al_delay_frac(al_delay_frac),
      .al_energy(al_energy),
      .al_rp_start(al_rp_start),
      .al_rp_delay(al_rp_delay),
      .al_rp_len(al_rp_len),
      .al_rp_done(al_rp_done),
      .al_ready(al_ready),
      .ca_valid(ca_valid),
      .ca_phi(ca_phi),
      .ca_err(ca_err),
      .ca_last(ca_last)
  );

  // ALIGNMENT
  fuj_align #(
      .N_CHAIN  (N_CHAIN),
      .FARROW_EN(FARROW_EN)
  ) u_align (
      .clk          (clk_dp),
      .rst_n        (rst_dp_sync_n),
      .slot_clear   (sc_slot_clear),
      .al_start     (al_start),
      .al_chain     (al_chain),
      .al_sb        (al_sb),
      .al_nom_delay (al_nom_delay),
      .al_q         (al_align_q),
      .al_bank_zero (al_zero),
      .al_half      (al_half),
      .al_done      (al_done),
      .al_outcome   (al_outcome),
      .al_energy    (al_energy),
      .al_delay_int (al_delay_int),
      .al_delay_frac(al_delay_frac),
      .al_rp_start  (al_rp_start),
      .al_rp_delay  (al_rp_delay),
      .al_rp_len    (al_rp_len),
      .rp_valid     (ca_valid),
      .rp_ready     (al_ready),
      .rp_phi       (ca_phi),
      .rp_err       (ca_err),
      .rp_last      (ca_last),
      .rp_done      (al_rp_done),
      .al_reconfig_i(ch_reconfig),
      .al_live_i    (sc_slot_live),
      .al_delay_o   (rg_delay)
  );
endmodule
