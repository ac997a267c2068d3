// Unit testbench of the APB register file against a cycle model built from the register map table.
`timescale 1ns / 1ps

module tb_regs;
  import fuj_tb_pkg::*;

  parameter int N_CHAIN = 8;
  parameter int FRAME_SLOTS = 32;
  parameter int CFR_EN = 0;
  parameter int FIFTH_EN = 1;
  parameter int FARROW_EN = 1;
  parameter int RANDOM_OPS = 20000;

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam int NSB = 4;
  localparam int NK = 13;  // twelve mantissas and COEF_EXP
  localparam bit [3:0] SB_MASK = (FIFTH_EN != 0) ? 4'hf : 4'h3;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int ACCESS_LIMIT = 64;

  // REGISTER MAP TABLE
  // Offsets, resets, fields and ranges are transcribed from the register map of the interface
  // specification, not from the RTL or its include file.
  typedef enum {
    K_RW,     // read-write storage
    K_CONST,  // read-only constant
    K_HW,     // read-only, driven by the scheduler or the chain
    K_CMD,    // write-only command
    K_W1C,
    K_RC,     // counter cleared by a write
    K_COEF
  } kind_e;

  typedef enum {
    V_NONE,
    V_FWD,
    V_ADAPT
  } vec_e;

  typedef struct {
    string name;
    int off;
    kind_e kind;
    bit [31:0] rst;
    bit [31:0] mask;
    longint lo;
    longint hi;
    bit fifth;
    vec_e vec;
    int pos;  // field position in the exported vector
    int width;
  } reg_t;

  reg_t gtab[$];
  reg_t ctab[$];
  int   gidx[int];
  int   cidx[int];

  function automatic void add(bit in_global, string name, int off, kind_e kind, bit [31:0] rst,
                              bit [31:0] mask, longint lo = 1, longint hi = 0, bit fifth = 0,
                              vec_e vec = V_NONE, int pos = 0, int width = 0);
    reg_t r;
    r.name = name;
    r.off = off;
    r.kind = kind;
    r.rst = rst;
    r.mask = mask;
    r.lo = lo;
    r.hi = hi;
    r.fifth = fifth;
    r.vec = vec;
    r.pos = pos;
    r.width = width;
    if (in_global) begin
      gidx[off] = gtab.size();
      gtab.push_back(r);
    end else begin
      cidx[off] = ctab.size();
      ctab.push_back(r);
    end
  endfunction

  function automatic bit [31:0] build_value();
    return 32'(N_CHAIN) | (32'(FRAME_SLOTS) << 4) | (32'(CFR_EN != 0) << 16)
        | (32'(FIFTH_EN != 0) << 17) | (32'(FARROW_EN != 0) << 18);
  endfunction

  function automatic void build_table();
    string sn[4] = '{"L3", "U3", "L5", "U5"};
    // global window
    add(1, "ID", 'h000, K_CONST, 32'h4655_4a44, 32'hffff_ffff);
    add(1, "BUILD", 'h004, K_CONST, build_value(), 32'hffff_ffff);
    add(1, "MODE", 'h008, K_RW, 0, 32'h1);
    add(1, "FRAME_LEN", 'h00c, K_RW, FRAME_SLOTS, 32'h3f, 1, FRAME_SLOTS);
    add(1, "SLOT_LEN", 'h010, K_RW, 40960, 32'hffff, 16384, 65535);
    add(1, "FRAME_COMMIT", 'h014, K_CMD, 0, 32'h1);
    add(1, "SCHED_STATUS", 'h018, K_HW, 0, 32'h000f_1f01);
    add(1, "QUAR_STATUS", 'h01c, K_HW, 0, 32'hff);
    add(1, "IRQ_SUMMARY", 'h020, K_HW, 0, 32'hff);
    for (int i = 0; i < FRAME_SLOTS; i++)
    add(1, $sformatf("FRAME_TABLE[%0d]", i), 'h100 + 4 * i, K_RW, 0, 32'hf);

    // chain window
    add(0, "CTRL", 'h000, K_RW, 0, (FIFTH_EN != 0) ? 32'hf1 : 32'h31);
    add(0, "COMMIT", 'h004, K_CMD, 0, 32'h1);
    add(0, "STATUS", 'h008, K_HW, 0, 32'hfff7);
    add(0, "SWAP", 'h00c, K_CMD, 0, 32'hf);
    add(0, "IRQ_STATUS", 'h010, K_W1C, 0, 32'hf);
    add(0, "IRQ_ENABLE", 'h014, K_RW, 0, 32'hf);
    add(0, "QUAR_RELEASE", 'h018, K_CMD, 0, 32'h1);
    add(0, "IDLE_CNT", 'h020, K_RC, 0, 32'hffff_ffff);
    add(0, "STALL_CNT", 'h024, K_RC, 0, 32'hffff_ffff);
    add(0, "SAT_CNT", 'h028, K_RC, 0, 32'hffff_ffff);
    add(0, "LAST_OUTCOME", 'h02c, K_HW, 0, 32'h13f);
    add(0, "FAIL_CNT", 'h030, K_HW, 0, 32'hf);
    add(0, "FWD_CTRL", 'h040, K_RW, 0, 32'h1, 1, 0, 0, V_FWD, FUJ_FC_BYPASS, 1);
    add(0, "NCO3_FREQ", 'h044, K_RW, 0, 32'hffff_ffff, 1, 0, 0, V_FWD, FUJ_FC_NCO3, 32);
    add(0, "NCO5_FREQ", 'h048, K_RW, 0, 32'hffff_ffff, 1, 0, 1, V_FWD, FUJ_FC_NCO5, 32);
    add(0, "ORX_SETTLE", 'h04c, K_RW, 0, 32'hffff, 0, 2800, 0, V_ADAPT, FUJ_AC_SETTLE, 16);
    add(0, "NOM_DELAY", 'h050, K_RW, 0, 32'h7ff, 0, 1950, 0, V_ADAPT, FUJ_AC_NOM_DELAY, 11);
    add(0, "LAMBDA", 'h054, K_RW, 0, 32'hffff, 1, 0, 0, V_ADAPT, FUJ_AC_LAMBDA, 16);
    add(0, "MU", 'h058, K_RW, 32'h4000, 32'hffff, 0, 'h8000, 0, V_ADAPT, FUJ_AC_MU, 16);
    add(0, "NORM_BOUND", 'h05c, K_RW, 0, 32'hffff_ffff, 1, 0, 0, V_ADAPT, FUJ_AC_NORM_BOUND, 32);
    add(0, "RB_MARGIN", 'h060, K_RW, 0, 32'hffff, 1, 0, 0, V_ADAPT, FUJ_AC_RB_MARGIN, 16);
    add(0, "ALIGN_Q", 'h064, K_RW, 0, 32'h1f, 1, 0, 0, V_ADAPT, FUJ_AC_ALIGN_Q, 5);
    add(0, "CLIP_LIMIT", 'h068, K_RW, 0, 32'h1fff, 1, 0, 0, V_ADAPT, FUJ_AC_CLIP_LIMIT, 13);
    add(0, "FAIL_LIMIT", 'h06c, K_RW, 4, 32'hf, 1, 15, 0, V_ADAPT, FUJ_AC_FAIL_LIMIT, 4);
    add(0, "MIN_ENERGY", 'h070, K_RW, 0, 32'hffff_ffff, 1, 0, 0, V_ADAPT, FUJ_AC_MIN_ENERGY, 32);
    add(0, "CLIP_LEVEL", 'h074, K_RW, 32'h7fff, 32'hffff, 1, 0, 0, V_ADAPT, FUJ_AC_CLIP_LEVEL, 16);
    for (int s = 0; s < NSB; s++) begin
      add(0, $sformatf("ORX_TUNE[%s]", sn[s]), 'h080 + 4 * s, K_RW, 0, 32'hffff, 1, 0, s >= 2,
          V_ADAPT, FUJ_AC_ORX_TUNE + 16 * s, 16);
      add(0, $sformatf("NORM_GAIN[%s]", sn[s]), 'h090 + 4 * s, K_RW, 0, 32'hffff_ffff, 1, 0, s >= 2,
          V_ADAPT, FUJ_AC_NORM_GAIN + 32 * s, 32);
      add(0, $sformatf("RES_POWER[%s].LO", sn[s]), 'h0a0 + 8 * s, K_HW, 0, 32'hffff_ffff, 1, 0,
          s >= 2);
      add(0, $sformatf("RES_POWER[%s].HI", sn[s]), 'h0a4 + 8 * s, K_HW, 0, 32'hffff, 1, 0, s >= 2);
      add(0, $sformatf("UPDATE_CNT[%s]", sn[s]), 'h0c0 + 4 * s, K_HW, 0, 32'hffff_ffff, 1, 0,
          s >= 2);
      add(0, $sformatf("REF_ENERGY[%s].LO", sn[s]), 'h0d0 + 8 * s, K_HW, 0, 32'hffff_ffff, 1, 0,
          s >= 2);
      add(0, $sformatf("REF_ENERGY[%s].HI", sn[s]), 'h0d4 + 8 * s, K_HW, 0, 32'hffff, 1, 0, s >= 2);
      add(0, $sformatf("DELAY[%s]", sn[s]), 'h0f0 + 4 * s, K_HW, 0, 32'hffff, 1, 0, s >= 2);
      for (int i = 0; i < 16; i++) begin
        add(0, $sformatf("XTAP[%s][%0d]", sn[s], i), 'h100 + 64 * s + 4 * i, K_RW, 0, 32'hffff, 1,
            0, s >= 2, V_FWD, FUJ_FC_XTAP + 16 * (16 * s + i), 16);
        add(0, $sformatf("ITAP[%s][%0d]", sn[s], i), 'h200 + 64 * s + 4 * i, K_RW, 0, 32'hffff, 1,
            0, s >= 2, V_FWD, FUJ_FC_ITAP + 16 * (16 * s + i), 16);
      end
      for (int k = 0; k < 2; k++)
      for (int i = 0; i < NK; i++)
      add(0, (i == 12) ? $sformatf("COEF_EXP[%s][%0d]", sn[s], k) :
          $sformatf("COEF[%s][%0d][%0d]", sn[s], k, i), 'h400 + 128 * s + 64 * k + 4 * i, K_COEF, 0,
          32'hffff_ffff, 1, 0, s >= 2);
    end
    if (CFR_EN != 0) begin
      add(0, "CFR_CTRL", 'h800, K_RW, 3, 32'h3, 1, 0, 0, V_FWD, FUJ_FC_CFR_CTRL, 2);
      for (int t = 0; t < 2; t++) begin
        add(0, $sformatf("CFR_THRESH[%0d]", t), 'h804 + 4 * t, K_RW, 0, 32'hffff, 0, 32767, 0, V_FWD,
            FUJ_FC_CFR_THRESH + 16 * t, 16);
        for (int i = 0; i < 29; i++)
        add(0, $sformatf("CFR_PULSE[%0d][%0d]", t, i), 'h900 + 256 * t + 4 * i, K_RW, 0,
            32'hffff_ffff, 1, 0, 0, V_FWD, FUJ_FC_CFR_PULSE + 32 * (29 * t + i), 32);
      end
    end
    for (int p = 0; p < 2; p++)
    for (int i = 0; i < 48; i++)
    add(0, $sformatf("RTAP[%0d][%0d]", p, i), 'h600 + 192 * p + 4 * i, K_RW, 0, 32'hffff, 1, 0,
        p == 1, V_ADAPT, FUJ_AC_RTAP + 16 * (48 * p + i), 16);
  endfunction

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;  // a falling edge, so the asynchronous reset acts before the first clock

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire [N_CHAIN*FUJ_FC_W-1:0] rg_fwd_cfg_o;
  wire [N_CHAIN-1:0] rg_commit_pend_o;
  logic [N_CHAIN-1:0] rg_commit_done_i = '0;
  wire [N_CHAIN-1:0] rg_coef_wr_o;
  wire [1:0] rg_coef_sb_o;
  wire rg_coef_bank_o;
  wire [3:0] rg_coef_idx_o;
  wire [31:0] rg_coef_wdata_o;
  logic [N_CHAIN*32-1:0] rg_coef_rdata_i;
  wire [N_CHAIN*NSB-1:0] rg_swap_o;
  logic [N_CHAIN*NSB-1:0] rg_flip_pend_i;
  logic [N_CHAIN*NSB-1:0] rg_bank_sel_i;
  logic [N_CHAIN-1:0] rg_idle_evt_i = '0;
  logic [N_CHAIN-1:0] rg_stall_evt_i = '0;
  logic [N_CHAIN-1:0] rg_sat_evt_i = '0;
  logic [N_CHAIN-1:0] rg_adapt_active_i = '0;
  wire [N_CHAIN*NSB-1:0] rg_sw_touch_o;
  wire [N_CHAIN*FUJ_NPAIR-1:0] rg_rtap_change_o;
  wire [N_CHAIN-1:0] rg_irq_o;
  wire [N_CHAIN*FUJ_AC_W-1:0] rg_adapt_cfg_o;
  wire [N_CHAIN-1:0] rg_adapt_en_o;
  wire [N_CHAIN*NSB-1:0] rg_sb_en_o;
  wire [N_CHAIN-1:0] rg_quar_release_o;
  logic [N_CHAIN-1:0] rg_quarantined_i = '0;
  logic [N_CHAIN*NSB-1:0] rg_provisional_i = '0;
  logic [N_CHAIN*4-1:0] rg_irq_evt_i = '0;
  logic [N_CHAIN*9-1:0] rg_last_outcome_i = '0;
  logic [N_CHAIN*4-1:0] rg_fail_cnt_i = '0;
  logic [N_CHAIN*NSB*48-1:0] rg_res_power_i = '0;
  logic [N_CHAIN*NSB*32-1:0] rg_update_cnt_i = '0;
  logic [N_CHAIN*NSB*48-1:0] rg_ref_energy_i = '0;
  logic [N_CHAIN*NSB*16-1:0] rg_delay_i = '0;
  wire rg_mode_o;
  wire [5:0] rg_frame_len_o;
  wire [16:0] rg_slot_len_o;
  wire [FRAME_SLOTS*4-1:0] rg_frame_table_o;
  wire rg_frame_commit_pend_o;
  logic rg_frame_commit_done_i = 1'b0;
  logic [4:0] rg_slot_idx_i = '0;
  logic [2:0] rg_owner_chain_i = '0;
  logic rg_owner_valid_i = 1'b0;

  fuj_regs #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FARROW_EN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .rg_fwd_cfg_o(rg_fwd_cfg_o),
      .rg_commit_pend_o(rg_commit_pend_o),
      .rg_commit_done_i(rg_commit_done_i),
      .rg_coef_wr_o(rg_coef_wr_o),
      .rg_coef_sb_o(rg_coef_sb_o),
      .rg_coef_bank_o(rg_coef_bank_o),
      .rg_coef_idx_o(rg_coef_idx_o),
      .rg_coef_wdata_o(rg_coef_wdata_o),
      .rg_coef_rdata_i(rg_coef_rdata_i),
      .rg_swap_o(rg_swap_o),
      .rg_flip_pend_i(rg_flip_pend_i),
      .rg_bank_sel_i(rg_bank_sel_i),
      .rg_idle_evt_i(rg_idle_evt_i),
      .rg_stall_evt_i(rg_stall_evt_i),
      .rg_sat_evt_i(rg_sat_evt_i),
      .rg_adapt_active_i(rg_adapt_active_i),
      .rg_sw_touch_o(rg_sw_touch_o),
      .rg_rtap_change_o(rg_rtap_change_o),
      .rg_irq_o(rg_irq_o),
      .rg_adapt_cfg_o(rg_adapt_cfg_o),
      .rg_adapt_en_o(rg_adapt_en_o),
      .rg_sb_en_o(rg_sb_en_o),
      .rg_quar_release_o(rg_quar_release_o),
      .rg_quarantined_i(rg_quarantined_i),
      .rg_provisional_i(rg_provisional_i),
      .rg_irq_evt_i(rg_irq_evt_i),
      .rg_last_outcome_i(rg_last_outcome_i),
      .rg_fail_cnt_i(rg_fail_cnt_i),
      .rg_res_power_i(rg_res_power_i),
      .rg_update_cnt_i(rg_update_cnt_i),
      .rg_ref_energy_i(rg_ref_energy_i),
      .rg_delay_i(rg_delay_i),
      .rg_mode_o(rg_mode_o),
      .rg_frame_len_o(rg_frame_len_o),
      .rg_slot_len_o(rg_slot_len_o),
      .rg_frame_table_o(rg_frame_table_o),
      .rg_frame_commit_pend_o(rg_frame_commit_pend_o),
      .rg_frame_commit_done_i(rg_frame_commit_done_i),
      .rg_slot_idx_i(rg_slot_idx_i),
      .rg_owner_chain_i(rg_owner_chain_i),
      .rg_owner_valid_i(rg_owner_valid_i)
  );

  // BOOKKEEPING
  int errors = 0;
  longint cycle = 0;
  int cov[string];
  fuj_tb_rng rng;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  function automatic void hit(string bin);
    if (cov.exists(bin)) cov[bin]++;
    else cov[bin] = 1;
  endfunction

  // CHAIN STAND-IN
  // Coefficient banks, select bits and flip windows of each chain, as the chain would answer.
  bit [31:0] bank_m[N_CHAIN][NSB][2][16];
  bit [NSB-1:0] sel_m[N_CHAIN];
  bit [NSB-1:0] pend_m[N_CHAIN];
  int flip_left[N_CHAIN][NSB];
  int flip_at[N_CHAIN][NSB];
  bit auto_flips = 0;
  bit auto_done = 1;
  bit auto_events = 0;
  bit auto_status = 0;
  bit auto_active = 0;
  bit [N_CHAIN-1:0] coef_wr_seen;
  bit [31:0] coef_wdata_seen;
  bit [6:0] coef_addr_seen;  // {sb, idx, bank}
  bit [NSB-1:0] swap_seen[N_CHAIN];
  int done_wait[N_CHAIN];
  int frame_done_wait = -1;

  always_comb begin
    for (int c = 0; c < N_CHAIN; c++)
    rg_coef_rdata_i[32*c+:32] = bank_m[c][rg_coef_sb_o][rg_coef_bank_o][rg_coef_idx_o];
  end

  always_comb begin
    for (int c = 0; c < N_CHAIN; c++) begin
      rg_flip_pend_i[NSB*c+:NSB] = pend_m[c];
      rg_bank_sel_i[NSB*c+:NSB]  = sel_m[c];
    end
  end

  function automatic void start_flip(int c, int s);
    pend_m[c][s] = 1'b1;
    flip_left[c][s] = rng.range(1, 24);
    flip_at[c][s] = rng.range(0, flip_left[c][s] - 1);
  endfunction

  // Runs at the start of every cycle, after the edge.
  task automatic standin_cycle();
    for (int c = 0; c < N_CHAIN; c++) begin
      // bank writes and swaps accepted in the last cycle
      if (coef_wr_seen[c])
        bank_m[c][coef_addr_seen[6:5]][coef_addr_seen[0]][coef_addr_seen[4:1]] = coef_wdata_seen;
      for (int s = 0; s < NSB; s++) begin
        if (pend_m[c][s]) begin
          if (flip_at[c][s] == 0) sel_m[c][s] = !sel_m[c][s];
          flip_at[c][s]--;
          flip_left[c][s]--;
          if (flip_left[c][s] <= 0) pend_m[c][s] = 1'b0;
        end
        if (swap_seen[c][s]) start_flip(c, s);
        else if (auto_flips && !pend_m[c][s] && rng.chance(1) && rng.chance(20)) start_flip(c, s);
      end
      // commit application at a later boundary
      if (auto_done) begin
        rg_commit_done_i[c] = 1'b0;
        if (rg_commit_pend_o[c]) begin
          if (done_wait[c] < 0) done_wait[c] = rng.range(0, 6);
          if (done_wait[c] == 0) begin
            rg_commit_done_i[c] = 1'b1;
            done_wait[c] = -1;
          end else done_wait[c]--;
        end else done_wait[c] = -1;
      end
    end
    if (auto_done) begin
      rg_frame_commit_done_i = 1'b0;
      if (rg_frame_commit_pend_o) begin
        if (frame_done_wait < 0) frame_done_wait = rng.range(0, 9);
        if (frame_done_wait == 0) begin
          rg_frame_commit_done_i = 1'b1;
          frame_done_wait = -1;
        end else frame_done_wait--;
      end else frame_done_wait = -1;
    end
    coef_wr_seen = '0;
    for (int c = 0; c < N_CHAIN; c++) swap_seen[c] = '0;
  endtask

  task automatic events_cycle();
    if (auto_events) begin
      for (int c = 0; c < N_CHAIN; c++) begin
        rg_idle_evt_i[c]  = rng.chance(30);
        rg_stall_evt_i[c] = rng.chance(20);
        rg_sat_evt_i[c]   = rng.chance(10);
        for (int b = 0; b < 4; b++) rg_irq_evt_i[4*c+b] = rng.chance(3);
      end
    end
    if (auto_active && rng.chance(2)) begin
      int c = rng.below(N_CHAIN);
      rg_adapt_active_i[c] = rng.chance(35);
    end
    if (auto_status && rng.chance(3)) randomize_status();
  endtask

  task automatic clear_status();
    rg_quarantined_i = '0;
    rg_provisional_i = '0;
    rg_last_outcome_i = '0;
    rg_fail_cnt_i = '0;
    rg_res_power_i = '0;
    rg_ref_energy_i = '0;
    rg_update_cnt_i = '0;
    rg_delay_i = '0;
    rg_slot_idx_i = '0;
    rg_owner_chain_i = '0;
    rg_owner_valid_i = 1'b0;
  endtask

  task automatic randomize_status();
    for (int c = 0; c < N_CHAIN; c++) begin
      rg_quarantined_i[c] = rng.chance(30);
      rg_provisional_i[NSB*c+:NSB] = 4'(rng.below(16));
      rg_last_outcome_i[9*c+:9] = 9'(rng.below(512));
      rg_fail_cnt_i[4*c+:4] = 4'(rng.below(16));
      for (int s = 0; s < NSB; s++) begin
        rg_res_power_i[48*(NSB*c+s)+:48] = {rng.word(), rng.word()};
        rg_ref_energy_i[48*(NSB*c+s)+:48] = {rng.word(), rng.word()};
        rg_update_cnt_i[32*(NSB*c+s)+:32] = rng.word();
        rg_delay_i[16*(NSB*c+s)+:16] = 16'(rng.word());
      end
    end
    rg_slot_idx_i = 5'(rng.below(32));
    rg_owner_chain_i = 3'(rng.below(8));
    rg_owner_valid_i = rng.chance(50);
  endtask

  always @(posedge clk) begin
    #1;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: cycle watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    standin_cycle();
    events_cycle();
  end

  // CYCLE MODEL
  // State after the last edge, as the specification defines it.
  bit alive_m;
  int rd_cnt_m;
  bit [31:0] mem[int];
  bit [N_CHAIN-1:0] commit_pend_m;
  bit frame_pend_m;
  bit [3:0] irq_st_m[N_CHAIN];
  bit [31:0] cnt_m[N_CHAIN][3];
  bit [FUJ_AC_W-1:0] act_m[N_CHAIN];
  bit [FUJ_AC_W-1:0] shadow_ac_m[N_CHAIN];
  bit [FUJ_FC_W-1:0] fwd_m[N_CHAIN];
  bit [31:0] rd_exp;
  bit rd_exp_err;
  bit [NSB-1:0] prev_flip[N_CHAIN];

  function automatic int key(int win, int off);
    return (win << 12) | off;
  endfunction

  function automatic void model_reset();
    mem.delete();
    foreach (gtab[i]) if (gtab[i].kind == K_RW) mem[key(0, gtab[i].off)] = gtab[i].rst;
    for (int c = 0; c < N_CHAIN; c++) begin
      foreach (ctab[i]) if (ctab[i].kind == K_RW) mem[key(c+1, ctab[i].off)] = ctab[i].rst;
      irq_st_m[c] = '0;
      for (int k = 0; k < 3; k++) cnt_m[c][k] = '0;
      shadow_ac_m[c] = FUJ_AC_W'(shadow_vec(c, V_ADAPT));
      fwd_m[c] = FUJ_FC_W'(shadow_vec(c, V_FWD));
      act_m[c] = shadow_ac_m[c];
    end
    commit_pend_m = '0;
    frame_pend_m = 1'b0;
    rd_cnt_m = 0;
    alive_m = 1'b0;
  endfunction

  // The shadow settings of a chain laid out as the exported vector.
  function automatic bit [FUJ_FC_W+FUJ_AC_W-1:0] shadow_vec(int c, vec_e which);
    bit [FUJ_FC_W+FUJ_AC_W-1:0] v = '0;
    foreach (ctab[i]) begin
      if (ctab[i].vec != which) continue;
      if (ctab[i].fifth && FIFTH_EN == 0) continue;
      for (int b = 0; b < ctab[i].width; b++) v[ctab[i].pos+b] = mem[key(c+1, ctab[i].off)][b];
    end
    // Without the CFR both stages stay bypassed.
    if (which == V_FWD && CFR_EN == 0) v[FUJ_FC_CFR_CTRL+:2] = 2'b11;
    return v;
  endfunction

  // Decode of one word address: 0 unmapped, 1 global entry, 2 chain entry.
  function automatic int decode(bit [15:0] addr, output int chain, output reg_t r);
    int win = addr[15:12];
    int off = {addr[11:2], 2'b00};
    chain = -1;
    if (win == 0) begin
      if (!gidx.exists(off)) return 0;
      r = gtab[gidx[off]];
      return 1;
    end
    if (win - 1 >= N_CHAIN) return 0;
    if (!cidx.exists(off)) return 0;
    r = ctab[cidx[off]];
    if (r.fifth && FIFTH_EN == 0) return 0;
    chain = win - 1;
    return 2;
  endfunction

  function automatic bit [31:0] irq_levels();
    bit [31:0] v = '0;
    for (int c = 0; c < N_CHAIN; c++) v[c] = |(irq_st_m[c] & mem[key(c+1, 'h014)][3:0]);
    return v;
  endfunction

  function automatic bit [31:0] hw_value(int chain, reg_t r);
    int s;
    int c = chain;
    case (r.name)
      "SCHED_STATUS":
      return 32'(frame_pend_m) | (32'(rg_slot_idx_i) << 8) | (32'(rg_owner_chain_i) << 16)
          | (32'(rg_owner_valid_i) << 19);
      "QUAR_STATUS": return 32'(rg_quarantined_i);
      "IRQ_SUMMARY": return irq_levels();
      "STATUS":
      return 32'(commit_pend_m[c]) | (32'(rg_adapt_active_i[c]) << 1)
          | (32'(rg_quarantined_i[c]) << 2) | (32'(pend_m[c] & SB_MASK) << 4)
          | (32'(sel_m[c] & SB_MASK) << 8) | (32'(rg_provisional_i[NSB*c+:NSB] & SB_MASK) << 12);
      "LAST_OUTCOME": return 32'(rg_last_outcome_i[9*c+:9]) & r.mask;
      "FAIL_CNT": return 32'(rg_fail_cnt_i[4*c+:4]);
      default: ;
    endcase
    if (r.off >= 'h0a0 && r.off < 'h0c0) begin
      s = (r.off - 'h0a0) / 8;
      return (r.off & 4) ? 32'(rg_res_power_i[48*(NSB*c+s)+32+:16]) :
          rg_res_power_i[48*(NSB*c+s)+:32];
    end
    if (r.off >= 'h0c0 && r.off < 'h0d0) return rg_update_cnt_i[32*(NSB*c+(r.off-'h0c0)/4)+:32];
    if (r.off >= 'h0d0 && r.off < 'h0f0) begin
      s = (r.off - 'h0d0) / 8;
      return (r.off & 4) ? 32'(rg_ref_energy_i[48*(NSB*c+s)+32+:16]) :
          rg_ref_energy_i[48*(NSB*c+s)+:32];
    end
    if (r.off >= 'h0f0 && r.off < 'h100)
      return 32'(rg_delay_i[16*(NSB*c+(r.off-'h0f0)/4)+:16]) & r.mask;
    fail($sformatf("no value for %s", r.name));
    return 0;
  endfunction

  function automatic bit [31:0] read_value(bit [15:0] addr, output bit err);
    int   chain;
    reg_t r;
    int   kind = decode(addr, chain, r);
    err = (kind == 0);
    if (err) return 0;
    case (r.kind)
      K_RW: return mem[key(kind==1?0 : chain+1, r.off)];
      K_CONST: return r.rst;
      K_HW: return hw_value(chain, r);
      K_CMD: return 0;
      K_W1C: return 32'(irq_st_m[chain]);
      K_RC: return cnt_m[chain][(r.off-'h020)/4];
      K_COEF: return bank_m[chain][(r.off-'h400)/128][((r.off-'h400)/64)%2][((r.off-'h400)%64)/4];
      default: return 0;
    endcase
  endfunction

  // Expected effects of the access completing in this cycle.
  bit [N_CHAIN-1:0] exp_coef_wr;
  bit [NSB-1:0] exp_swap[N_CHAIN];
  bit [N_CHAIN-1:0] exp_qrel;
  bit [N_CHAIN-1:0] exp_commit_set;
  bit exp_frame_set;
  bit [3:0] exp_w1c[N_CHAIN];
  bit [2:0] exp_cnt_clr[N_CHAIN];
  bit exp_mem_wr;
  int exp_mem_key;
  bit [31:0] exp_mem_val;
  reg_t exp_mem_reg;
  bit [6:0] exp_coef_addr;  // {sb, idx, bank}
  bit [31:0] exp_coef_data;

  function automatic bit write_effects(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    int chain;
    reg_t r;
    int kind = decode(addr, chain, r);
    bit [31:0] bm = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    bit [NSB-1:0] fp;
    bit busy;
    if (kind == 0) begin
      hit(addr[15:12] > N_CHAIN ? "err_window" : "err_unmapped");
      return 1;
    end
    if (kind == 2) begin
      fp   = pend_m[chain] & SB_MASK;
      busy = rg_adapt_active_i[chain] || fp != 0;
    end
    case (r.kind)
      K_CONST, K_HW: begin
        hit("err_read_only");
        return 1;
      end
      K_RW: begin
        bit [31:0] nv;
        int k = key(kind == 1 ? 0 : chain + 1, r.off);
        nv = ((mem[k] & ~bm) | (data & bm)) & r.mask;
        if (r.lo <= r.hi && (longint'(nv) < r.lo || longint'(nv) > r.hi)) begin
          hit("err_range");
          return 1;
        end
        if (r.lo <= r.hi) hit("range_ok");
        if (strb != 4'hf) hit("partial_strobe_write");
        exp_mem_wr  = 1;
        exp_mem_key = k;
        exp_mem_val = nv;
        exp_mem_reg = r;
        hit("rw_ok");
        return 0;
      end
      K_CMD: begin
        case (r.name)
          "COMMIT": begin
            exp_commit_set[chain] = strb[0] & data[0];
            if (exp_commit_set[chain] && commit_pend_m[chain]) hit("commit_merge");
          end
          "FRAME_COMMIT": exp_frame_set = strb[0] & data[0];
          "QUAR_RELEASE": exp_qrel[chain] = strb[0] & data[0];
          "SWAP": begin
            if (busy) begin
              hit(rg_adapt_active_i[chain] ? "err_swap_active" : "err_swap_flip");
              return 1;
            end
            if (strb[0] && (data[3:0] & ~SB_MASK) != 0) begin
              hit("err_swap_absent");
              return 1;
            end
            exp_swap[chain] = strb[0] ? data[3:0] : 4'h0;
            if (exp_swap[chain] != 0) hit("swap_ok");
          end
          default: fail($sformatf("unknown command %s", r.name));
        endcase
        return 0;
      end
      K_W1C: begin
        exp_w1c[chain] = strb[0] ? data[3:0] : 4'h0;
        if ((exp_w1c[chain] & rg_irq_evt_i[4*chain+:4]) != 0) hit("w1c_meets_event");
        return 0;
      end
      K_RC: begin
        int k = (r.off - 'h020) / 4;
        bit ev;
        exp_cnt_clr[chain][k] = 1;
        ev = (k == 0) ? rg_idle_evt_i[chain] : (k == 1) ? rg_stall_evt_i[chain] : rg_sat_evt_i[chain];
        if (ev) hit("clear_meets_event");
        return 0;
      end
      K_COEF: begin
        int s = (r.off - 'h400) / 128;
        int b = ((r.off - 'h400) / 64) % 2;
        int i = ((r.off - 'h400) % 64) / 4;
        if (rg_adapt_active_i[chain]) begin
          hit("err_coef_active");
          return 1;
        end
        if (fp != 0) begin
          hit("err_coef_flip");
          if (fp != (prev_flip[chain] & SB_MASK)) hit("flip_rise_at_completion");
          return 1;
        end
        if (b == sel_m[chain][s]) begin
          hit("err_coef_active_bank");
          return 1;
        end
        if (strb != 4'hf) begin
          hit("err_coef_strobe");
          return 1;
        end
        if ((prev_flip[chain] & SB_MASK) != 0) hit("flip_fall_at_completion");
        exp_coef_wr[chain] = 1;
        exp_coef_addr = {2'(s), 4'(i), 1'(b)};
        exp_coef_data = data;
        hit("coef_ok");
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  task automatic check_outputs();
    bit [31:0] levels = irq_levels();
    for (int c = 0; c < N_CHAIN; c++) begin
      bit [31:0] ctrl = mem[key(c+1, 'h000)];
      bit [NSB-1:0] touch = exp_swap[c];
      if (rg_commit_pend_o[c] !== commit_pend_m[c])
        fail($sformatf(
             "chain %0d commit_pend %b, expected %b", c, rg_commit_pend_o[c], commit_pend_m[c]));
      if (rg_irq_o[c] !== levels[c]) fail($sformatf("chain %0d irq %b", c, rg_irq_o[c]));
      if (rg_adapt_en_o[c] !== ctrl[0] || rg_sb_en_o[NSB*c+:NSB] !== ctrl[7:4])
        fail($sformatf("chain %0d CTRL outputs", c));
      if (rg_fwd_cfg_o[FUJ_FC_W*c+:FUJ_FC_W] !== fwd_m[c])
        fail($sformatf("chain %0d forward settings vector", c));
      if (rg_adapt_cfg_o[FUJ_AC_W*c+:FUJ_AC_W] !== act_m[c])
        fail($sformatf("chain %0d active adaptation vector", c));
      if (rg_coef_wr_o[c] !== exp_coef_wr[c])
        fail($sformatf("chain %0d coef write strobe %b", c, rg_coef_wr_o[c]));
      if (rg_swap_o[NSB*c+:NSB] !== exp_swap[c])
        fail($sformatf("chain %0d swap %h, expected %h", c, rg_swap_o[NSB*c+:NSB], exp_swap[c]));
      if (exp_coef_wr[c]) touch[exp_coef_addr[6:5]] = 1'b1;
      if (rg_sw_touch_o[NSB*c+:NSB] !== touch)
        fail($sformatf("chain %0d touch %h, expected %h", c, rg_sw_touch_o[NSB*c+:NSB], touch));
      if (rg_quar_release_o[c] !== exp_qrel[c]) fail($sformatf("chain %0d quarantine release", c));
    end
    if (exp_coef_wr != 0) begin
      if ({rg_coef_sb_o, rg_coef_idx_o, rg_coef_bank_o} !== exp_coef_addr ||
          rg_coef_wdata_o !== exp_coef_data)
        fail("coefficient write address or data");
    end
    if (rg_frame_commit_pend_o !== frame_pend_m) fail("frame commit pending");
    if (rg_mode_o !== mem[key(0, 'h008)][0]) fail("MODE output");
    if (rg_frame_len_o !== mem[key(0, 'h00c)][5:0]) fail("FRAME_LEN output");
    if (rg_slot_len_o !== mem[key(0, 'h010)][16:0]) fail("SLOT_LEN output");
    for (int i = 0; i < FRAME_SLOTS; i++)
      if (rg_frame_table_o[4*i+:4] !== mem[key(0, 'h100+4*i)][3:0])
        fail($sformatf("FRAME_TABLE[%0d] output", i));
  endtask

  task automatic model_cycle();
    bit access = psel && penable;
    bit exp_ready;
    bit exp_err;
    bit wr_done;
    bit [31:0] bank_key;

    exp_coef_wr = '0;
    exp_qrel = '0;
    exp_commit_set = '0;
    exp_frame_set = 0;
    exp_mem_wr = 0;
    for (int c = 0; c < N_CHAIN; c++) begin
      exp_swap[c] = '0;
      exp_w1c[c] = '0;
      exp_cnt_clr[c] = '0;
    end

    if (!rst_n) begin
      if (pready !== 1'b0 || pslverr !== 1'b0) fail("pready or pslverr during reset");
      if (rg_irq_o !== '0) fail("irq during reset");
      if (access) hit("access_in_reset");
      model_reset();
      return;
    end

    // handshake
    exp_ready = access && alive_m && (pwrite || rd_cnt_m == 2);
    wr_done   = access && alive_m && pwrite;
    exp_err   = 0;
    if (wr_done) exp_err = write_effects(paddr, pwdata, pstrb);
    if (access && alive_m && !pwrite && rd_cnt_m == 0) begin
      rd_exp = read_value(paddr, rd_exp_err);
      if (!rd_exp_err && paddr[11:10] == 2'b01 && paddr[15:12] != 0) begin
        if ({rg_coef_sb_o, rg_coef_bank_o, rg_coef_idx_o} !== paddr[8:2])
          fail("coefficient read address");
      end
    end
    if (access && !alive_m) hit("access_waits_for_reset");
    if (pready !== exp_ready) begin
      fail($sformatf(
           "pready %b, expected %b (addr %h write %b read cycle %0d)",
           pready,
           exp_ready,
           paddr,
           pwrite,
           rd_cnt_m
           ));
    end else if (exp_ready && pwrite) begin
      if (pslverr !== exp_err)
        fail($sformatf(
             "write %h data %h strb %h: pslverr %b, expected %b",
             paddr,
             pwdata,
             pstrb,
             pslverr,
             exp_err
             ));
      hit(exp_err ? "write_error" : "write_ok");
    end else if (exp_ready) begin
      if (pslverr !== rd_exp_err || (!rd_exp_err && prdata !== rd_exp))
        fail($sformatf(
             "read %h: data %h err %b, expected %h err %b",
             paddr,
             prdata,
             pslverr,
             rd_exp,
             rd_exp_err
             ));
      hit(rd_exp_err ? "read_error" : "read_ok");
    end
    if (!exp_ready && pslverr !== 1'b0) fail("pslverr without pready");
    if (exp_err) begin
      exp_coef_wr = '0;
      exp_qrel = '0;
      exp_commit_set = '0;
      exp_frame_set = 0;
      exp_mem_wr = 0;
      for (int c = 0; c < N_CHAIN; c++) begin
        exp_swap[c] = '0;
        exp_w1c[c] = '0;
        exp_cnt_clr[c] = '0;
      end
    end

    check_outputs();

    // next state; the active copy takes the shadow before this cycle's write
    for (int c = 0; c < N_CHAIN; c++) begin
      if (rg_commit_done_i[c]) begin
        act_m[c] = shadow_ac_m[c];
        if (exp_commit_set[c]) hit("commit_write_in_done_cycle");
        if (exp_mem_wr && exp_mem_key >> 12 == c + 1) hit("shadow_write_in_done_cycle");
      end
      commit_pend_m[c] = exp_commit_set[c] | (commit_pend_m[c] & ~rg_commit_done_i[c]);
      if ((rg_irq_evt_i[4*c+:4] & exp_w1c[c]) != 0) hit("event_wins_w1c");
      irq_st_m[c] = (irq_st_m[c] & ~exp_w1c[c]) | rg_irq_evt_i[4*c+:4];
      for (int k = 0; k < 3; k++) begin
        bit ev = (k == 0) ? rg_idle_evt_i[c] : (k == 1) ? rg_stall_evt_i[c] : rg_sat_evt_i[c];
        if (exp_cnt_clr[c][k]) cnt_m[c][k] = 0;
        else if (ev && cnt_m[c][k] != 32'hffff_ffff) cnt_m[c][k]++;
        else if (ev) hit("counter_saturated");
      end
      prev_flip[c] = pend_m[c];
    end
    if (rg_frame_commit_done_i && exp_frame_set) hit("frame_commit_in_done_cycle");
    frame_pend_m = exp_frame_set | (frame_pend_m & ~rg_frame_commit_done_i);
    if (exp_mem_wr) begin
      mem[exp_mem_key] = exp_mem_val;
      if (exp_mem_key >> 12 != 0 && exp_mem_reg.vec != V_NONE && !(exp_mem_reg.fifth && FIFTH_EN == 0))
      begin
        int c = (exp_mem_key >> 12) - 1;
        for (int b = 0; b < exp_mem_reg.width; b++) begin
          if (exp_mem_reg.vec == V_FWD) fwd_m[c][exp_mem_reg.pos+b] = exp_mem_val[b];
          else shadow_ac_m[c][exp_mem_reg.pos+b] = exp_mem_val[b];
        end
      end
    end

    // the stand-in takes the requests at the edge
    coef_wr_seen = rg_coef_wr_o;
    coef_wdata_seen = rg_coef_wdata_o;
    coef_addr_seen = {rg_coef_sb_o, rg_coef_idx_o, rg_coef_bank_o};
    for (int c = 0; c < N_CHAIN; c++) swap_seen[c] = rg_swap_o[NSB*c+:NSB];

    if (!access || !alive_m || pwrite || rd_cnt_m == 2) rd_cnt_m = 0;
    else rd_cnt_m++;
    alive_m = 1;
  endtask

  always @(negedge clk) model_cycle();

  // APB MASTER
  // Called and returning one time step after a rising edge.
  task automatic apb(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                     output bit [31:0] rdata, output bit err);
    int n = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'(rng.below(8));
    @(posedge clk);
    #1;
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
      n++;
      if (n > ACCESS_LIMIT && rst_n) begin
        $display("ERROR: access to %h never completed", addr);
        $fatal(1, "access watchdog");
      end
      @(posedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwdata = rng.word();
    paddr = 16'(rng.word());
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf, int expect_err = -1);
    bit [31:0] rd;
    bit err;
    apb(1, addr, data, strb, rd, err);
    if (expect_err >= 0 && err != expect_err[0])
      fail($sformatf(
           "write %h = %h strb %h: pslverr %b, specification says %0d",
           addr,
           data,
           strb,
           err,
           expect_err
           ));
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data, input int expect_err = -1);
    bit err;
    apb(0, addr, 0, rng.below(16), data, err);
    if (expect_err >= 0 && err != expect_err[0])
      fail($sformatf("read %h: pslverr %b, specification says %0d", addr, err, expect_err));
  endtask

  task automatic rd_expect(bit [15:0] addr, bit [31:0] value);
    bit [31:0] data;
    rd(addr, data, 0);
    if (data !== value) fail($sformatf("read %h = %h, specification says %h", addr, data, value));
  endtask

  task automatic idle(int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic bit [15:0] chain_addr(int c, int off);
    return 16'(((c + 1) << 12) | off);
  endfunction

  // TEST PHASES
  task automatic phase_reset_wait();
    bit [31:0] data;
    bit err;
    // An access started during reset waits with pready low and completes after release.
    fork
      apb(1, 16'h0008, 32'h1, 4'hf, data, err);
      begin
        idle(6);
        rst_n = 1'b1;
      end
    join
    if (err) fail("write held through reset was refused");
    rd_expect(16'h0008, 32'h1);
    wr(16'h0008, 32'h0, 4'hf, 0);
  endtask

  task automatic phase_reset_values();
    foreach (gtab[i]) if (gtab[i].kind != K_HW) rd_expect(16'(gtab[i].off), gtab[i].rst);
    for (int c = 0; c < N_CHAIN; c++)
      foreach (ctab[i]) begin
        if (ctab[i].fifth && FIFTH_EN == 0) continue;
        if (ctab[i].kind != K_HW) rd_expect(chain_addr(c, ctab[i].off), ctab[i].rst);
      end
  endtask

  // Reads with psel held high from one access's end into the next setup
  // phase, as APB4 allows. Each must finish within the access watchdog.
  task automatic phase_back_to_back();
    bit [15:0] addrs[3] = '{16'h0000, 16'h0004, 16'h0008};
    int n;
    psel   = 1'b1;
    pwrite = 1'b0;
    foreach (addrs[a]) begin
      penable = 1'b0;
      paddr   = addrs[a];
      pstrb   = 4'(rng.below(16));
      @(posedge clk);
      #1;
      penable = 1'b1;
      n = 0;
      forever begin
        @(negedge clk);
        if (pready) break;
        n++;
        if (n > ACCESS_LIMIT) begin
          $display("ERROR: read %h after a held psel never completed", addrs[a]);
          $fatal(1, "access watchdog");
        end
        @(posedge clk);
        #1;
      end
      if (n != 2)
        fail($sformatf("held-psel read %h: %0d wait states, specification says 2", addrs[a], n));
      if (pslverr) fail($sformatf("held-psel read %h: pslverr", addrs[a]));
      if (prdata !== gtab[gidx[int'(addrs[a])]].rst)
        fail($sformatf(
             "held-psel read %h = %h, specification says %h",
             addrs[a],
             prdata,
             gtab[gidx[int'(addrs[a])]].rst
             ));
      @(posedge clk);
      #1;
    end
    psel = 1'b0;
    penable = 1'b0;
    rd_expect(16'h0004, gtab[gidx[4]].rst);
  endtask

  task automatic phase_scan();
    bit [31:0] data;
    for (int a = 0; a < 65536; a += 4) rd(16'(a), data);
    for (int a = 0; a < 65536; a += 4)
      wr(16'(a) | 16'(rng.below(4)), rng.word(), 4'(rng.below(16)));
    // CFR registers exist only with the CFR built
    for (int c = 0; c < N_CHAIN; c++) begin
      rd(chain_addr(c, 'h800), data, CFR_EN == 0);
      wr(chain_addr(c, 'h804), 32'h100, 4'hf, CFR_EN == 0);
      wr(chain_addr(c, 'h900), 32'h1, 4'hf, CFR_EN == 0);
      rd(chain_addr(c, 'ha70), data, CFR_EN == 0);
      rd(chain_addr(c, 'ha74), data, 1);
      rd(chain_addr(c, 'h974), data, 1);
      rd(chain_addr(c, 'h80c), data, 1);
    end
  endtask

  task automatic phase_ranges();
    int chains[2] = '{0, N_CHAIN - 1};
    foreach (chains[j]) begin
      int c = chains[j];
      wr(chain_addr(c, 'h04c), 2800, 4'hf, 0);
      wr(chain_addr(c, 'h04c), 2801, 4'hf, 1);
      wr(chain_addr(c, 'h04c), 32'hffff, 4'hf, 1);
      wr(chain_addr(c, 'h04c), 32'h1_0000, 4'hf, 0);  // bits above the field are ignored
      wr(chain_addr(c, 'h04c), 32'h0a00, 4'h2, 0);  // merged 0x0a00 = 2560
      wr(chain_addr(c, 'h04c), 2800, 4'hf, 0);
      wr(chain_addr(c, 'h04c), 32'h0b00, 4'h2, 1);  // merged 0x0bf0 = 3056
      rd_expect(chain_addr(c, 'h04c), 2800);
      if (CFR_EN != 0) begin
        wr(chain_addr(c, 'h804), 32767, 4'hf, 0);
        wr(chain_addr(c, 'h808), 32768, 4'hf, 1);
        wr(chain_addr(c, 'h808), 32'hffff, 4'hf, 1);
        wr(chain_addr(c, 'h808), 32'h1_0000, 4'hf, 0);
        wr(chain_addr(c, 'h808), 32'h8000, 4'h2, 1);  // merged 0x8000
        wr(chain_addr(c, 'h804), 32'h0012, 4'h1, 0);  // merged 0x7f12
        rd_expect(chain_addr(c, 'h804), 32'h7f12);
        rd_expect(chain_addr(c, 'h808), 0);
      end
      wr(chain_addr(c, 'h050), 1950, 4'hf, 0);
      wr(chain_addr(c, 'h050), 1951, 4'hf, 1);
      wr(chain_addr(c, 'h050), 2047, 4'hf, 1);
      wr(chain_addr(c, 'h058), 32'h8000, 4'hf, 0);
      wr(chain_addr(c, 'h058), 32'h8001, 4'hf, 1);
      wr(chain_addr(c, 'h058), 32'h0001, 4'h1, 1);  // merged 0x8001
      wr(chain_addr(c, 'h058), 32'h0000, 4'hf, 0);
      wr(chain_addr(c, 'h06c), 0, 4'hf, 1);
      wr(chain_addr(c, 'h06c), 1, 4'hf, 0);
      wr(chain_addr(c, 'h06c), 15, 4'hf, 0);
      wr(chain_addr(c, 'h06c), 16, 4'hf, 1);
      wr(chain_addr(c, 'h06c), 0, 4'he, 0);  // lane 0 not written, value stays 15
      rd_expect(chain_addr(c, 'h06c), 15);
    end
    wr(16'h000c, 0, 4'hf, 1);
    wr(16'h000c, 1, 4'hf, 0);
    wr(16'h000c, FRAME_SLOTS, 4'hf, 0);
    wr(16'h000c, FRAME_SLOTS + 1, 4'hf, 1);
    wr(16'h0010, 16383, 4'hf, 1);
    wr(16'h0010, 16384, 4'hf, 0);
    wr(16'h0010, 65535, 4'hf, 0);
    wr(16'h0010, 65536, 4'hf, 1);
    wr(16'h0010, 32'h0001_fffe, 4'h3, 0);  // lane 2 not written
    rd_expect(16'h0010, 65534);
    wr(16'h0010, 32'h0000_3fff, 4'h3, 1);  // merged 0x3fff
    wr(16'h0010, 32'h0001_0000, 4'h4, 0);  // bit 16 lies outside the field
    rd_expect(16'h0010, 65534);
    wr(16'h0010, 32'h0001_4000, 4'hf, 0);  // field 0x4000
    rd_expect(16'h0010, 16384);
    wr(16'h0010, 40960, 4'hf, 0);
  endtask

  task automatic phase_strobes();
    for (int c = 0; c < N_CHAIN; c++)
      foreach (ctab[i]) begin
        if (ctab[i].kind != K_RW || (ctab[i].fifth && FIFTH_EN == 0)) continue;
        if (ctab[i].lo <= ctab[i].hi) continue;
        wr(chain_addr(c, ctab[i].off), 32'hffff_ffff, 4'hf, 0);
        rd_expect(chain_addr(c, ctab[i].off), ctab[i].mask);
        for (int s = 0; s < 16; s++) begin
          bit [31:0] d = rng.word();
          bit [31:0] data;
          wr(chain_addr(c, ctab[i].off), d, 4'(s), 0);
          rd(chain_addr(c, ctab[i].off), data, 0);
        end
      end
    foreach (gtab[i]) begin
      if (gtab[i].kind != K_RW || gtab[i].lo <= gtab[i].hi) continue;
      wr(16'(gtab[i].off), 32'hffff_ffff, 4'hf, 0);
      rd_expect(16'(gtab[i].off), gtab[i].mask);
      wr(16'(gtab[i].off), 32'h0, 4'he, 0);
      rd_expect(16'(gtab[i].off), gtab[i].mask & 32'hff);
      wr(16'(gtab[i].off), 32'h0, 4'h1, 0);
    end
  endtask

  task automatic phase_read_only();
    foreach (gtab[i])
      if (gtab[i].kind inside {K_CONST, K_HW}) begin
        wr(16'(gtab[i].off), rng.word(), 4'(rng.below(16)), 1);
        if (gtab[i].kind == K_CONST) rd_expect(16'(gtab[i].off), gtab[i].rst);
      end
    for (int c = 0; c < N_CHAIN; c++)
      foreach (ctab[i])
        if (ctab[i].kind == K_HW && !(ctab[i].fifth && FIFTH_EN == 0))
          wr(chain_addr(c, ctab[i].off), rng.word(), 4'hf, 1);
  endtask

  task automatic phase_status_inputs();
    bit [31:0] data;
    auto_status = 1;
    repeat (40) begin
      randomize_status();
      rd(16'h0018, data, 0);
      rd(16'h001c, data, 0);
      for (int c = 0; c < N_CHAIN; c++)
      foreach (ctab[i])
      if (ctab[i].kind == K_HW && !(ctab[i].fifth && FIFTH_EN == 0))
        rd(chain_addr(c, ctab[i].off), data, 0);
    end
    auto_status = 0;
    clear_status();
  endtask

  task automatic pulse_irq_event(int c, bit [3:0] bits);
    rg_irq_evt_i[4*c+:4] = bits;
    idle(1);
    rg_irq_evt_i[4*c+:4] = 4'h0;
  endtask

  task automatic phase_irq();
    int c = N_CHAIN - 1;
    wr(chain_addr(c, 'h014), 32'h5, 4'hf, 0);
    pulse_irq_event(c, 4'hf);
    rd_expect(chain_addr(c, 'h010), 32'hf);
    rd_expect(16'h0020, 32'(1) << c);
    if (rg_irq_o[c] !== 1'b1) fail("irq not raised");
    wr(chain_addr(c, 'h010), 32'h5, 4'he, 0);  // lane 0 not strobed, nothing cleared
    rd_expect(chain_addr(c, 'h010), 32'hf);
    wr(chain_addr(c, 'h010), 32'h5, 4'h1, 0);
    rd_expect(chain_addr(c, 'h010), 32'ha);
    if (rg_irq_o[c] !== 1'b0) fail("irq still high with no enabled bit set");
    // the event wins over a clear of the same bit in the same cycle
    fork
      wr(chain_addr(c, 'h010), 32'hf, 4'hf, 0);
      begin
        idle(1);
        pulse_irq_event(c, 4'h2);
      end
    join
    rd_expect(chain_addr(c, 'h010), 32'h2);
    wr(chain_addr(c, 'h010), 32'hf, 4'hf, 0);
    rd_expect(chain_addr(c, 'h010), 32'h0);
    wr(chain_addr(c, 'h014), 32'h0, 4'hf, 0);
  endtask

  task automatic phase_counters();
    int c = 0;
    for (int k = 0; k < 3; k++) wr(chain_addr(c, 'h020 + 4 * k), 0, 4'hf, 0);
    rg_idle_evt_i[c] = 1'b1;
    rg_sat_evt_i[c]  = 1'b1;
    idle(10);
    rg_idle_evt_i[c] = 1'b0;
    rg_sat_evt_i[c]  = 1'b0;
    rd_expect(chain_addr(c, 'h020), 10);
    rd_expect(chain_addr(c, 'h024), 0);
    rd_expect(chain_addr(c, 'h028), 10);
    // a clear in the cycle of an event wins
    rg_idle_evt_i[c] = 1'b1;
    wr(chain_addr(c, 'h020), 32'h0, 4'h0, 0);
    rg_idle_evt_i[c] = 1'b0;
    rd_expect(chain_addr(c, 'h020), 0);  // event in the setup cycle counted, then cleared
    // saturation: the counter and the model are preset near the top
    dut.g_chain[0].u_chain.stall_cnt_q = 32'hffff_fffd;
    cnt_m[0][1] = 32'hffff_fffd;
    rg_stall_evt_i[c] = 1'b1;
    idle(5);
    rg_stall_evt_i[c] = 1'b0;
    rd_expect(chain_addr(c, 'h024), 32'hffff_ffff);
    wr(chain_addr(c, 'h024), 32'h1234, 4'hf, 0);
    rd_expect(chain_addr(c, 'h024), 0);
  endtask

  // STATUS with only COMMIT_PEND and the stand-in's select bits possibly set
  task automatic status_expect(int c, bit commit_pend);
    rd_expect(chain_addr(c, 'h008), 32'(commit_pend) | (32'(sel_m[c] & SB_MASK) << 8));
  endtask

  task automatic done_pulse(int c);
    rg_commit_done_i[c] = 1'b1;
    idle(1);
    rg_commit_done_i[c] = 1'b0;
  endtask

  function automatic bit [15:0] active_field(int c, int pos, int width);
    bit [15:0] v = '0;
    for (int b = 0; b < width; b++) v[b] = rg_adapt_cfg_o[FUJ_AC_W*c+pos+b];
    return v;
  endfunction

  // RTAP CHANGE
  // A commit that changes an RTAP word of a pair pulses that pair's bit in
  // the cycle after the application. The same value written again is no change.
  task automatic rtap_commit(int c, int offset, bit [15:0] value, bit [1:0] expected);
    logic [1:0] got;
    wr(chain_addr(c, offset), 32'(value), 4'hf, 0);
    wr(chain_addr(c, 'h004), 32'h1, 4'hf, 0);
    idle(2);
    got = rg_rtap_change_o[FUJ_NPAIR*c+:FUJ_NPAIR];
    if (got !== 2'b00) fail($sformatf("chain %0d RTAP change %b before the application", c, got));
    done_pulse(c);
    got = rg_rtap_change_o[FUJ_NPAIR*c+:FUJ_NPAIR];
    if (got !== expected)
      fail($sformatf("chain %0d RTAP change %b after the application, not %b", c, got, expected));
    idle(1);
    got = rg_rtap_change_o[FUJ_NPAIR*c+:FUJ_NPAIR];
    if (got !== 2'b00) fail($sformatf("chain %0d RTAP change %b one cycle later", c, got));
  endtask

  task automatic phase_rtap_change(int c);
    rtap_commit(c, 'h600 + 4 * 47, 16'h1357, 2'b01);
    rtap_commit(c, 'h600 + 4 * 47, 16'h1357, 2'b00);
    if (FIFTH_EN != 0) rtap_commit(c, 'h6c0, 16'h0246, 2'b10);
    rtap_commit(c, 'h600 + 4 * 47, 16'h0000, 2'b01);
  endtask

  task automatic phase_commit();
    int c = (N_CHAIN > 1) ? 1 : 0;
    auto_done = 0;
    wr(chain_addr(c, 'h058), 32'h1111, 4'hf, 0);
    wr(chain_addr(c, 'h04c), 32'd100, 4'hf, 0);
    wr(chain_addr(c, 'h044), 32'hdead_beef, 4'hf, 0);
    if (active_field(c, FUJ_AC_MU, 16) !== 16'h4000) fail("active MU changed before commit");
    wr(chain_addr(c, 'h004), 32'h0, 4'hf, 0);  // bit 0 clear, no commit
    status_expect(c, 0);
    wr(chain_addr(c, 'h004), 32'h1, 4'he, 0);  // lane 0 not strobed, no commit
    status_expect(c, 0);
    wr(chain_addr(c, 'h004), 32'h1, 4'h1, 0);
    status_expect(c, 1);
    wr(chain_addr(c, 'h004), 32'h1, 4'hf, 0);  // merged
    idle(3);
    done_pulse(c);
    status_expect(c, 0);
    if (active_field(c, FUJ_AC_MU, 16) !== 16'h1111) fail("active MU not applied by commit");
    if (active_field(c, FUJ_AC_SETTLE, 16) !== 16'd100) fail("active ORX_SETTLE not applied");
    // a shadow write in the application cycle waits for the next commit
    wr(chain_addr(c, 'h004), 32'h1, 4'hf, 0);
    fork
      wr(chain_addr(c, 'h058), 32'h2222, 4'hf, 0);
      begin
        idle(1);
        done_pulse(c);
      end
    join
    if (active_field(c, FUJ_AC_MU, 16) !== 16'h1111) fail("shadow write in done cycle applied");
    status_expect(c, 0);
    // a commit written in the application cycle is a new one
    wr(chain_addr(c, 'h004), 32'h1, 4'hf, 0);
    fork
      wr(chain_addr(c, 'h004), 32'h1, 4'hf, 0);
      begin
        idle(1);
        done_pulse(c);
      end
    join
    status_expect(c, 1);
    done_pulse(c);
    if (active_field(c, FUJ_AC_MU, 16) !== 16'h2222) fail("second commit not applied");
    phase_rtap_change(c);
    // frame commit
    wr(16'h0014, 32'h1, 4'hf, 0);
    rd_expect(16'h0018, 32'h1);
    fork
      wr(16'h0014, 32'h1, 4'hf, 0);
      begin
        idle(1);
        rg_frame_commit_done_i = 1'b1;
        idle(1);
        rg_frame_commit_done_i = 1'b0;
      end
    join
    rd_expect(16'h0018, 32'h1);
    rg_frame_commit_done_i = 1'b1;
    idle(1);
    rg_frame_commit_done_i = 1'b0;
    rd_expect(16'h0018, 32'h0);
    // quarantine release pulse
    wr(chain_addr(c, 'h018), 32'h1, 4'hf, 0);
    auto_done = 1;
  endtask

  function automatic bit [15:0] coef_addr(int c, int s, int k, int i);
    return chain_addr(c, 'h400 + 128 * s + 64 * k + 4 * i);
  endfunction

  task automatic phase_coef();
    int c = N_CHAIN - 1;
    int s = 1;
    int k;
    bit [31:0] data;
    auto_flips = 0;
    rg_adapt_active_i = '0;
    idle(30);
    k = !sel_m[c][s];
    for (int i = 0; i < NK; i++)
      wr(coef_addr(c, s, k, i), 32'h0101_0000 * (i + 1) + 32'h55, 4'hf, 0);
    for (int i = 0; i < NK; i++) rd_expect(coef_addr(c, s, k, i), 32'h0101_0000 * (i + 1) + 32'h55);
    rd(coef_addr(c, s, k, 13), data, 1);
    wr(coef_addr(c, s, 1 - k, 0), 32'h1, 4'hf, 1);  // active bank
    wr(coef_addr(c, s, k, 0), 32'h1, 4'h7, 1);  // partial strobe
    rg_adapt_active_i[c] = 1'b1;
    idle(1);
    wr(coef_addr(c, s, k, 0), 32'h1, 4'hf, 1);
    wr(chain_addr(c, 'h00c), 32'h1, 4'hf, 1);
    rd_expect(chain_addr(c, 'h008), 32'h2 | (32'(sel_m[c] & SB_MASK) << 8));
    rg_adapt_active_i[c] = 1'b0;
    idle(1);
    // a software swap sets FLIP_PEND, and nothing is written until it falls
    wr(chain_addr(c, 'h00c), 32'h1 << s, 4'hf, 0);
    #1;
    flip_left[c][s] = 40;
    flip_at[c][s]   = 20;
    wr(coef_addr(c, 0, !sel_m[c][0], 0), 32'h7, 4'hf, 1);
    wr(chain_addr(c, 'h00c), 32'h1, 4'hf, 1);
    while (pend_m[c] != 0) idle(1);
    if (sel_m[c][s] == k[0]) rd_expect(coef_addr(c, s, k, 3), 32'h0404_0055);
    // FLIP_PEND rising in the completion cycle refuses the write
    fork
      wr(coef_addr(c, 0, !sel_m[c][0], 1), 32'h9, 4'hf, 1);
      begin
        idle(1);
        #1;
        pend_m[c][0] = 1'b1;
        flip_left[c][0] = 3;
        flip_at[c][0] = 10;
      end
    join
    while (pend_m[c] != 0) idle(1);
    // FLIP_PEND falling in the completion cycle lets it through
    #1;
    pend_m[c][1] = 1'b1;
    flip_left[c][1] = 2;
    flip_at[c][1] = 10;
    idle(1);
    wr(coef_addr(c, 0, !sel_m[c][0], 2), 32'hb, 4'hf, 0);
    if (FIFTH_EN == 0) begin
      wr(chain_addr(c, 'h00c), 32'h4, 4'hf, 1);
      wr(chain_addr(c, 'h00c), 32'h4, 4'he, 0);  // lane 0 not strobed, no swap named
      wr(coef_addr(c, 2, 0, 0), 32'h1, 4'hf, 1);
      rd(coef_addr(c, 3, 1, 0), data, 1);
    end else begin
      wr(chain_addr(c, 'h00c), 32'hc, 4'hf, 0);
      while (pend_m[c] != 0) idle(1);
    end
    auto_flips = 1;
  endtask

  task automatic phase_random(int ops);
    bit [31:0] data;
    auto_events = 1;
    auto_status = 1;
    auto_active = 1;
    auto_flips  = 1;
    auto_done   = 1;
    for (int n = 0; n < ops; n++) begin
      bit [15:0] addr;
      bit [31:0] d = rng.word();
      bit [3:0] strb = rng.chance(60) ? 4'hf : 4'(rng.below(16));
      int pick = rng.below(100);
      if (pick < 60) begin
        reg_t r = ctab[rng.below(ctab.size())];
        int   c = rng.chance(95) ? rng.below(N_CHAIN) : rng.below(15);
        addr = chain_addr(c, r.off);
        if (r.lo <= r.hi && rng.chance(70)) d = 32'(rng.range(int'(r.lo) - 2, int'(r.hi) + 2));
        if (r.kind == K_COEF && rng.chance(70)) strb = 4'hf;
        if (r.kind inside {K_CMD, K_W1C} && rng.chance(50)) d = 32'(rng.below(16));
      end else if (pick < 80) begin
        reg_t r = gtab[rng.below(gtab.size())];
        addr = 16'(r.off);
        if (r.lo <= r.hi && rng.chance(70)) d = 32'(rng.range(int'(r.lo) - 2, int'(r.hi) + 2));
      end else begin
        addr = 16'(rng.word());
      end
      if (rng.chance(50)) wr(addr, d, strb);
      else rd(addr, data);
      if (rng.chance(20)) idle(rng.below(4));
    end
    auto_events = 0;
    auto_status = 0;
    auto_active = 0;
    rg_idle_evt_i = '0;
    rg_stall_evt_i = '0;
    rg_sat_evt_i = '0;
    rg_irq_evt_i = '0;
    rg_adapt_active_i = '0;
  endtask

  // A datapath reset in the middle of a read: the read waits and completes after release.
  task automatic phase_mid_reset();
    bit [31:0] data;
    bit err;
    wr(16'h0008, 32'h1, 4'hf, 0);
    fork
      apb(0, 16'h0008, 0, 4'hf, data, err);
      begin
        idle(1);
        #2 rst_n = 1'b0;
        idle(4);
        rst_n = 1'b1;
      end
    join
    if (err || data !== 32'h0) fail("read across reset did not return the reset value");
    rd_expect(16'h000c, FRAME_SLOTS);
  endtask

  // COVERAGE GOALS
  // Every bin below must be reached, so that a quiet run cannot pass.
  task automatic check_goals();
    string goals[$] = '{
        "access_in_reset",
        "access_waits_for_reset",
        "write_ok",
        "write_error",
        "read_ok",
        "read_error",
        "err_window",
        "err_unmapped",
        "err_read_only",
        "err_range",
        "range_ok",
        "partial_strobe_write",
        "err_coef_active",
        "err_coef_flip",
        "err_coef_active_bank",
        "err_coef_strobe",
        "err_swap_active",
        "err_swap_flip",
        "coef_ok",
        "swap_ok",
        "flip_rise_at_completion",
        "flip_fall_at_completion",
        "commit_merge",
        "commit_write_in_done_cycle",
        "shadow_write_in_done_cycle",
        "frame_commit_in_done_cycle",
        "w1c_meets_event",
        "event_wins_w1c",
        "clear_meets_event",
        "counter_saturated"
    };
    if (FIFTH_EN == 0) goals.push_back("err_swap_absent");
    foreach (goals[i])
      if (!cov.exists(goals[i])) fail($sformatf("coverage goal %s never reached", goals[i]));
  endtask

  initial begin
    longint seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(64'(seed), 64'd17);
    build_table();
    for (int c = 0; c < N_CHAIN; c++) begin
      done_wait[c] = -1;
      sel_m[c] = '0;
      pend_m[c] = '0;
    end
    $display(
        "tb_regs: N_CHAIN %0d FRAME_SLOTS %0d FIFTH_EN %0d seed %0d, %0d global and %0d chain entries",
        N_CHAIN, FRAME_SLOTS, FIFTH_EN, seed, gtab.size(), ctab.size());
    @(posedge clk);
    #1;
    phase_reset_wait();
    phase_reset_values();
    phase_back_to_back();
    phase_ranges();
    phase_strobes();
    phase_read_only();
    phase_status_inputs();
    phase_irq();
    phase_counters();
    phase_commit();
    phase_coef();
    phase_scan();
    phase_random(RANDOM_OPS);
    phase_mid_reset();
    idle(5);
    check_goals();
    foreach (cov[b]) $display("  %-28s %0d", b, cov[b]);
    if (errors != 0) begin
      $display("tb_regs: FAIL, %0d errors in %0d cycles", errors, cycle);
      $fatal(1, "tb_regs failed");
    end
    $display("tb_regs: PASS, %0d cycles", cycle);
    $finish;
  end

endmodule
