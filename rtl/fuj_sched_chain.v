// Per-chain adaptation state: rotation, provisional updates, residuals and quarantine.
module fuj_sched_chain #(
    parameter integer FIFTH_EN = 1
) (
    clk,
    rst_n,
    sh_slot_end_i,
    sh_own_i,
    sh_sb_i,
    sh_outcome_i,
    sh_idle_i,
    sh_take_i,
    sh_res_wr_i,
    sh_res_i,
    sh_energy_i,
    sh_prov_clr_i,
    sh_adapt_en_i,
    sh_sb_en_i,
    sh_sw_touch_i,
    sh_release_i,
    sh_reconfig_i,
    sh_fail_limit_i,
    sh_ready_o,
    sh_next_sb_o,
    sh_active_o,
    sh_quar_o,
    sh_prov_o,
    sh_res_o,
    sh_energy_o,
    sh_update_cnt_o,
    sh_fail_cnt_o,
    sh_last_outcome_o,
    sh_irq_evt_o,
    sh_swap_o,
    sh_rollback_o
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer NSB = FUJ_NSB;
  localparam integer RES_W = FUJ_RES_W;
  localparam integer CNT_W = FUJ_UPDATE_CNT_W;
  localparam integer FAIL_W = FUJ_FAIL_CNT_W;
  localparam [NSB-1:0] SB_BUILT = (FIFTH_EN != 0) ? 4'b1111 : 4'b0011;
  localparam [FAIL_W-1:0] FAIL_MAX = {FAIL_W{1'b1}};
  localparam [1:0] ROT_RESET = 2'd3;  // so that the first slot takes L3
  localparam integer IRQ_QUARANTINE = 0;
  localparam integer IRQ_UPDATE = 1;
  localparam integer IRQ_FAIL = 2;
  localparam integer IRQ_ROLLBACK = 3;

  input wire clk;
  input wire rst_n;

  // slot end, from the frame and the phase sequencer
  input wire sh_slot_end_i;
  input wire sh_own_i;  // this chain owns the slot now ending
  input wire [1:0] sh_sb_i;
  input wire [FUJ_OUT_W-1:0] sh_outcome_i;  // final outcome, valid at the slot end
  input wire sh_idle_i;  // the slot idled on this chain's entry
  input wire sh_take_i;  // this chain owns the next slot

  // residual store and check, for the owner sub-band
  input wire sh_res_wr_i;
  input wire [RES_W-1:0] sh_res_i;
  input wire [RES_W-1:0] sh_energy_i;
  input wire sh_prov_clr_i;

  // register file and chain
  input wire sh_adapt_en_i;
  input wire [NSB-1:0] sh_sb_en_i;
  input wire [NSB-1:0] sh_sw_touch_i;
  input wire sh_release_i;
  input wire [FUJ_NPAIR-1:0] sh_reconfig_i;
  input wire [FAIL_W-1:0] sh_fail_limit_i;

  output wire sh_ready_o;
  output wire [1:0] sh_next_sb_o;
  output wire sh_active_o;
  output wire sh_quar_o;
  output wire [NSB-1:0] sh_prov_o;
  output wire [NSB*RES_W-1:0] sh_res_o;
  output wire [NSB*RES_W-1:0] sh_energy_o;
  output wire [NSB*CNT_W-1:0] sh_update_cnt_o;
  output wire [FAIL_W-1:0] sh_fail_cnt_o;
  output wire [FUJ_LAST_OUTCOME_W-1:0] sh_last_outcome_o;
  output wire [FUJ_IRQ_W-1:0] sh_irq_evt_o;
  output wire [NSB-1:0] sh_swap_o;
  output wire [NSB-1:0] sh_rollback_o;

  integer k;

  reg sh_quar_q;
  reg sh_active_q;
  reg [FAIL_W-1:0] sh_fail_q;
  reg [NSB-1:0] sh_prov_q;
  reg [1:0] sh_rot_q;
  reg [FUJ_LAST_OUTCOME_W-1:0] sh_last_q;

  // OUTCOME CLASSES
  wire sh_end = sh_slot_end_i & sh_own_i;
  wire sh_update = sh_end & (sh_outcome_i == FUJ_OUT_UPDATE);
  wire sh_counted = sh_end & (sh_outcome_i >= FUJ_OUT_ORX_TIMEOUT);
  wire sh_rolled = sh_end & (sh_outcome_i == FUJ_OUT_ROLLBACK);
  wire [NSB-1:0] sh_sb_hot = 4'b0001 << sh_sb_i;
  wire [NSB-1:0] sh_pair_clear = {{2{sh_reconfig_i[FUJ_PAIR5]}}, {2{sh_reconfig_i[FUJ_PAIR3]}}};
  wire [NSB-1:0] sh_wipe = sh_pair_clear | sh_sw_touch_i;

  // FAILURE COUNT AND QUARANTINE
  // A release in the cycle of a counted outcome clears the count first, and a
  // quarantine raised in that cycle wins over the release.
  wire [FAIL_W-1:0] sh_fail_base = sh_release_i ? {FAIL_W{1'b0}} : sh_fail_q;
  wire [FAIL_W-1:0] sh_fail_inc = (sh_fail_base == FAIL_MAX) ? FAIL_MAX : sh_fail_base + 1'b1;
  wire sh_trigger = sh_counted & ~sh_quar_q & (sh_fail_inc >= sh_fail_limit_i);
  wire sh_quar_n = (sh_quar_q & ~sh_release_i) | sh_trigger;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_fail_q   <= {FAIL_W{1'b0}};
      sh_quar_q   <= 1'b0;
      sh_active_q <= 1'b0;
    end else begin
      if (sh_update) sh_fail_q <= {FAIL_W{1'b0}};
      else if (sh_counted) sh_fail_q <= sh_fail_inc;
      else sh_fail_q <= sh_fail_base;
      sh_quar_q <= sh_quar_n;
      if (sh_slot_end_i) sh_active_q <= sh_adapt_en_i & ~sh_quar_n;
    end
  end

  // READINESS AND ROTATION
  wire [NSB-1:0] sh_sb_ok = sh_sb_en_i & SB_BUILT;
  reg [1:0] sh_next_sb;
  reg sh_next_found;
  reg [1:0] sh_probe;

  always @(*) begin
    sh_next_sb = 2'd0;
    sh_next_found = 1'b0;
    for (k = 1; k <= NSB; k = k + 1) begin
      sh_probe = sh_rot_q + k[1:0];
      if (!sh_next_found && sh_sb_ok[sh_probe]) begin
        sh_next_sb = sh_probe;
        sh_next_found = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_rot_q <= ROT_RESET;
    end else if (sh_take_i) begin
      sh_rot_q <= sh_next_sb;
    end
  end

  // PROVISIONAL FLAGS AND FLIP REQUESTS
  wire [NSB-1:0] sh_swap = {NSB{sh_update}} & sh_sb_hot & ~sh_pair_clear;
  // Only a provisional set is ever flipped back, whatever outcome code a unit returned.
  wire [NSB-1:0] sh_back = (({NSB{sh_rolled}} & sh_sb_hot) | {NSB{sh_trigger}}) & sh_prov_q &
      ~sh_pair_clear;
  wire [NSB-1:0] sh_prov_drop = sh_wipe | ({NSB{sh_prov_clr_i}} & sh_sb_hot) |
      ({NSB{sh_rolled}} & sh_sb_hot) | {NSB{sh_trigger}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_prov_q <= {NSB{1'b0}};
    end else begin
      sh_prov_q <= ((sh_prov_q & ~sh_prov_drop) | sh_swap) & ~sh_wipe & SB_BUILT;
    end
  end

  // RESIDUALS AND COUNTERS
  genvar s;
  generate
    for (s = 0; s < NSB; s = s + 1) begin : g_sb
      reg [RES_W-1:0] sh_res_q;
      reg [RES_W-1:0] sh_energy_q;
      reg [CNT_W-1:0] sh_cnt_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_res_q <= {RES_W{1'b0}};
          sh_energy_q <= {RES_W{1'b0}};
        end else if (sh_wipe[s]) begin
          sh_res_q <= {RES_W{1'b0}};
          sh_energy_q <= {RES_W{1'b0}};
        end else if (sh_res_wr_i && sh_sb_hot[s]) begin
          sh_res_q <= sh_res_i;
          sh_energy_q <= sh_energy_i;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_cnt_q <= {CNT_W{1'b0}};
        end else if (sh_swap[s]) begin
          sh_cnt_q <= sh_cnt_q + 1'b1;
        end
      end

      assign sh_res_o[RES_W*s+:RES_W] = sh_res_q;
      assign sh_energy_o[RES_W*s+:RES_W] = sh_energy_q;
      assign sh_update_cnt_o[CNT_W*s+:CNT_W] = sh_cnt_q;
    end
  endgenerate

  // LAST OUTCOME
  // An idle slot is not recorded while the chain is quarantined, so the
  // register keeps the outcome that caused the quarantine.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_last_q <= {FUJ_LAST_OUTCOME_W{1'b0}};
    end else if (sh_end) begin
      sh_last_q <= {1'b1, 2'd0, sh_sb_i, sh_outcome_i};
    end else if (sh_slot_end_i && sh_idle_i && !sh_quar_q) begin
      sh_last_q <= {1'b1, 2'd0, 2'd0, FUJ_OUT_IDLE};
    end
  end

  assign sh_irq_evt_o[IRQ_QUARANTINE] = sh_trigger;
  assign sh_irq_evt_o[IRQ_UPDATE] = sh_update;
  assign sh_irq_evt_o[IRQ_FAIL] = sh_counted;
  assign sh_irq_evt_o[IRQ_ROLLBACK] = sh_rolled;

  assign sh_ready_o = sh_adapt_en_i & ~sh_quar_n & (|sh_sb_ok);
  assign sh_next_sb_o = sh_next_sb;
  assign sh_active_o = sh_active_q;
  assign sh_quar_o = sh_quar_q;
  assign sh_prov_o = sh_prov_q;
  assign sh_fail_cnt_o = sh_fail_q;
  assign sh_last_outcome_o = sh_last_q;
  assign sh_swap_o = sh_swap;
  assign sh_rollback_o = sh_back;
endmodule
