// Unit testbench of one chain: output buffer, advance, latency, settings
// commit and coefficient banks, with the bound checkers.
`timescale 1ns / 10ps

module tb_unit_chain;
  parameter int FIFTH_EN = 1;
  parameter int CFR_EN = 0;

  `include "fuj_dpd_defs.vh"

  localparam int LAT_CFR_ON = (CFR_EN != 0) ? FUJ_LAT_CFR : 0;
  localparam longint LAT = longint'(FUJ_LAT_CORE + LAT_CFR_ON);
  localparam int NSB_ON = (FIFTH_EN != 0) ? 4 : 2;
  // With the CFR live, a flip holds FLIP_PEND LAT_CFR_ON entries longer, and
  // a reconfiguration zeroes its pair's banks when b0 leaves the CFR and holds
  // FLIP_PEND through that cycle.
  localparam int SETTLE = FUJ_FLIP_SETTLE + LAT_CFR_ON;
  localparam int CLEAR_HOLD = LAT_CFR_ON;
  localparam int PAIR_TAP_W = 2 * FUJ_XTAPS * FUJ_TAP_W;
  localparam longint MAX_CYCLES = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  logic s_tvalid;
  wire s_tready;
  logic [63:0] s_tdata;
  wire m_tvalid;
  logic m_tready;
  wire [63:0] m_tdata;
  logic [FUJ_FC_W-1:0] shadow_cfg;
  logic commit_pend;
  wire commit_done;
  wire [1:0] reconfig;
  logic coef_wr;
  logic [1:0] coef_sb;
  logic coef_bank;
  logic [3:0] coef_idx;
  logic [31:0] coef_wdata;
  wire [31:0] coef_rdata;
  logic hw_wr;
  logic [1:0] hw_sb;
  logic [3:0] hw_idx;
  logic [31:0] hw_data;
  logic [3:0] sw_swap;
  logic [3:0] hw_swap;
  logic [3:0] rollback;
  wire [3:0] flip_pend;
  wire [3:0] bank_sel;
  wire idle_evt;
  wire stall_evt;
  wire sat_evt;
  wire [63:0] tap_beat;
  wire tap_valid;
  wire tap_even;
  wire [2*FUJ_PHASE_W-1:0] tap_phase;
  wire [FUJ_FC_W-1:0] tap_cfg;

  fuj_chain #(
      .CFR_EN  (CFR_EN),
      .FIFTH_EN(FIFTH_EN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tdata(s_tdata),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .m_axis_tdata(m_tdata),
      .ch_fwd_cfg_i(shadow_cfg),
      .ch_commit_pend_i(commit_pend),
      .ch_commit_done_o(commit_done),
      .ch_reconfig_o(reconfig),
      .ch_coef_wr_i(coef_wr),
      .ch_coef_sb_i(coef_sb),
      .ch_coef_bank_i(coef_bank),
      .ch_coef_idx_i(coef_idx),
      .ch_coef_wdata_i(coef_wdata),
      .ch_coef_rdata_o(coef_rdata),
      .ch_hw_wr_i(hw_wr),
      .ch_hw_chain_i(3'd0),
      .ch_hw_sb_i(hw_sb),
      .ch_hw_idx_i(hw_idx),
      .ch_hw_data_i(hw_data),
      .ch_sw_swap_i(sw_swap),
      .ch_hw_swap_i(hw_swap),
      .ch_rollback_i(rollback),
      .ch_flip_pend_o(flip_pend),
      .ch_bank_sel_o(bank_sel),
      .ch_idle_evt_o(idle_evt),
      .ch_stall_evt_o(stall_evt),
      .ch_sat_evt_o(sat_evt),
      .ch_beat_o(tap_beat),
      .ch_valid_o(tap_valid),
      .ch_even_o(tap_even),
      .ch_phase_o(tap_phase),
      .ch_theta_o(),
      .ch_cfg_o(tap_cfg),
      .ch_active_o(),
      .ch_zero_o()
  );

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent_x10);
    return (rnd() % 1000) < percent_x10;
  endfunction

  // TEST STATE
  typedef struct {
    logic [63:0] data;
    longint accept_cycle;
    longint adv_before;  // cycles with s_tready high before the entry cycle
  } beat_t;

  beat_t expected_q[$];
  longint cycle;
  longint entered;  // beats entered since reset, valid or not
  int errors;
  longint compared;
  longint exact_latency_checked;
  longint writes_landed;
  longint flips_seen;
  longint reconfigs_seen;
  longint commits_seen;
  longint resets_done;
  longint ready_high_run;  // consecutive cycles with m_tready high, ending now
  longint ready_high_since;
  longint adv_cycles;  // cycles with s_tready high since reset
  longint last_stall_cycle;
  bit head_shown;  // the head of expected_q has been presented
  bit drain_hold;  // an output stall was seen and the buffer has not emptied since
  bit adv_model_live;  // past the first cycle after reset
  longint drains_seen;
  longint clean_latency_checked;
  longint adv_latency_checked;

  // Stimulus controls per phase
  int valid_pct_x10;
  int ready_pct_x10;
  bit coef_traffic;
  bit offer_held;
  bit commit_taken;  // commit_done seen, pending level drops after the edge

  // Reference model of the banks and settings
  localparam int NWORD = 13;  // twelve mantissas, then the shift E
  logic [31:0] bank_model[4][2][NWORD];
  bit sel_model[4];
  bit waiting_model[4];
  bit flipped_model[4];
  int entries_after_flip[4];
  bit clearing_model[4];
  int entries_after_clear[4];
  longint zero_due[2][$];  // entered count at which a pair's banks are zeroed
  bit reconf_seen[2];  // the pending commit has reconfigured the pair in an earlier cycle
  longint last_b0;  // entered count of the last applied commit, -1 for none
  longint commits_held;
  longint holds_seen;
  longint cancels_seen;
  longint r37_checked;
  logic [3:0] force_hw_swap;
  bit force_hw_wr;
  logic [1:0] force_hw_sb;
  longint restored_reconfigs;  // applied reconfigurations whose shadow matched the active set again
  longint reconfig_cancels;  // waiting flips cancelled by a reconfiguration
  longint r42_checked;
  logic [3:0] force_rollback;
  logic [FUJ_FC_W-1:0] active_model;

  // Capture taps: every entered beat with its pair phases, seen at the CFR
  // output LAT_CFR_ON entries later. The core settings and the phase step
  // there change when a commit's b0 arrives, and take the settings committed
  // by then.
  localparam int CORE_W = FUJ_FC_CFR_CTRL;
  typedef struct {
    logic [63:0] data;
    bit valid;
    bit even;
    bit [1:0] restart;
    bit apply;
  } entry_t;
  entry_t entry_hist[$];
  logic [CORE_W-1:0] core_model;
  logic [31:0] tap_phase_next[2];
  logic [31:0] tap_phase_model[2];
  longint taps_checked;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic bit pair_differs(int pair, logic [FUJ_FC_W-1:0] a, logic [FUJ_FC_W-1:0] b);
    int nco = (pair == 0) ? FUJ_FC_NCO3 : FUJ_FC_NCO5;
    bit d = a[nco+:32] != b[nco+:32];
    d |= a[FUJ_FC_XTAP+pair*PAIR_TAP_W+:PAIR_TAP_W] != b[FUJ_FC_XTAP+pair*PAIR_TAP_W+:PAIR_TAP_W];
    d |= a[FUJ_FC_ITAP+pair*PAIR_TAP_W+:PAIR_TAP_W] != b[FUJ_FC_ITAP+pair*PAIR_TAP_W+:PAIR_TAP_W];
    return d;
  endfunction

  // The pending commit is a reconfiguration of the pair, now or in an
  // earlier cycle since the commit was written.
  function automatic bit hold_model(int pair);
    return commit_pend && (pair_differs(pair, shadow_cfg, active_model) || reconf_seen[pair]);
  endfunction

  function automatic bit pend_model(int sb);
    return waiting_model[sb] || (flipped_model[sb] && entries_after_flip[sb] < SETTLE - 1) ||
        (clearing_model[sb] && entries_after_clear[sb] < CLEAR_HOLD) || hold_model(sb / 2);
  endfunction

  task automatic model_reset();
    for (int sb = 0; sb < 4; sb++) begin
      sel_model[sb] = 1'b0;
      waiting_model[sb] = 1'b0;
      flipped_model[sb] = 1'b0;
      entries_after_flip[sb] = 0;
      clearing_model[sb] = 1'b0;
      entries_after_clear[sb] = 0;
      for (int k = 0; k < 2; k++) for (int i = 0; i < NWORD; i++) bank_model[sb][k][i] = '0;
    end
    zero_due[0].delete();
    zero_due[1].delete();
    reconf_seen[0] = 1'b0;
    reconf_seen[1] = 1'b0;
    last_b0 = -1;
    active_model = '0;
    core_model = '0;
    entry_hist.delete();
    for (int pair = 0; pair < 2; pair++) begin
      tap_phase_next[pair]  = '0;
      tap_phase_model[pair] = '0;
    end
    entered = 0;
    expected_q.delete();
    offer_held = 1'b0;
    commit_taken = 1'b0;
    ready_high_run = 0;
    adv_cycles = 0;
    last_stall_cycle = -1;
    head_shown = 1'b0;
    drain_hold = 1'b0;
    adv_model_live = 1'b0;
  endtask

  function automatic logic [31:0] model_word(int sb, int k, int i);
    if (sb >= NSB_ON || i >= NWORD) return '0;
    return bank_model[sb][k][i];
  endfunction

  // The shift word keeps bits 3:0 of the written data.
  function automatic logic [31:0] stored_word(int i, logic [31:0] data);
    return (i == NWORD - 1) ? {28'd0, data[3:0]} : data;
  endfunction

  // Extractor taps stay zero, so every correction is zero and the output
  // must equal the input bit for bit while the other settings move.
  task automatic change_shadow();
    case (rnd() % 5)
      0: shadow_cfg[FUJ_FC_BYPASS] = ~shadow_cfg[FUJ_FC_BYPASS];
      1: shadow_cfg[FUJ_FC_NCO3+:32] = rnd();
      2: shadow_cfg[FUJ_FC_NCO5+:32] = rnd();
      3: shadow_cfg[FUJ_FC_ITAP+16*(rnd()%(FUJ_NSB*FUJ_XTAPS))+:16] = 16'(rnd());
      default: ;
    endcase
  endtask

  // STATE CHECKS, TAKEN BEFORE THE INPUTS OF THE CYCLE CHANGE
  task automatic check_state();
    if (entry_hist.size() > LAT_CFR_ON) begin
      entry_t e = entry_hist[entry_hist.size()-1-LAT_CFR_ON];
      taps_checked++;
      if (tap_valid !== e.valid) fail($sformatf("tap valid %b, expected %b", tap_valid, e.valid));
      if (tap_even !== e.even) fail($sformatf("tap even %b, expected %b", tap_even, e.even));
      if (tap_beat !== e.data) fail($sformatf("tap beat %h, expected %h", tap_beat, e.data));
      if (tap_phase !== {tap_phase_model[1], tap_phase_model[0]})
        fail($sformatf(
             "tap phases %h, expected %h_%h", tap_phase, tap_phase_model[1], tap_phase_model[0]));
      if (tap_cfg[CORE_W-1:0] !== core_model) fail("tap core settings differ");
      if (tap_cfg[FUJ_FC_W-1:CORE_W] !== active_model[FUJ_FC_W-1:CORE_W])
        fail("tap CFR settings differ");
    end
    for (int sb = 0; sb < 4; sb++) begin
      bit exp_pend = (sb < NSB_ON) ? pend_model(sb) : 1'b0;
      bit exp_sel = (sb < NSB_ON) ? sel_model[sb] : 1'b0;
      if (flip_pend[sb] !== exp_pend)
        fail($sformatf("FLIP_PEND[%0d] %b, expected %b", sb, flip_pend[sb], exp_pend));
      if (bank_sel[sb] !== exp_sel)
        fail($sformatf("BANK_SEL[%0d] %b, expected %b", sb, bank_sel[sb], exp_sel));
      for (int i = 0; i < NWORD; i++) begin
        logic [31:0] w0 = (i == NWORD - 1) ?
            32'(dut.u_coef_bank.cb_bank0_o[sb*FUJ_BANK_W+FUJ_BANK_EXP+:FUJ_EXP_W]) :
            dut.u_coef_bank.cb_bank0_o[sb*FUJ_BANK_W+i*32+:32];
        logic [31:0] w1 = (i == NWORD - 1) ?
            32'(dut.u_coef_bank.cb_bank1_o[sb*FUJ_BANK_W+FUJ_BANK_EXP+:FUJ_EXP_W]) :
            dut.u_coef_bank.cb_bank1_o[sb*FUJ_BANK_W+i*32+:32];
        if (w0 !== model_word(sb, 0, i) || w1 !== model_word(sb, 1, i))
          fail($sformatf(
               "bank word sb %0d idx %0d is %h/%h, expected %h/%h",
               sb,
               i,
               w0,
               w1,
               model_word(
                   sb, 0, i
               ),
               model_word(
                   sb, 1, i
               )
               ));
      end
    end
  endtask

  // DRIVE ONE CYCLE
  task automatic drive();
    // chain input, held while offered and not taken
    if (!offer_held) begin
      s_tvalid = chance(valid_pct_x10);
      s_tdata  = {rnd(), rnd()};
    end
    m_tready = chance(ready_pct_x10);
    if (commit_taken) commit_pend = 1'b0;
    commit_taken = 1'b0;

    coef_wr = 1'b0;
    hw_wr = 1'b0;
    sw_swap = '0;
    hw_swap = '0;
    rollback = '0;
    coef_sb = 2'(rnd());
    coef_bank = 1'(rnd());
    coef_idx = 4'(rnd());
    coef_wdata = rnd();
    hw_sb = 2'(rnd());
    hw_idx = 4'(rnd() % 13);
    hw_data = rnd();
    if (coef_traffic) begin
      coef_wr = chance(200);
      hw_wr   = chance(100);
      if (chance(15)) sw_swap = 4'(1 << (rnd() % 4));
      if (chance(15)) hw_swap = 4'(1 << (rnd() % 4));
      if (chance(10)) rollback = 4'(rnd());
      if (chance(20)) change_shadow();
      if (!commit_pend && chance(8)) commit_pend = 1'b1;
    end
    hw_swap |= force_hw_swap;
    if (force_hw_wr) begin
      hw_wr  = 1'b1;
      hw_sb  = force_hw_sb;
      hw_idx = 4'd3;
    end
    rollback |= force_rollback;
  endtask

  // CHECK AND ADVANCE THE MODEL OVER ONE CYCLE
  task automatic settle_cycle();
    bit accepted = s_tvalid && s_tready;
    bit taken = m_tvalid && m_tready;
    bit even_next = (entered % 2) == 0;
    bit boundary = s_tready && even_next;
    // With the CFR a commit waits until the last set has reached the core
    // at the entry of its b0 + 36, and applies at an even beat after that.
    bit in_flight = CFR_EN != 0 && last_b0 >= 0 && entered <= last_b0 + LAT_CFR_ON;
    bit exp_done = commit_pend && boundary && !in_flight;
    logic [1:0] hold;
    logic [1:0] exp_reconfig;
    logic [1:0] exp_zero;
    logic [FUJ_FC_W-1:0] entry_active_before;

    // comb outputs of this cycle
    bit pend_now[4];
    hold[0] = hold_model(0);
    hold[1] = hold_model(1);
    for (int sb = 0; sb < 4; sb++) pend_now[sb] = pend_model(sb);
    exp_reconfig = {2{exp_done}} & hold;
    if (commit_pend && boundary && in_flight) commits_held++;
    for (int pair = 0; pair < 2; pair++)
      if (exp_reconfig[pair] && !pair_differs(pair, shadow_cfg, active_model)) restored_reconfigs++;
    if (commit_done !== exp_done)
      fail($sformatf("commit_done %b, expected %b", commit_done, exp_done));
    if (reconfig !== exp_reconfig)
      fail($sformatf("reconfig %b, expected %b", reconfig, exp_reconfig));
    if (coef_rdata !== model_word(int'(coef_sb), int'(coef_bank), int'(coef_idx)))
      fail($sformatf(
           "read sb %0d bank %0d idx %0d gives %h, expected %h",
           coef_sb,
           coef_bank,
           coef_idx,
           coef_rdata,
           model_word(
               int'(coef_sb), int'(coef_bank), int'(coef_idx)
           )
           ));
    if (idle_evt !== (s_tready && !s_tvalid)) fail("idle event wrong");
    if (stall_evt !== (m_tvalid && !m_tready)) fail("stall event wrong");
    if (sat_evt !== 1'b0) fail("saturation event with zero corrections");

    // advance: an output stall drops s_tready from the next cycle until the
    // output buffer, counted from the ports, is empty again
    if (adv_model_live) begin
      int waiting = 0;
      while (waiting < expected_q.size() && expected_q[waiting].adv_before + LAT <= adv_cycles)
      waiting++;
      if (drain_hold && waiting == 0) begin
        drain_hold = 1'b0;
        drains_seen++;
      end
      if (s_tready !== !drain_hold)
        fail($sformatf(
             "s_tready %b with %0d beats in the output buffer%s",
             s_tready,
             waiting,
             drain_hold ? " after a stall" : ""
             ));
    end
    adv_model_live = 1'b1;

    // output side
    if (m_tready) ready_high_run++;
    else ready_high_run = 0;
    if (m_tvalid && !head_shown && expected_q.size() != 0) begin
      beat_t b = expected_q[0];
      head_shown = 1'b1;
      adv_latency_checked++;
      if (adv_cycles - b.adv_before != LAT)
        fail($sformatf(
             "beat accepted in cycle %0d presented after %0d cycles with s_tready high, L is %0d",
             b.accept_cycle,
             adv_cycles - b.adv_before,
             LAT
             ));
    end
    // No stall from the entry on: the beat is presented exactly L cycles later.
    if (expected_q.size() != 0 && cycle == expected_q[0].accept_cycle + LAT &&
        last_stall_cycle < expected_q[0].accept_cycle) begin
      clean_latency_checked++;
      if (!m_tvalid || !head_shown)
        fail($sformatf(
             "beat accepted in cycle %0d with no stall since not presented after %0d cycles",
             expected_q[0].accept_cycle,
             LAT
             ));
    end
    if (m_tvalid && !m_tready) begin
      last_stall_cycle = cycle;
      drain_hold = 1'b1;
    end
    // A beat accepted while m_tready stays high finds the buffer empty and
    // must be presented exactly L cycles later.
    if (expected_q.size() != 0 && cycle == expected_q[0].accept_cycle + LAT &&
        ready_high_run > LAT) begin
      exact_latency_checked++;
      if (!m_tvalid)
        fail($sformatf(
             "beat accepted in cycle %0d not presented after %0d cycles",
             expected_q[0].accept_cycle,
             LAT
             ));
    end

    if (taken) begin
      if (expected_q.size() == 0) begin
        fail($sformatf("output beat %h with nothing expected", m_tdata));
      end else begin
        beat_t  b = expected_q.pop_front();
        longint lat = cycle - b.accept_cycle;
        head_shown = 1'b0;
        compared++;
        if (m_tdata !== b.data) fail($sformatf("output %h, expected %h", m_tdata, b.data));
        if (lat < LAT) fail($sformatf("latency %0d below %0d", lat, LAT));
      end
    end

    // input side
    offer_held = s_tvalid && !s_tready;
    if (accepted)
      expected_q.push_back('{data: s_tdata, accept_cycle: cycle, adv_before: adv_cycles});
    if (s_tready) adv_cycles++;

    // settings
    entry_active_before = active_model;
    for (int pair = 0; pair < 2; pair++) begin
      if (hold[pair] && !reconf_seen[pair]) holds_seen++;
      reconf_seen[pair] = hold[pair] && !exp_done;
    end
    if (exp_done) begin
      commits_seen++;
      if (exp_reconfig != 0) reconfigs_seen++;
      active_model = shadow_cfg;
      commit_taken = 1'b1;
      last_b0 = entered;
    end

    // pair clears reach the banks LAT_CFR_ON entries after the commit
    for (int pair = 0; pair < 2; pair++) begin
      exp_zero[pair] = 1'b0;
      if (CFR_EN == 0) begin
        exp_zero[pair] = exp_reconfig[pair];
      end else begin
        if (exp_reconfig[pair]) zero_due[pair].push_back(entered + LAT_CFR_ON);
        if (s_tready && zero_due[pair].size() != 0 && zero_due[pair][0] == entered) begin
          exp_zero[pair] = 1'b1;
          void'(zero_due[pair].pop_front());
        end
      end
    end

    // banks: flips, clears and writes of this cycle
    for (int sb = 0; sb < NSB_ON; sb++) begin
      bit clear = exp_reconfig[sb/2];
      bit request = sw_swap[sb] || hw_swap[sb] || rollback[sb];
      bit pend = pend_now[sb];
      bit apply = boundary && waiting_model[sb] && !hold[sb/2];
      bit cancel = rollback[sb] && waiting_model[sb] && !apply;
      int inactive = sel_model[sb] ? 0 : 1;

      if (!pend) begin
        if (coef_wr && int'(coef_sb) == sb && coef_idx < NWORD && int'(coef_bank) == inactive) begin
          bank_model[sb][inactive][coef_idx] = stored_word(int'(coef_idx), coef_wdata);
          writes_landed++;
        end
        if (hw_wr && int'(hw_sb) == sb && hw_idx < NWORD) begin
          bank_model[sb][inactive][hw_idx] = stored_word(int'(hw_idx), hw_data);
          writes_landed++;
        end
      end
      if (exp_zero[sb/2]) begin
        for (int k = 0; k < 2; k++) for (int i = 0; i < NWORD; i++) bank_model[sb][k][i] = '0;
      end

      if (flipped_model[sb] && s_tready) entries_after_flip[sb]++;
      if (clearing_model[sb] && s_tready) entries_after_clear[sb]++;
      if (cancel) cancels_seen++;
      if (clear && waiting_model[sb]) reconfig_cancels++;
      if (clear) begin
        waiting_model[sb] = request && !cancel;
        if (CFR_EN == 0) flipped_model[sb] = 1'b0;
        clearing_model[sb] = CFR_EN != 0;
        entries_after_clear[sb] = 0;
      end else if (apply) begin
        sel_model[sb] = !sel_model[sb];
        flipped_model[sb] = 1'b1;
        entries_after_flip[sb] = 0;
        flips_seen++;
        waiting_model[sb] = request;
      end else begin
        waiting_model[sb] = (waiting_model[sb] || request) && !cancel;
      end
    end

    // capture taps: the entering beat, then the beat reaching the CFR output
    if (s_tready) begin
      entry_t e;
      e.data = s_tvalid ? s_tdata : 64'd0;
      e.valid = s_tvalid;
      e.even = even_next;
      e.restart = '0;
      e.apply = exp_done;
      for (int pair = 0; pair < 2; pair++) begin
        int nco = (pair == 0) ? FUJ_FC_NCO3 : FUJ_FC_NCO5;
        e.restart[pair] = exp_done && shadow_cfg[nco+:32] != entry_active_before[nco+:32];
      end
      entry_hist.push_back(e);
      if (entry_hist.size() > LAT_CFR_ON + 1) void'(entry_hist.pop_front());
      if (entry_hist.size() == LAT_CFR_ON + 1) begin
        entry_t x = entry_hist[0];
        // Without the CFR the settings of this commit load at once. With it,
        // those committed before this cycle load when b0 arrives.
        logic [FUJ_FC_W-1:0] load = (CFR_EN == 0) ? active_model : entry_active_before;
        for (int pair = 0; pair < 2; pair++) begin
          int nco = (pair == 0) ? FUJ_FC_NCO3 : FUJ_FC_NCO5;
          if (x.restart[pair]) begin
            tap_phase_model[pair] = '0;
            tap_phase_next[pair]  = {load[nco+:31], 1'b0};
          end else begin
            tap_phase_model[pair] = tap_phase_next[pair];
            tap_phase_next[pair]  = tap_phase_next[pair] + {core_model[nco+:31], 1'b0};
          end
        end
        if (x.apply) core_model = load[CORE_W-1:0];
      end
    end

    if (s_tready) entered++;
  endtask

  // RESET
  task automatic apply_reset(int cycles_low);
    rst_n = 1'b0;
    model_reset();
    commit_pend = 1'b0;
    shadow_cfg  = '0;
    repeat (cycles_low) begin
      @(negedge clk);
      if (s_tready !== 1'b0 || m_tvalid !== 1'b0) fail("stream handshake open during reset");
    end
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    resets_done++;
  endtask

  // MAIN LOOP
  task automatic run(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      check_state();
      drive();
      #0.1;
      settle_cycle();
    end
  endtask

  task automatic drain();
    valid_pct_x10 = 0;
    ready_pct_x10 = 1000;
    coef_traffic  = 1'b0;
    run(2 * int'(LAT) + 4);
    if (expected_q.size() != 0)
      fail($sformatf("%0d beats never left the chain", expected_q.size()));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9e37_79b9 ^ seed;
    errors = 0;
    cycle = 0;
    compared = 0;
    taps_checked = 0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    m_tready = 1'b0;
    shadow_cfg = '0;
    commit_pend = 1'b0;
    coef_wr = 1'b0;
    hw_wr = 1'b0;
    sw_swap = '0;
    hw_swap = '0;
    rollback = '0;
    coef_traffic = 1'b0;
    force_hw_swap = '0;
    force_rollback = '0;
    force_hw_wr = 1'b0;
    force_hw_sb = '0;
    restored_reconfigs = 0;
    reconfig_cancels = 0;
    r42_checked = 0;
    cancels_seen = 0;
    r37_checked = 0;
    drains_seen = 0;
    clean_latency_checked = 0;
    adv_latency_checked = 0;
    commits_held = 0;
    holds_seen = 0;
    model_reset();

    // reset from time zero, released just after an edge like the synchronizer
    repeat (4) begin
      @(negedge clk);
      if (s_tready !== 1'b0 || m_tvalid !== 1'b0) fail("stream handshake open during reset");
    end
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    @(negedge clk);
    cycle++;
    if (s_tready !== 1'b0) fail("s_axis_tready high in the first cycle after reset");
    s_tvalid = 1'b1;
    s_tdata  = 64'h0123_4567_89ab_cdef;
    m_tready = 1'b1;
    #0.1;
    settle_cycle();

    // full rate, no backpressure: every latency exact
    valid_pct_x10 = 1000;
    ready_pct_x10 = 1000;
    run(2000);

    // random gaps, no backpressure
    valid_pct_x10 = 700;
    run(3000);

    // random gaps and backpressure in windows of changing load
    for (int w = 0; w < 40; w++) begin
      automatic int loads  [4] = '{50, 500, 950, 1000};
      automatic int readies[4] = '{300, 700, 950, 1000};
      valid_pct_x10 = loads[rnd()%4];
      ready_pct_x10 = readies[rnd()%4];
      run(500);
    end

    // a long input gap flushes the pipeline
    valid_pct_x10 = 800;
    ready_pct_x10 = 1000;
    run(300);
    drain();
    valid_pct_x10 = 0;
    run(3000);

    // coefficient, flip and commit traffic under random stream load
    coef_traffic = 1'b1;
    for (int w = 0; w < 40; w++) begin
      automatic int loads  [3] = '{0, 600, 1000};
      automatic int readies[3] = '{400, 900, 1000};
      valid_pct_x10 = loads[rnd()%3];
      ready_pct_x10 = readies[rnd()%3];
      run(500);
    end

    // review case R3-7: an UPDATE swap waits behind a stalled output and a
    // quarantine rollback of the same sub-band arrives before the boundary
    coef_traffic = 1'b0;
    for (int sb = 0; sb < NSB_ON; sb++) begin
      bit sel_before;
      valid_pct_x10 = 1000;
      ready_pct_x10 = 1000;
      run(2 * SETTLE + CLEAR_HOLD + 8);
      ready_pct_x10 = 0;
      run(int'(LAT) + 8);
      if (s_tready !== 1'b0) fail("R3-7: the chain does not stall");
      sel_before = bank_sel[sb];
      force_hw_swap = 4'(1 << sb);
      run(1);
      force_hw_swap = '0;
      run(3);
      if (flip_pend[sb] !== 1'b1) fail("R3-7: FLIP_PEND low with the swap waiting");
      force_rollback = 4'(1 << sb);
      run(1);
      force_rollback = '0;
      run(3);
      if (flip_pend[sb] !== 1'b0) fail("R3-7: FLIP_PEND high after the rollback");
      ready_pct_x10 = 1000;
      run(2 * SETTLE);
      if (bank_sel[sb] !== sel_before) fail($sformatf("R3-7: sub-band %0d flipped", sb));
      r37_checked++;
    end

    // review case R4-2: a commit becomes a reconfiguration of the pair while
    // it waits behind a stalled output. The pair closes at once, stays
    // closed after the shadow is restored, drops a solver write and holds a
    // hardware swap back until the application cancels it.
    for (int pair = 0; pair < NSB_ON / 2; pair++) begin
      int nco;
      bit sel_before;
      nco = (pair == 0) ? FUJ_FC_NCO3 : FUJ_FC_NCO5;
      valid_pct_x10 = 1000;
      ready_pct_x10 = 1000;
      run(2 * SETTLE + CLEAR_HOLD + 2 * int'(LAT));
      ready_pct_x10 = 0;
      run(int'(LAT) + 8);
      if (s_tready !== 1'b0) fail("R4-2: the chain does not stall");
      if (commit_pend) fail("R4-2: a commit still pending before the case");
      sel_before = bank_sel[2*pair];
      shadow_cfg = active_model;
      shadow_cfg[nco+:32] = active_model[nco+:32] ^ 32'h0010_0000;
      commit_pend = 1'b1;
      run(1);
      if (flip_pend[2*pair] !== 1'b1 || flip_pend[2*pair+1] !== 1'b1)
        fail("R4-2: FLIP_PEND low after the access that made the commit a reconfiguration");
      shadow_cfg[nco+:32] = active_model[nco+:32];
      run(2);
      if (flip_pend[2*pair] !== 1'b1) fail("R4-2: FLIP_PEND fell when the shadow was restored");
      force_hw_wr = 1'b1;
      force_hw_sb = 2'(2 * pair);
      run(1);
      force_hw_wr   = 1'b0;
      force_hw_swap = 4'(1 << (2 * pair));
      run(1);
      force_hw_swap = '0;
      run(4);
      ready_pct_x10 = 1000;
      run(2 * SETTLE + CLEAR_HOLD + 2 * int'(LAT));
      if (bank_sel[2*pair] !== sel_before) fail("R4-2: the held swap reached the select");
      if (commit_pend) fail("R4-2: the commit was never applied");
      r42_checked++;
    end

    // reset in mid-traffic, then traffic again at once
    valid_pct_x10 = 900;
    ready_pct_x10 = 700;
    run(137 + rnd() % 50);
    apply_reset(3);
    @(negedge clk);
    cycle++;
    if (s_tready !== 1'b0) fail("s_axis_tready high in the first cycle after reset");
    check_state();
    drive();
    #0.1;
    settle_cycle();
    run(5000);
    drain();

    $display(
        "tb_unit_chain CFR_EN=%0d FIFTH_EN=%0d seed %0d: %0d beats compared, %0d exact latencies, %0d writes, %0d flips, %0d cancels, %0d commits (%0d reconfigurations), %0d resets, %0d taps, %0d errors",
        CFR_EN, FIFTH_EN, seed, compared, exact_latency_checked, writes_landed, flips_seen,
        cancels_seen, commits_seen, reconfigs_seen, resets_done, taps_checked, errors);
    $display(
        "tb_unit_chain: %0d latencies in advancing cycles, %0d stall-free latencies, %0d drains after a stall, %0d reconfiguration holds, %0d boundaries that held a commit behind the CFR",
        adv_latency_checked, clean_latency_checked, drains_seen, holds_seen, commits_held);
    if (taps_checked < 10000) fail("too few capture taps checked");
    if (adv_latency_checked < compared || clean_latency_checked < 1000 || drains_seen < 100)
      fail("too few latency and drain checks");
    $display(
        "tb_unit_chain: %0d restored reconfigurations, %0d flips cancelled by a reconfiguration",
        restored_reconfigs, reconfig_cancels);
    if (r42_checked != NSB_ON / 2 || restored_reconfigs < r42_checked ||
        reconfig_cancels < r42_checked)
      fail("R4-2 case not run");
    if (holds_seen < 5 || (CFR_EN != 0 && commits_held == 0))
      fail("too few pending reconfigurations or held commits");
    if (r37_checked != NSB_ON || cancels_seen < NSB_ON) fail("rollback cancel case not run");
    if (compared < 10000 || exact_latency_checked < 1000 || flips_seen < 20 || reconfigs_seen < 5)
      fail("too little activity for a meaningful run");
    if (errors != 0) $fatal(1, "tb_unit_chain FAILED with %0d errors", errors);
    $display("tb_unit_chain PASSED");
    $finish;
  end
endmodule
