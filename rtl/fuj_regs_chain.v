// Register window of one chain, with its shadow and active settings.
module fuj_regs_chain #(
    parameter integer CFR_EN   = 0,
    parameter integer FIFTH_EN = 1
) (
    clk,
    rst_n,
    rc_sel_i,
    rc_write_i,
    rc_off_i,
    rc_wdata_i,
    rc_strb_i,
    rc_wr_done_i,
    rc_rd_first_i,
    rc_err_o,
    rc_rdata_s1_o,
    rc_fwd_cfg_o,
    rc_adapt_cfg_o,
    rc_commit_pend_o,
    rc_commit_done_i,
    rc_coef_wr_o,
    rc_coef_rdata_i,
    rc_swap_o,
    rc_flip_pend_i,
    rc_bank_sel_i,
    rc_idle_evt_i,
    rc_stall_evt_i,
    rc_sat_evt_i,
    rc_adapt_active_i,
    rc_sw_touch_o,
    rc_rtap_change_o,
    rc_irq_o,
    rc_adapt_en_o,
    rc_sb_en_o,
    rc_quar_release_o,
    rc_quarantined_i,
    rc_provisional_i,
    rc_irq_evt_i,
    rc_last_outcome_i,
    rc_fail_cnt_i,
    rc_res_power_i,
    rc_update_cnt_i,
    rc_ref_energy_i,
    rc_delay_i
);

  // verilator lint_off UNUSEDPARAM
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [FUJ_NSB-1:0] SB_MASK = (FIFTH_EN != 0) ? 4'hf : 4'h3;
  localparam integer NTAP = FUJ_NSB * FUJ_XTAPS;
  localparam integer NRTAP = FUJ_NPAIR * FUJ_RTAPS;
  localparam integer RTAP_W = FUJ_RTAPS * FUJ_TAP_W;
  localparam [31:0] CNT_MAX = 32'hffff_ffff;
  localparam [3:0] COEF_IDX_END = FUJ_BANK_WORDS[3:0];  // mantissas and the shift
  localparam integer NPULSE = FUJ_CFR_NSTAGE * FUJ_CFR_TAPS;
  localparam [4:0] PULSE_IDX_END = FUJ_CFR_TAPS[4:0];
  localparam [6:0] RTAP_PAIR1 = FUJ_RTAPS[6:0];
  localparam [FUJ_SETTLE_W-1:0] SETTLE_MAX = FUJ_SETTLE_MAX[FUJ_SETTLE_W-1:0];
  localparam [FUJ_NOM_DELAY_W-1:0] NOM_DELAY_MAX = FUJ_NOM_DELAY_MAX[FUJ_NOM_DELAY_W-1:0];
  localparam [FUJ_AC_W-1:0] AC_RESET = ({{(FUJ_AC_W - FUJ_MU_W) {1'b0}}, FUJ_MU_RESET} << FUJ_AC_MU)
      | ({{(FUJ_AC_W - FUJ_FAIL_LIMIT_W) {1'b0}}, FUJ_FAIL_LIMIT_RESET} << FUJ_AC_FAIL_LIMIT)
      | ({{(FUJ_AC_W - FUJ_CLIP_LEVEL_W) {1'b0}}, FUJ_CLIP_LEVEL_RESET} << FUJ_AC_CLIP_LEVEL);

  // ARRAY EXTENTS IN BYTES
  localparam [11:0] ORX_TUNE_END = FUJ_RC_ORX_TUNE + 12'h010;
  localparam [11:0] NORM_GAIN_END = FUJ_RC_NORM_GAIN + 12'h010;
  localparam [11:0] RES_POWER_END = FUJ_RC_RES_POWER + 12'h020;
  localparam [11:0] UPDATE_CNT_END = FUJ_RC_UPDATE_CNT + 12'h010;
  localparam [11:0] REF_ENERGY_END = FUJ_RC_REF_ENERGY + 12'h020;
  localparam [11:0] DELAY_END = FUJ_RC_DELAY + 12'h010;
  localparam [11:0] XTAP_END = FUJ_RC_XTAP + 12'h100;
  localparam [11:0] ITAP_END = FUJ_RC_ITAP + 12'h100;
  localparam [11:0] RTAP_END = FUJ_RC_RTAP + 12'h180;
  localparam [11:0] COEF_END = FUJ_RC_COEF + 12'h200;
  localparam [11:0] CFR_THRESH_END = FUJ_RC_CFR_THRESH + 12'h008;
  localparam [11:0] CFR_PULSE_END = FUJ_RC_CFR_PULSE + 12'h200;

  input wire clk;
  input wire rst_n;

  // ACCESS FROM THE APB FRONT
  input wire rc_sel_i;  // captured window is this chain
  input wire rc_write_i;
  input wire [11:0] rc_off_i;  // captured byte offset, [1:0] zero
  input wire [31:0] rc_wdata_i;
  input wire [3:0] rc_strb_i;
  input wire rc_wr_done_i;
  input wire rc_rd_first_i;
  output wire rc_err_o;
  output reg [31:0] rc_rdata_s1_o;

  // CHAIN SIDE
  output wire [FUJ_FC_W-1:0] rc_fwd_cfg_o;
  output wire [FUJ_AC_W-1:0] rc_adapt_cfg_o;
  output wire rc_commit_pend_o;
  input wire rc_commit_done_i;
  output wire rc_coef_wr_o;
  input wire [31:0] rc_coef_rdata_i;
  output wire [FUJ_NSB-1:0] rc_swap_o;
  input wire [FUJ_NSB-1:0] rc_flip_pend_i;
  input wire [FUJ_NSB-1:0] rc_bank_sel_i;
  input wire rc_idle_evt_i;
  input wire rc_stall_evt_i;
  input wire rc_sat_evt_i;
  input wire rc_adapt_active_i;
  output wire [FUJ_NSB-1:0] rc_sw_touch_o;
  output wire [FUJ_NPAIR-1:0] rc_rtap_change_o;  // cycle after a commit that changed the pair's RTAP
  output wire rc_irq_o;

  // SCHEDULER SIDE
  output wire rc_adapt_en_o;
  output wire [FUJ_NSB-1:0] rc_sb_en_o;
  output wire rc_quar_release_o;
  input wire rc_quarantined_i;
  input wire [FUJ_NSB-1:0] rc_provisional_i;
  input wire [FUJ_IRQ_W-1:0] rc_irq_evt_i;
  input wire [FUJ_LAST_OUTCOME_W-1:0] rc_last_outcome_i;
  input wire [FUJ_FAIL_CNT_W-1:0] rc_fail_cnt_i;
  input wire [FUJ_NSB*FUJ_RES_W-1:0] rc_res_power_i;
  input wire [FUJ_NSB*FUJ_UPDATE_CNT_W-1:0] rc_update_cnt_i;
  input wire [FUJ_NSB*FUJ_RES_W-1:0] rc_ref_energy_i;
  input wire [FUJ_NSB*FUJ_DELAY_W-1:0] rc_delay_i;

  integer k;
  genvar g;

  // STORAGE
  reg ctrl_adapt_en_q;
  reg [FUJ_NSB-1:0] ctrl_sb_en_q;
  reg commit_pend_q;
  reg [FUJ_IRQ_W-1:0] irq_status_q;
  reg [FUJ_IRQ_W-1:0] irq_enable_q;
  reg [31:0] idle_cnt_q;
  reg [31:0] stall_cnt_q;
  reg [31:0] sat_cnt_q;

  reg fwd_bypass_q;
  reg [FUJ_PHASE_W-1:0] nco3_q;
  reg [FUJ_PHASE_W-1:0] nco5_q;
  reg [FUJ_TAP_W-1:0] xtap_q[0:NTAP-1];
  reg [FUJ_TAP_W-1:0] itap_q[0:NTAP-1];

  reg [FUJ_SETTLE_W-1:0] settle_q;
  reg [FUJ_NOM_DELAY_W-1:0] nom_delay_q;
  reg [FUJ_LAMBDA_W-1:0] lambda_q;
  reg [FUJ_MU_W-1:0] mu_q;
  reg [FUJ_NORM_BOUND_W-1:0] norm_bound_q;
  reg [FUJ_RB_MARGIN_W-1:0] rb_margin_q;
  reg [FUJ_ALIGN_Q_W-1:0] align_q_q;
  reg [FUJ_CLIP_LIMIT_W-1:0] clip_limit_q;
  reg [FUJ_FAIL_LIMIT_W-1:0] fail_limit_q;
  reg [FUJ_MIN_ENERGY_W-1:0] min_energy_q;
  reg [FUJ_CLIP_LEVEL_W-1:0] clip_level_q;
  reg [FUJ_ORX_TUNE_W-1:0] orx_tune_q[0:FUJ_NSB-1];
  reg [FUJ_NORM_GAIN_W-1:0] norm_gain_q[0:FUJ_NSB-1];
  reg [FUJ_TAP_W-1:0] rtap_q[0:NRTAP-1];

  reg [FUJ_AC_W-1:0] active_q;
  wire [FUJ_AC_W-1:0] shadow_ac;

  // ADDRESS DECODE
  wire [11:0] off = rc_off_i;
  // XTAP and ITAP start on 256-byte boundaries and RTAP on a 512-byte one, so
  // their word offsets are the array indices. REF_ENERGY starts 16 bytes
  // into a 32-byte block.
  wire [2:0] ref_word = off[4:2] - 3'd4;

  wire hit_ctrl = off == FUJ_RC_CTRL;
  wire hit_commit = off == FUJ_RC_COMMIT;
  wire hit_status = off == FUJ_RC_STATUS;
  wire hit_swap = off == FUJ_RC_SWAP;
  wire hit_irq_status = off == FUJ_RC_IRQ_STATUS;
  wire hit_irq_enable = off == FUJ_RC_IRQ_ENABLE;
  wire hit_quar_release = off == FUJ_RC_QUAR_RELEASE;
  wire hit_idle_cnt = off == FUJ_RC_IDLE_CNT;
  wire hit_stall_cnt = off == FUJ_RC_STALL_CNT;
  wire hit_sat_cnt = off == FUJ_RC_SAT_CNT;
  wire hit_last_outcome = off == FUJ_RC_LAST_OUTCOME;
  wire hit_fail_cnt = off == FUJ_RC_FAIL_CNT;
  wire hit_fwd_ctrl = off == FUJ_RC_FWD_CTRL;
  wire hit_nco3 = off == FUJ_RC_NCO3_FREQ;
  wire hit_nco5 = off == FUJ_RC_NCO5_FREQ;
  wire hit_settle = off == FUJ_RC_ORX_SETTLE;
  wire hit_nom_delay = off == FUJ_RC_NOM_DELAY;
  wire hit_lambda = off == FUJ_RC_LAMBDA;
  wire hit_mu = off == FUJ_RC_MU;
  wire hit_norm_bound = off == FUJ_RC_NORM_BOUND;
  wire hit_rb_margin = off == FUJ_RC_RB_MARGIN;
  wire hit_align_q = off == FUJ_RC_ALIGN_Q;
  wire hit_clip_limit = off == FUJ_RC_CLIP_LIMIT;
  wire hit_fail_limit = off == FUJ_RC_FAIL_LIMIT;
  wire hit_min_energy = off == FUJ_RC_MIN_ENERGY;
  wire hit_clip_level = off == FUJ_RC_CLIP_LEVEL;
  wire hit_orx_tune = (off >= FUJ_RC_ORX_TUNE) && (off < ORX_TUNE_END);
  wire hit_norm_gain = (off >= FUJ_RC_NORM_GAIN) && (off < NORM_GAIN_END);
  wire hit_res_power = (off >= FUJ_RC_RES_POWER) && (off < RES_POWER_END);
  wire hit_update_cnt = (off >= FUJ_RC_UPDATE_CNT) && (off < UPDATE_CNT_END);
  wire hit_ref_energy = (off >= FUJ_RC_REF_ENERGY) && (off < REF_ENERGY_END);
  wire hit_delay = (off >= FUJ_RC_DELAY) && (off < DELAY_END);
  wire hit_xtap = (off >= FUJ_RC_XTAP) && (off < XTAP_END);
  wire hit_itap = (off >= FUJ_RC_ITAP) && (off < ITAP_END);
  wire hit_rtap = (off >= FUJ_RC_RTAP) && (off < RTAP_END);
  wire hit_coef = (off >= FUJ_RC_COEF) && (off < COEF_END) && (off[5:2] < COEF_IDX_END);
  wire hit_cfr_ctrl = off == FUJ_RC_CFR_CTRL;
  wire hit_cfr_thresh = (off >= FUJ_RC_CFR_THRESH) && (off < CFR_THRESH_END);
  wire hit_cfr_pulse = (off >= FUJ_RC_CFR_PULSE) && (off < CFR_PULSE_END) &&
      (off[7] == 1'b0) && (off[6:2] < PULSE_IDX_END);
  wire hit_cfr = hit_cfr_ctrl | hit_cfr_thresh | hit_cfr_pulse;

  // sub-band, word and tap indices of the arrays
  wire [1:0] sb4 = off[3:2];
  wire [1:0] res_sb = off[4:3];
  wire res_hi = off[2];
  wire [1:0] ref_sb = ref_word[2:1];
  wire ref_hi = ref_word[0];
  wire [5:0] tap_idx = off[7:2];
  wire [6:0] rtap_idx = off[8:2];
  wire [1:0] coef_sb = off[8:7];
  wire coef_bank = off[6];
  // CFR_THRESH[1] sits at 0x808 and CFR_PULSE[1] at 0xa00
  wire cfr_stage = hit_cfr_thresh ? off[3] : off[9];
  wire [4:0] pulse_tap = off[6:2];

  wire fifth_reg = hit_nco5
      | ((hit_orx_tune | hit_norm_gain | hit_update_cnt | hit_delay) & off[3])
      | (hit_res_power & off[4])
      | (hit_ref_energy & ref_word[2])
      | ((hit_xtap | hit_itap) & off[7])
      | (hit_rtap & (rtap_idx >= RTAP_PAIR1))
      | (hit_coef & off[8]);

  wire hit_rw = hit_ctrl | hit_irq_enable | hit_fwd_ctrl | hit_nco3 | hit_nco5 | hit_settle
      | hit_nom_delay | hit_lambda | hit_mu | hit_norm_bound | hit_rb_margin | hit_align_q
      | hit_clip_limit | hit_fail_limit | hit_min_energy | hit_clip_level | hit_orx_tune
      | hit_norm_gain | hit_xtap | hit_itap | hit_rtap | hit_coef | hit_cfr;
  wire hit_wo = hit_commit | hit_swap | hit_quar_release;
  wire hit_w1c_rc = hit_irq_status | hit_idle_cnt | hit_stall_cnt | hit_sat_cnt;
  wire hit_ro = hit_status | hit_last_outcome | hit_fail_cnt | hit_res_power | hit_update_cnt
      | hit_ref_energy | hit_delay;
  wire mapped = (hit_rw | hit_wo | hit_w1c_rc | hit_ro) & ~(fifth_reg & (FIFTH_EN == 0))
      & ~(hit_cfr & (CFR_EN == 0));

  // WRITE DATA MERGE
  wire [31:0] byte_mask = {
    {8{rc_strb_i[3]}}, {8{rc_strb_i[2]}}, {8{rc_strb_i[1]}}, {8{rc_strb_i[0]}}
  };
  wire lane0 = rc_strb_i[0];

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function [15:0] merge16;
    input [15:0] old_value;
    input [15:0] new_value;
    input [1:0] strb;
    begin
      merge16 = {
        strb[1] ? new_value[15:8] : old_value[15:8], strb[0] ? new_value[7:0] : old_value[7:0]
      };
    end
  endfunction

  wire [15:0] wdata_lo = rc_wdata_i[15:0];
  wire [1:0] strb_lo = rc_strb_i[1:0];
  wire [15:0] clip_limit_new = merge16({3'd0, clip_limit_q}, wdata_lo, strb_lo);
  wire [15:0] nom_delay_new = merge16({5'd0, nom_delay_q}, wdata_lo, strb_lo);
  wire [FUJ_SETTLE_W-1:0] settle_new = merge16(settle_q, wdata_lo, strb_lo);
  wire [FUJ_MU_W-1:0] mu_new = merge16(mu_q, wdata_lo, strb_lo);
  wire [15:0] cfr_thresh_new;
  wire [FUJ_FAIL_LIMIT_W-1:0] fail_limit_new =
      lane0 ? rc_wdata_i[FUJ_FAIL_LIMIT_W-1:0] : fail_limit_q;
  wire unused_merge = ^{clip_limit_new[15:FUJ_CLIP_LIMIT_W], nom_delay_new[15:FUJ_NOM_DELAY_W]};

  // ACCESS CHECKS
  wire range_bad = (hit_settle & (settle_new > SETTLE_MAX))
      | (hit_nom_delay & (nom_delay_new[FUJ_NOM_DELAY_W-1:0] > NOM_DELAY_MAX))
      | (hit_mu & (mu_new > FUJ_MU_MAX))
      | (hit_fail_limit & (fail_limit_new == 4'd0))
      | (hit_cfr_thresh & (cfr_thresh_new > FUJ_CFR_THRESH_MAX))
      | (hit_swap & lane0 & (|(rc_wdata_i[FUJ_NSB-1:0] & ~SB_MASK)));

  // Coefficient writes and swaps follow the chain's bank state in this very cycle.
  wire [FUJ_NSB-1:0] flip_pend = rc_flip_pend_i & SB_MASK;
  wire [FUJ_NSB-1:0] bank_sel = rc_bank_sel_i & SB_MASK;
  wire bank_busy = rc_adapt_active_i | (|flip_pend);
  wire coef_bad = (hit_coef & (bank_busy | (coef_bank == bank_sel[coef_sb]) | (rc_strb_i != 4'hf)))
      | (hit_swap & bank_busy);

  wire access_bad = ~mapped | (rc_write_i & (hit_ro | range_bad | coef_bad));
  assign rc_err_o = rc_sel_i & access_bad;

  wire wr_ok = rc_wr_done_i & rc_sel_i & ~access_bad;

  // COMMANDS AND PULSES
  wire commit_set = wr_ok & hit_commit & lane0 & rc_wdata_i[0];
  wire irq_write = wr_ok & hit_irq_status & lane0;
  wire [FUJ_IRQ_W-1:0] irq_clear = irq_write ? rc_wdata_i[FUJ_IRQ_W-1:0] : {FUJ_IRQ_W{1'b0}};

  assign rc_quar_release_o = wr_ok & hit_quar_release & lane0 & rc_wdata_i[0];
  assign rc_swap_o = (wr_ok & hit_swap & lane0) ? rc_wdata_i[FUJ_NSB-1:0] : {FUJ_NSB{1'b0}};
  assign rc_coef_wr_o = wr_ok & hit_coef;
  assign rc_sw_touch_o = rc_swap_o | ({FUJ_NSB{rc_coef_wr_o}} & (4'b0001 << coef_sb));

  // CONTROL, COMMIT AND INTERRUPTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_adapt_en_q <= 1'b0;
      ctrl_sb_en_q <= {FUJ_NSB{1'b0}};
      irq_enable_q <= {FUJ_IRQ_W{1'b0}};
    end else begin
      if (wr_ok & hit_ctrl & lane0) begin
        ctrl_adapt_en_q <= rc_wdata_i[0];
        ctrl_sb_en_q <= rc_wdata_i[7:4] & SB_MASK;
      end
      if (wr_ok & hit_irq_enable & lane0) begin
        irq_enable_q <= rc_wdata_i[FUJ_IRQ_W-1:0];
      end
    end
  end

  // A commit written in the cycle of commit_done is a new one, so it sets the flag again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pend_q <= 1'b0;
    end else begin
      commit_pend_q <= commit_set | (commit_pend_q & ~rc_commit_done_i);
    end
  end

  // An event wins over a clear of the same bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {FUJ_IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | rc_irq_evt_i;
    end
  end

  assign rc_commit_pend_o = commit_pend_q;
  assign rc_irq_o = |(irq_status_q & irq_enable_q);
  assign rc_adapt_en_o = ctrl_adapt_en_q;
  assign rc_sb_en_o = ctrl_sb_en_q;

  // COUNTERS
  // A write clears the counter and drops an event of the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cnt_q  <= 32'd0;
      stall_cnt_q <= 32'd0;
      sat_cnt_q   <= 32'd0;
    end else begin
      if (wr_ok & hit_idle_cnt) begin
        idle_cnt_q <= 32'd0;
      end else if (rc_idle_evt_i && (idle_cnt_q != CNT_MAX)) begin
        idle_cnt_q <= idle_cnt_q + 32'd1;
      end
      if (wr_ok & hit_stall_cnt) begin
        stall_cnt_q <= 32'd0;
      end else if (rc_stall_evt_i && (stall_cnt_q != CNT_MAX)) begin
        stall_cnt_q <= stall_cnt_q + 32'd1;
      end
      if (wr_ok & hit_sat_cnt) begin
        sat_cnt_q <= 32'd0;
      end else if (rc_sat_evt_i && (sat_cnt_q != CNT_MAX)) begin
        sat_cnt_q <= sat_cnt_q + 32'd1;
      end
    end
  end

  // FORWARD SHADOW SETTINGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_bypass_q <= 1'b0;
      nco3_q <= {FUJ_PHASE_W{1'b0}};
      nco5_q <= {FUJ_PHASE_W{1'b0}};
      for (k = 0; k < NTAP; k = k + 1) begin
        xtap_q[k] <= {FUJ_TAP_W{1'b0}};
        itap_q[k] <= {FUJ_TAP_W{1'b0}};
      end
    end else if (wr_ok) begin
      if (hit_fwd_ctrl & lane0) begin
        fwd_bypass_q <= rc_wdata_i[0];
      end
      if (hit_nco3) begin
        nco3_q <= merge(nco3_q, rc_wdata_i, byte_mask);
      end
      if (hit_nco5) begin
        nco5_q <= merge(nco5_q, rc_wdata_i, byte_mask);
      end
      if (hit_xtap) begin
        xtap_q[tap_idx] <= merge16(xtap_q[tap_idx], wdata_lo, strb_lo);
      end
      if (hit_itap) begin
        itap_q[tap_idx] <= merge16(itap_q[tap_idx], wdata_lo, strb_lo);
      end
    end
  end

  assign rc_fwd_cfg_o[FUJ_FC_BYPASS] = fwd_bypass_q;
  assign rc_fwd_cfg_o[FUJ_FC_NCO3+:FUJ_PHASE_W] = nco3_q;
  assign rc_fwd_cfg_o[FUJ_FC_NCO5+:FUJ_PHASE_W] = nco5_q;

  // CFR SHADOW SETTINGS
  // Without the CFR the fields keep their reset values, so both stages read as bypassed.
  wire [FUJ_CFR_NSTAGE-1:0] cfr_ctrl;
  wire [15:0] cfr_thresh_rd;
  wire [31:0] cfr_pulse_rd;

  generate
    if (CFR_EN != 0) begin : g_cfr
      reg [FUJ_CFR_NSTAGE-1:0] cfr_ctrl_q;
      reg [15:0] cfr_thresh_q[0:FUJ_CFR_NSTAGE-1];
      reg [FUJ_CPLX_W-1:0] cfr_pulse_q[0:NPULSE-1];
      wire [5:0] pulse_idx = cfr_stage ? {1'b0, pulse_tap} + FUJ_CFR_TAPS[5:0] : {1'b0, pulse_tap};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfr_ctrl_q <= FUJ_CFR_CTRL_RESET;
          for (k = 0; k < FUJ_CFR_NSTAGE; k = k + 1) begin
            cfr_thresh_q[k] <= 16'd0;
          end
          for (k = 0; k < NPULSE; k = k + 1) begin
            cfr_pulse_q[k] <= {FUJ_CPLX_W{1'b0}};
          end
        end else if (wr_ok) begin
          if (hit_cfr_ctrl & lane0) begin
            cfr_ctrl_q <= rc_wdata_i[FUJ_CFR_NSTAGE-1:0];
          end
          if (hit_cfr_thresh) begin
            cfr_thresh_q[cfr_stage] <= cfr_thresh_new;
          end
          if (hit_cfr_pulse) begin
            cfr_pulse_q[pulse_idx] <= merge(cfr_pulse_q[pulse_idx], rc_wdata_i, byte_mask);
          end
        end
      end

      assign cfr_ctrl = cfr_ctrl_q;
      assign cfr_thresh_new = merge16(cfr_thresh_q[cfr_stage], wdata_lo, strb_lo);
      assign cfr_thresh_rd = cfr_thresh_q[cfr_stage];
      assign cfr_pulse_rd = cfr_pulse_q[pulse_idx];

      for (g = 0; g < FUJ_CFR_NSTAGE; g = g + 1) begin : g_thresh
        assign rc_fwd_cfg_o[FUJ_FC_CFR_THRESH+16*g+:16] = cfr_thresh_q[g];
      end
      for (g = 0; g < NPULSE; g = g + 1) begin : g_pulse
        assign rc_fwd_cfg_o[FUJ_FC_CFR_PULSE+FUJ_CPLX_W*g+:FUJ_CPLX_W] = cfr_pulse_q[g];
      end
    end else begin : g_no_cfr
      assign cfr_ctrl = FUJ_CFR_CTRL_RESET;
      assign cfr_thresh_new = 16'd0;
      assign cfr_thresh_rd = 16'd0;
      assign cfr_pulse_rd = 32'd0;
      wire unused_cfr = ^{cfr_stage, pulse_tap};
      assign rc_fwd_cfg_o[FUJ_FC_W-1:FUJ_FC_CFR_THRESH] = {(FUJ_FC_W - FUJ_FC_CFR_THRESH) {1'b0}};
    end
  endgenerate

  assign rc_fwd_cfg_o[FUJ_FC_CFR_CTRL+:FUJ_CFR_NSTAGE] = cfr_ctrl;
  generate
    for (g = 0; g < NTAP; g = g + 1) begin : g_fwd_taps
      assign rc_fwd_cfg_o[FUJ_FC_XTAP+FUJ_TAP_W*g+:FUJ_TAP_W] = xtap_q[g];
      assign rc_fwd_cfg_o[FUJ_FC_ITAP+FUJ_TAP_W*g+:FUJ_TAP_W] = itap_q[g];
    end
  endgenerate

  // ADAPTATION SHADOW SETTINGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= {FUJ_SETTLE_W{1'b0}};
      nom_delay_q <= {FUJ_NOM_DELAY_W{1'b0}};
      lambda_q <= {FUJ_LAMBDA_W{1'b0}};
      mu_q <= FUJ_MU_RESET;
      norm_bound_q <= {FUJ_NORM_BOUND_W{1'b0}};
      rb_margin_q <= {FUJ_RB_MARGIN_W{1'b0}};
      align_q_q <= {FUJ_ALIGN_Q_W{1'b0}};
      clip_limit_q <= {FUJ_CLIP_LIMIT_W{1'b0}};
      fail_limit_q <= FUJ_FAIL_LIMIT_RESET;
      min_energy_q <= {FUJ_MIN_ENERGY_W{1'b0}};
      clip_level_q <= FUJ_CLIP_LEVEL_RESET;
      for (k = 0; k < FUJ_NSB; k = k + 1) begin
        orx_tune_q[k]  <= {FUJ_ORX_TUNE_W{1'b0}};
        norm_gain_q[k] <= {FUJ_NORM_GAIN_W{1'b0}};
      end
      for (k = 0; k < NRTAP; k = k + 1) begin
        rtap_q[k] <= {FUJ_TAP_W{1'b0}};
      end
    end else if (wr_ok) begin
      if (hit_settle) begin
        settle_q <= settle_new;
      end
      if (hit_nom_delay) begin
        nom_delay_q <= nom_delay_new[FUJ_NOM_DELAY_W-1:0];
      end
      if (hit_lambda) begin
        lambda_q <= merge16(lambda_q, wdata_lo, strb_lo);
      end
      if (hit_mu) begin
        mu_q <= mu_new;
      end
      if (hit_norm_bound) begin
        norm_bound_q <= merge(norm_bound_q, rc_wdata_i, byte_mask);
      end
      if (hit_rb_margin) begin
        rb_margin_q <= merge16(rb_margin_q, wdata_lo, strb_lo);
      end
      if (hit_align_q & lane0) begin
        align_q_q <= rc_wdata_i[FUJ_ALIGN_Q_W-1:0];
      end
      if (hit_clip_limit) begin
        clip_limit_q <= clip_limit_new[FUJ_CLIP_LIMIT_W-1:0];
      end
      if (hit_fail_limit) begin
        fail_limit_q <= fail_limit_new;
      end
      if (hit_min_energy) begin
        min_energy_q <= merge(min_energy_q, rc_wdata_i, byte_mask);
      end
      if (hit_clip_level) begin
        clip_level_q <= merge16(clip_level_q, wdata_lo, strb_lo);
      end
      if (hit_orx_tune) begin
        orx_tune_q[sb4] <= merge16(orx_tune_q[sb4], wdata_lo, strb_lo);
      end
      if (hit_norm_gain) begin
        norm_gain_q[sb4] <= merge(norm_gain_q[sb4], rc_wdata_i, byte_mask);
      end
      if (hit_rtap) begin
        rtap_q[rtap_idx] <= merge16(rtap_q[rtap_idx], wdata_lo, strb_lo);
      end
    end
  end

  assign shadow_ac[FUJ_AC_SETTLE+:FUJ_SETTLE_W] = settle_q;
  assign shadow_ac[FUJ_AC_NOM_DELAY+:FUJ_NOM_DELAY_W] = nom_delay_q;
  assign shadow_ac[FUJ_AC_LAMBDA+:FUJ_LAMBDA_W] = lambda_q;
  assign shadow_ac[FUJ_AC_MU+:FUJ_MU_W] = mu_q;
  assign shadow_ac[FUJ_AC_NORM_BOUND+:FUJ_NORM_BOUND_W] = norm_bound_q;
  assign shadow_ac[FUJ_AC_RB_MARGIN+:FUJ_RB_MARGIN_W] = rb_margin_q;
  assign shadow_ac[FUJ_AC_ALIGN_Q+:FUJ_ALIGN_Q_W] = align_q_q;
  assign shadow_ac[FUJ_AC_CLIP_LIMIT+:FUJ_CLIP_LIMIT_W] = clip_limit_q;
  assign shadow_ac[FUJ_AC_FAIL_LIMIT+:FUJ_FAIL_LIMIT_W] = fail_limit_q;
  assign shadow_ac[FUJ_AC_MIN_ENERGY+:FUJ_MIN_ENERGY_W] = min_energy_q;
  assign shadow_ac[FUJ_AC_CLIP_LEVEL+:FUJ_CLIP_LEVEL_W] = clip_level_q;
  generate
    for (g = 0; g < FUJ_NSB; g = g + 1) begin : g_ac_sb
      assign shadow_ac[FUJ_AC_ORX_TUNE+FUJ_ORX_TUNE_W*g+:FUJ_ORX_TUNE_W] = orx_tune_q[g];
      assign shadow_ac[FUJ_AC_NORM_GAIN+FUJ_NORM_GAIN_W*g+:FUJ_NORM_GAIN_W] = norm_gain_q[g];
    end
    for (g = 0; g < NRTAP; g = g + 1) begin : g_ac_rtap
      assign shadow_ac[FUJ_AC_RTAP+FUJ_TAP_W*g+:FUJ_TAP_W] = rtap_q[g];
    end
  endgenerate

  // ACTIVE ADAPTATION SETTINGS
  // The copy takes the shadow as it stood before this cycle's write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= AC_RESET;
    end else if (rc_commit_done_i) begin
      active_q <= shadow_ac;
    end
  end

  assign rc_adapt_cfg_o = active_q;

  // REGION FILTER CHANGE
  // The pair's stored residuals were measured through the old filter. The
  // wide compare goes straight into a flop, so the clear it causes follows
  // the application cycle by one.
  reg [FUJ_NPAIR-1:0] rtap_change_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtap_change_q <= {FUJ_NPAIR{1'b0}};
    end else begin
      for (k = 0; k < FUJ_NPAIR; k = k + 1) begin
        rtap_change_q[k] <= rc_commit_done_i &
            (shadow_ac[FUJ_AC_RTAP+RTAP_W*k+:RTAP_W] != active_q[FUJ_AC_RTAP+RTAP_W*k+:RTAP_W]);
      end
    end
  end

  assign rc_rtap_change_o = rtap_change_q;

  // READ MULTIPLEXER
  reg [31:0] rd_value;

  always @* begin
    rd_value = 32'd0;
    case (off)
      FUJ_RC_CTRL: rd_value = {24'd0, ctrl_sb_en_q, 3'd0, ctrl_adapt_en_q};
      FUJ_RC_STATUS:
      rd_value = {
        16'd0,
        rc_provisional_i & SB_MASK,
        bank_sel,
        flip_pend,
        1'b0,
        rc_quarantined_i,
        rc_adapt_active_i,
        commit_pend_q
      };
      FUJ_RC_IRQ_STATUS: rd_value = {28'd0, irq_status_q};
      FUJ_RC_IRQ_ENABLE: rd_value = {28'd0, irq_enable_q};
      FUJ_RC_IDLE_CNT: rd_value = idle_cnt_q;
      FUJ_RC_STALL_CNT: rd_value = stall_cnt_q;
      FUJ_RC_SAT_CNT: rd_value = sat_cnt_q;
      FUJ_RC_LAST_OUTCOME: rd_value = {23'd0, rc_last_outcome_i & 9'h13f};
      FUJ_RC_FAIL_CNT: rd_value = {28'd0, rc_fail_cnt_i};
      FUJ_RC_FWD_CTRL: rd_value = {31'd0, fwd_bypass_q};
      FUJ_RC_NCO3_FREQ: rd_value = nco3_q;
      FUJ_RC_NCO5_FREQ: rd_value = nco5_q;
      FUJ_RC_ORX_SETTLE: rd_value = {16'd0, settle_q};
      FUJ_RC_NOM_DELAY: rd_value = {21'd0, nom_delay_q};
      FUJ_RC_LAMBDA: rd_value = {16'd0, lambda_q};
      FUJ_RC_MU: rd_value = {16'd0, mu_q};
      FUJ_RC_NORM_BOUND: rd_value = norm_bound_q;
      FUJ_RC_RB_MARGIN: rd_value = {16'd0, rb_margin_q};
      FUJ_RC_ALIGN_Q: rd_value = {27'd0, align_q_q};
      FUJ_RC_CLIP_LIMIT: rd_value = {19'd0, clip_limit_q};
      FUJ_RC_FAIL_LIMIT: rd_value = {28'd0, fail_limit_q};
      FUJ_RC_MIN_ENERGY: rd_value = min_energy_q;
      FUJ_RC_CLIP_LEVEL: rd_value = {16'd0, clip_level_q};
      default: rd_value = 32'd0;
    endcase
    if (hit_orx_tune) begin
      rd_value = {16'd0, orx_tune_q[sb4]};
    end
    if (hit_norm_gain) begin
      rd_value = norm_gain_q[sb4];
    end
    if (hit_res_power) begin
      rd_value = res_hi ? {16'd0, rc_res_power_i[FUJ_RES_W*res_sb+32+:16]} :
          rc_res_power_i[FUJ_RES_W*res_sb+:32];
    end
    if (hit_update_cnt) begin
      rd_value = rc_update_cnt_i[FUJ_UPDATE_CNT_W*sb4+:FUJ_UPDATE_CNT_W];
    end
    if (hit_ref_energy) begin
      rd_value = ref_hi ? {16'd0, rc_ref_energy_i[FUJ_RES_W*ref_sb+32+:16]} :
          rc_ref_energy_i[FUJ_RES_W*ref_sb+:32];
    end
    if (hit_delay) begin
      rd_value = {16'd0, rc_delay_i[FUJ_DELAY_W*sb4+:FUJ_DELAY_W]};
    end
    if (hit_xtap) begin
      rd_value = {16'd0, xtap_q[tap_idx]};
    end
    if (hit_itap) begin
      rd_value = {16'd0, itap_q[tap_idx]};
    end
    if (hit_rtap) begin
      rd_value = {16'd0, rtap_q[rtap_idx]};
    end
    if (hit_coef) begin
      rd_value = rc_coef_rdata_i;
    end
    if (hit_cfr_ctrl) begin
      rd_value = {30'd0, cfr_ctrl};
    end
    if (hit_cfr_thresh) begin
      rd_value = {16'd0, cfr_thresh_rd};
    end
    if (hit_cfr_pulse) begin
      rd_value = cfr_pulse_rd;
    end
  end

  // First read stage. An unselected or refused window loads zero, so the front ORs the windows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_rdata_s1_o <= 32'd0;
    end else if (rc_rd_first_i) begin
      rc_rdata_s1_o <= (rc_sel_i & ~access_bad) ? rd_value : 32'd0;
    end
  end

endmodule
