// Unit testbench of the scheduler: stand-in adaptation units and a slot-level model.
`timescale 1ns / 1ps

module tb_sched;
  parameter int N_CHAIN = 4;
  parameter int FRAME_SLOTS = 8;
  parameter int FIFTH_EN = 1;

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam int NSB = 4;
  localparam int SLOT_RESET = 300;
  localparam int GUARD = 8;
  localparam int WD_UNIT = 100;
  localparam int WD_WAIT_CYC = 40;
  localparam int MAX_DELAY = 40;
  localparam bit [3:0] SB_BUILT = (FIFTH_EN != 0) ? 4'hf : 4'h3;
  localparam int WATCHDOG_CYCLES = 3 * 65536;  // longest gap between two slot starts
  localparam int RUN_LIMIT = 2_000_000;

  // OUTCOME CODES, FROM THE OUTCOME TABLE
  localparam bit [3:0] O_UPDATE = 4'd0;
  localparam bit [3:0] O_IDLE = 4'd1;
  localparam bit [3:0] O_ORX_LOST = 4'd2;
  localparam bit [3:0] O_STREAM_GAP = 4'd3;
  localparam bit [3:0] O_RECONFIG = 4'd4;
  localparam bit [3:0] O_LOW_SIGNAL = 4'd5;
  localparam bit [3:0] O_ORX_TIMEOUT = 4'd6;
  localparam bit [3:0] O_ORX_TAG = 4'd7;
  localparam bit [3:0] O_ORX_CLIP = 4'd8;
  localparam bit [3:0] O_ALIGN_FAIL = 4'd9;
  localparam bit [3:0] O_SOLVE_FAIL = 4'd10;
  localparam bit [3:0] O_NORM_FAIL = 4'd11;
  localparam bit [3:0] O_OVERRUN = 4'd12;
  localparam bit [3:0] O_ROLLBACK = 4'd13;

  function automatic bit counted(bit [3:0] o);
    return o >= O_ORX_TIMEOUT && o <= O_ROLLBACK;
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mode_sh;
  logic [5:0] frame_len_sh;
  logic [16:0] slot_len_sh;
  logic [FRAME_SLOTS*4-1:0] table_sh;
  logic commit_pend;
  logic commit_done;
  logic [4:0] slot_idx;
  logic owner_valid;
  logic [2:0] owner_chain;
  logic [1:0] owner_sb;
  logic [N_CHAIN*FUJ_AC_W-1:0] adapt_cfg;
  logic [N_CHAIN-1:0] adapt_en;
  logic [N_CHAIN*NSB-1:0] sb_en;
  logic [N_CHAIN*NSB-1:0] sw_touch;
  logic [N_CHAIN-1:0] quar_release;
  logic [N_CHAIN-1:0] adapt_active;
  logic [N_CHAIN-1:0] quarantined;
  logic [N_CHAIN*NSB-1:0] provisional;
  logic [N_CHAIN*4-1:0] irq_evt;
  logic [N_CHAIN*9-1:0] last_outcome;
  logic [N_CHAIN*4-1:0] fail_cnt;
  logic [N_CHAIN*NSB*48-1:0] res_power;
  logic [N_CHAIN*NSB*48-1:0] ref_energy;
  logic [N_CHAIN*NSB*32-1:0] update_cnt;
  logic [N_CHAIN-1:0] beat;
  logic [N_CHAIN*2-1:0] reconfig;
  logic [N_CHAIN*NSB-1:0] hw_swap;
  logic [N_CHAIN*NSB-1:0] rollback;
  logic obs_edge;
  logic orx_lost;
  logic orx_retune;
  logic [2:0] orx_chain;
  logic [15:0] orx_tune;
  logic [15:0] orx_settle;
  logic slot_clear;
  logic cap_start, cap_done, al_start, al_done, ca_start, ca_done, sv_start, sv_done;
  logic [3:0] cap_outcome, al_outcome, ca_outcome, sv_outcome;
  logic [47:0] al_energy, ca_res, ca_energy;
  logic hw_wr_en;

  fuj_sched #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .FIFTH_EN(FIFTH_EN),
      .SLOT_LEN_W(17),
      .SLOT_LEN_RESET(SLOT_RESET),
      .SLOT_GUARD(GUARD),
      .WD_W(8),
      .WD_WAIT(WD_WAIT_CYC),
      .WD_CAPTURE(WD_UNIT),
      .WD_ALIGN(WD_UNIT),
      .WD_CORR(WD_UNIT),
      .WD_SOLVE(WD_UNIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sc_mode_i(mode_sh),
      .sc_frame_len_i(frame_len_sh),
      .sc_slot_len_i(slot_len_sh),
      .sc_frame_table_i(table_sh),
      .sc_frame_commit_pend_i(commit_pend),
      .sc_frame_commit_done_o(commit_done),
      .sc_slot_idx_o(slot_idx),
      .sc_owner_valid_o(owner_valid),
      .sc_owner_chain_o(owner_chain),
      .sc_owner_sb_o(owner_sb),
      .sc_adapt_cfg_i(adapt_cfg),
      .sc_adapt_en_i(adapt_en),
      .sc_sb_en_i(sb_en),
      .sc_sw_touch_i(sw_touch),
      .sc_quar_release_i(quar_release),
      .sc_adapt_active_o(adapt_active),
      .sc_quarantined_o(quarantined),
      .sc_provisional_o(provisional),
      .sc_irq_evt_o(irq_evt),
      .sc_last_outcome_o(last_outcome),
      .sc_fail_cnt_o(fail_cnt),
      .sc_res_power_o(res_power),
      .sc_ref_energy_o(ref_energy),
      .sc_update_cnt_o(update_cnt),
      .sc_beat_i(beat),
      .sc_reconfig_i(reconfig),
      .sc_closed_i('0),
      .sc_hw_swap_o(hw_swap),
      .sc_rollback_o(rollback),
      .sc_obs_edge_i(obs_edge),
      .sc_orx_lost_i(orx_lost),
      .sc_orx_retune_o(orx_retune),
      .sc_orx_chain_o(orx_chain),
      .sc_orx_tune_o(orx_tune),
      .sc_orx_settle_o(orx_settle),
      .sc_slot_clear_o(slot_clear),
      .sc_cap_start_o(cap_start),
      .sc_cap_done_i(cap_done),
      .sc_cap_outcome_i(cap_outcome),
      .sc_al_start_o(al_start),
      .sc_al_done_i(al_done),
      .sc_al_outcome_i(al_outcome),
      .sc_al_energy_i(al_energy),
      .sc_ca_start_o(ca_start),
      .sc_ca_done_i(ca_done),
      .sc_ca_outcome_i(ca_outcome),
      .sc_ca_res_i(ca_res),
      .sc_ca_energy_i(ca_energy),
      .sc_sv_start_o(sv_start),
      .sc_sv_done_i(sv_done),
      .sc_sv_outcome_i(sv_outcome),
      .sc_hw_wr_en_o(hw_wr_en)
  );

  always #5 clk = ~clk;

  // CHAIN SETTINGS
  bit [3:0] cfg_fail_limit[N_CHAIN];
  bit [31:0] cfg_min_energy[N_CHAIN];
  bit [15:0] cfg_margin[N_CHAIN];
  bit [15:0] cfg_tune[N_CHAIN][NSB];
  bit [15:0] cfg_settle[N_CHAIN];

  task automatic pack_cfg();
    adapt_cfg = '0;
    for (int c = 0; c < N_CHAIN; c++) begin
      adapt_cfg[FUJ_AC_W*c+FUJ_AC_FAIL_LIMIT+:4] = cfg_fail_limit[c];
      adapt_cfg[FUJ_AC_W*c+FUJ_AC_MIN_ENERGY+:32] = cfg_min_energy[c];
      adapt_cfg[FUJ_AC_W*c+FUJ_AC_RB_MARGIN+:16] = cfg_margin[c];
      adapt_cfg[FUJ_AC_W*c+FUJ_AC_SETTLE+:16] = cfg_settle[c];
      for (int s = 0; s < NSB; s++) adapt_cfg[FUJ_AC_W*c+FUJ_AC_ORX_TUNE+16*s+:16] = cfg_tune[c][s];
    end
  endtask

  // RANDOM SOURCE
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return rng_state ^ (rng_state >> 15);
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic longint unsigned rnd48(int bits);
    longint unsigned v = {rnd(), rnd()};
    return v & ((64'd1 << bits) - 1);
  endfunction

  // SLOT SCRIPTS
  typedef struct {
    bit lost;
    bit reconf;
    bit reconf_last;  // the owner's pair is reconfigured in the slot's last cycle
    bit reconf_other;  // the owner's other pair is reconfigured 10 cycles before the end
    bit cap_hang;
    bit [3:0] cap_out;
    int cap_d;
    bit al_low;
    bit al_hang;
    bit [3:0] al_out;
    int al_d;
    bit ca_hang;
    int ca_d;
    longint unsigned res;
    longint unsigned en;
    bit shrink;  // residual drawn to pass the check
    bit grow;  // residual drawn to fail the check
    bit sv_hang;
    bit [3:0] sv_out;
    int sv_d;
    int expect_out;  // directed expectation, -1 when none
    bit touch_after;  // software touch of the sub-band in the next slot
    int wait_case;  // forced clk_obs edges and owner beats in the retune wait
  } script_t;

  // retune wait stimulus, edges and beats for slot cycles 1 to WD_WAIT_CYC + 1
  localparam int W_NONE = 0;
  localparam int W_STOP_FLOW = 1;  // no edge, owner enters a beat every cycle
  localparam int W_STOP_STALL = 2;  // no edge, no owner beat
  localparam int W_STALL = 3;  // edges on even cycles, no owner beat
  localparam int W_ONE_BEAT = 4;  // edges on even cycles, one beat in cycle 1
  localparam int W_LATE_BEAT = 5;  // first beat in the last wait cycle, which has no edge
  localparam int W_CASES = 6;

  typedef enum int {
    P_MIXED,
    P_GOOD,
    P_BAD
  } profile_e;

  profile_e profile[N_CHAIN];
  script_t directed[$];  // for chain 0

  function automatic script_t clean_script();
    script_t s;
    s.lost = 0;
    s.reconf = 0;
    s.reconf_last = 0;
    s.reconf_other = 0;
    s.cap_hang = 0;
    s.cap_out = O_UPDATE;
    s.cap_d = rnd_range(1, MAX_DELAY);
    s.al_low = 0;
    s.al_hang = 0;
    s.al_out = O_UPDATE;
    s.al_d = rnd_range(1, MAX_DELAY);
    s.ca_hang = 0;
    s.ca_d = rnd_range(1, MAX_DELAY);
    s.res = rnd48(36) | 64'h10_0000;
    s.en = rnd48(44) | 64'h4000_0000;
    s.shrink = 0;
    s.grow = 0;
    s.sv_hang = 0;
    s.sv_out = O_UPDATE;
    s.sv_d = rnd_range(1, MAX_DELAY);
    s.expect_out = -1;
    s.touch_after = 0;
    s.wait_case = W_NONE;
    return s;
  endfunction

  function automatic script_t draw_script(int c);
    script_t s = clean_script();
    bit [3:0] cap_fails[4] = '{O_STREAM_GAP, O_ORX_TIMEOUT, O_ORX_TAG, O_ORX_CLIP};
    if (c == 0 && directed.size() > 0) return directed.pop_front();
    case (profile[c])
      P_BAD: begin
        s.cap_out = cap_fails[1+rnd_range(0, 2)];
      end
      P_GOOD: begin
        s.shrink = 1;
      end
      default: begin
        if (chance(3)) s.wait_case = rnd_range(W_STOP_FLOW, W_CASES - 1);
        else if (chance(2)) s.lost = 1;
        else if (chance(2)) s.reconf = 1;
        else if (chance(2)) s.cap_hang = 1;
        else if (chance(10)) s.cap_out = cap_fails[rnd_range(0, 3)];
        if (chance(5)) s.al_low = 1;
        if (chance(2)) s.al_hang = 1;
        else if (chance(8)) s.al_out = O_ALIGN_FAIL;
        if (chance(2)) s.ca_hang = 1;
        if (chance(2)) s.sv_hang = 1;
        else if (chance(10)) s.sv_out = chance(50) ? O_SOLVE_FAIL : O_NORM_FAIL;
        if (chance(60)) s.shrink = 1;
      end
    endcase
    return s;
  endfunction

  // MODEL STATE
  bit m_quar[N_CHAIN];
  int m_fail[N_CHAIN];
  bit m_prov[N_CHAIN][NSB];
  longint unsigned m_res[N_CHAIN][NSB];
  longint unsigned m_en[N_CHAIN][NSB];
  int unsigned m_upd[N_CHAIN][NSB];
  int m_rot[N_CHAIN];
  bit m_active[N_CHAIN];
  bit [8:0] m_last[N_CHAIN];

  bit [3:0] m_table[FRAME_SLOTS];
  bit m_mode;
  int m_flen;
  int m_slen;
  int m_idx;
  int m_cnt;
  int m_len_cur;
  bit m_ov;
  int m_oc;
  int m_osb;
  script_t m_script;

  // per-frame accounting in strict mode
  bit f_strict;
  int f_got[N_CHAIN];
  int f_due[N_CHAIN];
  bit f_missed[N_CHAIN];

  // stimulus and stand-in state
  longint cyc;
  longint cap_due, al_due, ca_due, sv_due, lost_due, reconf_due, touch_due;
  int touch_chain;
  int release_req = -1;
  bit pend_drop = 1'b0;
  bit retune_q = 1'b0;
  int touch_sb;
  bit w_edge;  // rising clk_obs edge in a retune wait cycle
  bit lost_hold;  // lost flag held by the front until a slot clear
  bit lost_carry;  // observation side still closed in the next clear cycle
  bit lost_ep;  // random observation resets in this episode
  int stat_lost_held, stat_lost_carry, stat_lost_idle;
  bit w_hit;  // owner beat on an edge in a retune wait cycle
  int stat_wait[W_CASES];
  int errors;
  int slots;
  int frames;
  int strict_frames_checked;
  int idle_frames_all_quar;
  int ph;
  int stat_out[16];
  int stat_wc_moved;
  bit stat_r21, stat_r25, stat_grown_rb, stat_quar, stat_release;
  int stat_r410;
  bit stat_r43;
  longint last_clear;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d slot %0d: %s", cyc, slots, msg);
    if (errors > 20) $fatal(1, "FAIL tb_sched, too many errors");
  endtask

  // RESIDUAL CHECK, EXACT
  function automatic bit grown(longint unsigned rn, longint unsigned en_new, longint unsigned ro,
                               longint unsigned eo, bit [15:0] margin);
    logic [127:0] lhs = 128'(rn) * 128'(eo) * 128'd65536;
    logic [127:0] rhs = 128'(ro) * 128'(en_new) * (128'd65536 + 128'(margin));
    return lhs > rhs;
  endfunction

  // residual of a script, adjusted to pass or fail the pending check
  task automatic shape_residual(int c, int sb, ref script_t s);
    logic [127:0] base;
    if (!m_prov[c][sb] || m_en[c][sb] == 0) return;
    base = 128'(m_res[c][sb]) * 128'(s.en) / 128'(m_en[c][sb]);
    if (s.shrink && !s.grow) s.res = 64'(base / 2) | 64'd1;
    else if (s.grow) s.res = 64'(base * 3 / 2 + 1);
    if (s.res >= (64'd1 << 48)) s.res = (64'd1 << 48) - 1;
  endtask

  // EXPECTED OUTCOME OF AN OWNED SLOT
  // Also applies the residual store and the check that happen inside the slot.
  function automatic bit [3:0] slot_outcome(int c, int sb, script_t s);
    bit [3:0] o = slot_phases(c, sb, s);
    return s.reconf_last ? O_RECONFIG : o;
  endfunction

  function automatic bit [3:0] slot_phases(int c, int sb, script_t s);
    bit p = m_prov[c][sb];
    bit [3:0] o;
    if (s.lost) return O_ORX_LOST;
    // R5-5: without a retune, edges seen in the wait blame the owner's stream
    if (!w_hit) o = w_edge ? O_STREAM_GAP : O_ORX_TIMEOUT;
    else if (s.cap_hang) o = O_OVERRUN;
    else if (s.cap_out != O_UPDATE) o = s.cap_out;
    else if (s.reconf) return O_RECONFIG;
    else if (s.al_hang) o = O_OVERRUN;
    else if (s.al_low) return O_LOW_SIGNAL;
    else if (s.al_out != O_UPDATE) o = s.al_out;
    else if (s.ca_hang) o = O_OVERRUN;
    else if (p && grown(s.res, s.en, m_res[c][sb], m_en[c][sb], cfg_margin[c])) o = O_ROLLBACK;
    else begin
      m_prov[c][sb] = 0;
      m_res[c][sb]  = s.res;
      m_en[c][sb]   = s.en;
      return s.sv_hang ? O_OVERRUN : s.sv_out;
    end
    if (counted(o) && p) o = O_ROLLBACK;
    return o;
  endfunction

  function automatic bit ready(int c);
    return adapt_en[c] && !m_quar[c] && |(sb_en[NSB*c+:NSB] & SB_BUILT);
  endfunction

  function automatic int next_sb(int c);
    for (int k = 1; k <= NSB; k++) begin
      int s = (m_rot[c] + k) % NSB;
      if (sb_en[NSB*c+s] && SB_BUILT[s]) return s;
    end
    return 0;
  endfunction

  function automatic bit entry_ok(int i);
    return i < m_flen && m_table[i][3] && int'(m_table[i][2:0]) < N_CHAIN &&
        ready(int'(m_table[i][2:0]));
  endfunction

  // SLOT END
  task automatic model_slot_end();
    bit [N_CHAIN*NSB-1:0] exp_swap = '0;
    bit [N_CHAIN*NSB-1:0] exp_back = '0;
    bit [N_CHAIN*4-1:0] exp_irq = '0;
    bit exp_commit;
    bit [3:0] o;
    bit wrap;
    int entry_chain;
    bit entry_valid;

    entry_valid = m_table[m_idx][3] && int'(m_table[m_idx][2:0]) < N_CHAIN;
    entry_chain = int'(m_table[m_idx][2:0]);
    if (m_ov) begin
      int c = m_oc;
      int sb = m_osb;
      bit trig;
      o = slot_outcome(c, sb, m_script);
      if (m_script.expect_out >= 0 && o != 4'(m_script.expect_out))
        fail($sformatf(
             "model outcome %0d differs from the directed expectation %0d", o, m_script.expect_out
             ));
      stat_out[o]++;
      trig = counted(o) && !m_quar[c] &&
          (((m_fail[c] == 15) ? 15 : m_fail[c] + 1) >= cfg_fail_limit[c]);
      if (o == O_UPDATE) m_fail[c] = 0;
      else if (counted(o)) m_fail[c] = (m_fail[c] == 15) ? 15 : m_fail[c] + 1;
      if (o == O_UPDATE) begin
        exp_swap[NSB*c+sb] = 1;
        m_upd[c][sb]++;
      end
      if (o == O_ROLLBACK) exp_back[NSB*c+sb] = 1;
      if (trig) begin
        for (int s = 0; s < NSB; s++) if (m_prov[c][s]) exp_back[NSB*c+s] = 1;
        for (int s = 0; s < NSB; s++) m_prov[c][s] = 0;
        m_quar[c] = 1;
        stat_quar = 1;
      end
      if (o == O_ROLLBACK) m_prov[c][sb] = 0;
      if (o == O_UPDATE) m_prov[c][sb] = 1;
      m_last[c] = {1'b1, 2'b00, 2'(sb), o};
      exp_irq[4*c+0] = trig;
      exp_irq[4*c+1] = o == O_UPDATE;
      exp_irq[4*c+2] = counted(o);
      exp_irq[4*c+3] = o == O_ROLLBACK;
      if (m_script.touch_after) begin
        touch_due = cyc + 50;
        touch_chain = c;
        touch_sb = sb;
      end
      if (m_script.expect_out >= 0) stat_wait[m_script.wait_case]++;
      if (o == O_NORM_FAIL && m_script.expect_out == O_NORM_FAIL) stat_r21 = 1;
      if (o == O_ORX_CLIP && m_script.expect_out == O_ORX_CLIP) stat_r25 = 1;
      if (o == O_ROLLBACK && m_script.grow) stat_grown_rb = 1;
      if (o == O_RECONFIG && m_script.reconf_last) stat_r410++;
      if (trig && m_script.reconf_other) stat_r43 = 1;
    end else begin
      stat_out[O_IDLE]++;
      if (entry_valid && !m_quar[entry_chain]) m_last[entry_chain] = {1'b1, 4'b0000, O_IDLE};
    end

    if (hw_swap !== exp_swap) fail($sformatf("swap %h, expected %h", hw_swap, exp_swap));
    if (rollback !== exp_back) fail($sformatf("rollback %h, expected %h", rollback, exp_back));
    if (irq_evt !== exp_irq) fail($sformatf("irq events %h, expected %h", irq_evt, exp_irq));

    for (int c = 0; c < N_CHAIN; c++) m_active[c] = adapt_en[c] && !m_quar[c];

    // frame boundary and commit
    wrap = m_idx + 1 >= m_flen || m_idx == FRAME_SLOTS - 1;
    exp_commit = wrap && commit_pend;
    if (commit_done !== exp_commit)
      fail($sformatf("frame commit %b, expected %b", commit_done, exp_commit));
    if (wrap) begin
      if (f_strict) begin
        for (int c = 0; c < N_CHAIN; c++) begin
          if (!f_missed[c] && f_got[c] != f_due[c])
            fail($sformatf(
                 "strict frame gave chain %0d %0d slots, programmed %0d", c, f_got[c], f_due[c]));
        end
        strict_frames_checked++;
      end
      frames++;
      if (exp_commit) begin
        m_mode = mode_sh;
        m_flen = frame_len_sh;
        m_slen = slot_len_sh;
        for (int i = 0; i < FRAME_SLOTS; i++) m_table[i] = table_sh[4*i+:4];
      end
      m_idx = 0;
      f_strict = !m_mode;
      for (int c = 0; c < N_CHAIN; c++) begin
        f_got[c] = 0;
        f_due[c] = 0;
        f_missed[c] = 0;
      end
    end else begin
      m_idx++;
    end

    // next owner
    m_ov = 0;
    if (entry_ok(m_idx)) begin
      m_ov = 1;
      m_oc = int'(m_table[m_idx][2:0]);
    end else if (m_mode) begin
      for (int k = 0; k < FRAME_SLOTS && !m_ov; k++) begin
        int i = (m_idx + k) % FRAME_SLOTS;
        if (entry_ok(i)) begin
          m_ov = 1;
          m_oc = int'(m_table[i][2:0]);
          stat_wc_moved++;
        end
      end
    end
    if (m_ov) begin
      m_osb = next_sb(m_oc);
      m_rot[m_oc] = m_osb;
    end else begin
      m_oc  = 0;
      m_osb = 0;
    end
    if (m_table[m_idx][3] && int'(m_table[m_idx][2:0]) < N_CHAIN) begin
      int c = int'(m_table[m_idx][2:0]);
      f_due[c]++;
      if (!ready(c)) f_missed[c] = 1;
    end
    m_len_cur = m_slen;
  endtask

  // SLOT START CHECKS
  task automatic check_slot_start();
    if (slot_clear !== 1'b1) fail("no slot_clear at slot start");
    if (owner_valid !== m_ov || (m_ov && (owner_chain !== 3'(m_oc) || owner_sb !== 2'(m_osb))))
      fail($sformatf(
           "owner %b/%0d/%0d, expected %b/%0d/%0d",
           owner_valid,
           owner_chain,
           owner_sb,
           m_ov,
           m_oc,
           m_osb
           ));
    if (slot_idx !== 5'(m_idx)) fail($sformatf("slot index %0d, expected %0d", slot_idx, m_idx));
    for (int c = 0; c < N_CHAIN; c++) begin
      for (int s = 0; s < NSB; s++) begin
        int k = NSB * c + s;
        if (provisional[k] !== m_prov[c][s])
          fail($sformatf("chain %0d sb %0d provisional %b", c, s, provisional[k]));
        if (res_power[48*k+:48] !== 48'(m_res[c][s]) || ref_energy[48*k+:48] !== 48'(m_en[c][s]))
          fail($sformatf("chain %0d sb %0d stored residual or energy", c, s));
      end
    end
    if (owner_valid) f_got[owner_chain]++;
  endtask

  // STATUS REGISTERS, EVERY CYCLE
  // These registers move only at a slot end or on a release, so they must
  // equal the model in every cycle, not only at slot starts.
  task automatic check_status();
    for (int c = 0; c < N_CHAIN; c++) begin
      if (last_outcome[9*c+:9] !== m_last[c])
        fail($sformatf("chain %0d LAST_OUTCOME %h, expected %h", c, last_outcome[9*c+:9], m_last[c]
             ));
      if (fail_cnt[4*c+:4] !== 4'(m_fail[c]))
        fail($sformatf("chain %0d FAIL_CNT %0d, expected %0d", c, fail_cnt[4*c+:4], m_fail[c]));
      if (quarantined[c] !== m_quar[c])
        fail($sformatf("chain %0d quarantine %b", c, quarantined[c]));
      if (adapt_active[c] !== m_active[c])
        fail($sformatf("chain %0d ADAPT_ACTIVE %b", c, adapt_active[c]));
      for (int s = 0; s < NSB; s++) begin
        int k = NSB * c + s;
        if (update_cnt[32*k+:32] !== m_upd[c][s])
          fail($sformatf(
               "chain %0d sb %0d UPDATE_CNT %0d, expected %0d",
               c,
               s,
               update_cnt[32*k+:32],
               m_upd[c][s]
               ));
      end
    end
  endtask

  // STAND-IN UNITS AND STIMULUS
  task automatic drive();
    if (pend_drop) commit_pend = 1'b0;
    pend_drop = 1'b0;
    obs_edge  = ~obs_edge;
    for (int c = 0; c < N_CHAIN; c++) beat[c] = chance(90);
    if (m_ov && m_cnt >= 1 && m_cnt <= WD_WAIT_CYC + 1) drive_wait();
    cap_done = cyc == cap_due;
    al_done = cyc == al_due;
    ca_done = cyc == ca_due;
    sv_done = cyc == sv_due;
    cap_outcome = cap_done ? m_script.cap_out : 4'(rnd());
    al_outcome = al_done ? m_script.al_out : 4'(rnd());
    al_energy = al_done ? (m_script.al_low ? rnd48(16 + 9) : (rnd48(40) | 48'h80_0000_0000)) :
        rnd48(48);
    ca_outcome = ca_done ? O_UPDATE : 4'(rnd());
    ca_res = ca_done ? 48'(m_script.res) : rnd48(48);
    ca_energy = ca_done ? 48'(m_script.en) : rnd48(48);
    sv_outcome = sv_done ? m_script.sv_out : 4'(rnd());
    if (lost_ep && !m_ov && m_cnt == 20 && chance(5)) lost_due = cyc;
    orx_lost = lost_hold || cyc == lost_due;
    reconfig = '0;
    sw_touch = '0;
    quar_release = '0;
    if (cyc == reconf_due) reconfig[2*m_oc+m_osb/2] = 1'b1;
    if (m_ov && m_script.reconf_last && m_cnt == m_len_cur - 1) reconfig[2*m_oc+m_osb/2] = 1'b1;
    if (m_ov && m_script.reconf_other && m_cnt == m_len_cur - 10) reconfig[2*m_oc+1-m_osb/2] = 1'b1;
    if (cyc == touch_due) sw_touch[NSB*touch_chain+touch_sb] = 1'b1;
    if (release_req >= 0 && m_cnt != m_len_cur - 1) begin
      quar_release[release_req] = 1'b1;
      release_req = -1;
    end
  endtask

  task automatic drive_wait();
    bit limit = m_cnt == WD_WAIT_CYC + 1;
    case (m_script.wait_case)
      W_STOP_FLOW: begin
        obs_edge   = limit;
        beat[m_oc] = 1'b1;
      end
      W_STOP_STALL: begin
        obs_edge   = limit;
        beat[m_oc] = limit;
      end
      W_STALL: begin
        obs_edge   = m_cnt % 2 == 0;
        beat[m_oc] = 1'b0;
      end
      W_ONE_BEAT: begin
        obs_edge   = m_cnt % 2 == 0;
        beat[m_oc] = m_cnt == 1;
      end
      W_LATE_BEAT: begin
        obs_edge   = m_cnt % 2 != WD_WAIT_CYC % 2;
        beat[m_oc] = m_cnt >= WD_WAIT_CYC;
      end
      default: ;
    endcase
  endtask

  // random events on chains that do not own the slot
  task automatic random_events(int ep);
    int c = rnd_range(0, N_CHAIN - 1);
    bit owner_now = m_ov && c == m_oc;
    bit last_cycle = m_cnt == m_len_cur - 1;
    if (ep > 1) return;
    if (!owner_now && chance(1) && chance(20)) begin
      int p = rnd_range(0, 1);
      reconfig[2*c+p] = 1'b1;
    end
    if (!owner_now && chance(1) && chance(20)) sw_touch[NSB*c+rnd_range(0, NSB-1)] = 1'b1;
    if (m_quar[c] && !last_cycle && chance(1) && chance(10)) quar_release[c] = 1'b1;
    if (chance(1) && chance(10)) adapt_en[c] = ~adapt_en[c];
    if (chance(1) && chance(10)) sb_en[NSB*c+:NSB] = 4'(rnd_range(0, 15));
  endtask

  // model effect of wipes and releases seen in this cycle
  task automatic model_events();
    for (int c = 0; c < N_CHAIN; c++) begin
      for (int s = 0; s < NSB; s++) begin
        if (sw_touch[NSB*c+s] || reconfig[2*c+s/2]) begin
          m_prov[c][s] = 0;
          m_res[c][s]  = 0;
          m_en[c][s]   = 0;
        end
      end
      if (quar_release[c]) begin
        m_quar[c] = 0;
        m_fail[c] = 0;
        stat_release = 1;
      end
    end
  endtask

  // reaction to the scheduler's outputs in this cycle
  task automatic stand_in();
    // The check must clear the provisional flag before the solver may write.
    if ((sv_start || hw_wr_en) && owner_valid && provisional[NSB*owner_chain+owner_sb])
      fail("solver start or write enable while the owner sub-band is still provisional");
    if (orx_retune && !retune_q && !(obs_edge && beat[owner_chain]))
      fail("retune does not start on an owner beat at a clk_obs edge");
    retune_q = orx_retune;
    if (cap_start) begin
      if (!owner_valid || ph != 0) fail("capture start out of order");
      if (orx_chain !== owner_chain || orx_tune !== cfg_tune[owner_chain][owner_sb] ||
          orx_settle !== cfg_settle[owner_chain])
        fail("ORx settings do not name the owner");
      ph = 1;
      if (m_script.lost) lost_due = cyc + 3;
      else if (!m_script.cap_hang) cap_due = cyc + m_script.cap_d;
    end
    if (al_start) begin
      if (ph != 1) fail("alignment start out of order");
      ph = 2;
      if (m_script.reconf) reconf_due = cyc + 2;
      else if (!m_script.al_hang) al_due = cyc + m_script.al_d;
    end
    if (ca_start) begin
      if (ph != 2) fail("correlation start out of order");
      ph = 3;
      if (!m_script.ca_hang) ca_due = cyc + m_script.ca_d;
    end
    if (sv_start) begin
      if (ph != 3) fail("solver start out of order");
      ph = 4;
      if (!m_script.sv_hang) sv_due = cyc + m_script.sv_d;
    end
  endtask

  task automatic new_slot_script();
    cap_due = -1;
    al_due = -1;
    ca_due = -1;
    sv_due = -1;
    lost_due = -1;
    reconf_due = -1;
    ph = 0;
    w_edge = 0;
    w_hit = 0;
    m_script = clean_script();
    if (m_ov) begin
      m_script = draw_script(m_oc);
      shape_residual(m_oc, m_osb, m_script);
      if (lost_carry) begin
        m_script.lost = 1;
        stat_lost_carry++;
      end else if (orx_lost) begin
        stat_lost_held++;
      end
    end
  endtask

  // EPISODES
  task automatic set_frame(bit mode, int flen, int slen, bit [3:0] entries[FRAME_SLOTS]);
    mode_sh = mode;
    frame_len_sh = 6'(flen);
    slot_len_sh = 17'(slen);
    for (int i = 0; i < FRAME_SLOTS; i++) table_sh[4*i+:4] = entries[i];
    commit_pend = 1'b1;
  endtask

  task automatic random_frame(bit mode);
    bit [3:0] e[FRAME_SLOTS];
    int lens[3] = '{300, 340, 400};
    for (int i = 0; i < FRAME_SLOTS; i++) e[i] = {chance(85), 3'(rnd_range(0, 7))};
    set_frame(mode, rnd_range(1, FRAME_SLOTS), lens[rnd_range(0, 2)], e);
  endtask

  task automatic run_cycle(int ep, bit random_commits, bit random_mode);
    @(negedge clk);
    cyc++;
    drive();
    random_events(ep);
    if (commit_pend === 1'b0 && random_commits && chance(1) && chance(30))
      random_frame(random_mode);
    #1;
    check_status();
    if (m_cnt == 0) begin
      check_slot_start();
      new_slot_script();
      slots++;
      last_clear = cyc;
    end else if (slot_clear !== 1'b0) begin
      fail("slot_clear inside a slot");
    end
    if (m_ov && m_cnt >= 1 && m_cnt <= WD_WAIT_CYC && !w_hit) begin
      w_edge = w_edge | obs_edge;
      w_hit  = obs_edge && beat[m_oc];
    end
    stand_in();

    // The front clears its lost flag in a clear cycle unless the observation
    // side is still closed, so the flag of a reset reaches the next clear cycle.
    lost_hold = m_cnt == 0 ? lost_carry : orx_lost;
    if (m_cnt == 0) lost_carry = 0;
    if (lost_ep && orx_lost && !m_ov && m_cnt != 0) stat_lost_idle = 1;
    if (lost_ep && m_cnt == m_len_cur - 1 && chance(3)) lost_carry = 1;

    if (m_cnt == m_len_cur - 1) begin
      model_slot_end();
      m_cnt = 0;
    end else begin
      if (|hw_swap || |rollback) fail("flip request outside a slot end");
      if (|irq_evt) fail("interrupt event outside a slot end");
      if (commit_done) fail("frame commit outside a frame boundary");
      m_cnt++;
    end
    // wipes and releases of this cycle act at the clock edge that ends it
    model_events();
    // the register file drops its pending flag in the cycle after the commit
    pend_drop = commit_done;
    if (cyc > RUN_LIMIT) $fatal(1, "FAIL cycle watchdog: run longer than %0d cycles", RUN_LIMIT);
    if (cyc - last_clear > WATCHDOG_CYCLES)
      $fatal(1, "FAIL cycle watchdog: no slot start for %0d cycles", WATCHDOG_CYCLES);
  endtask

  task automatic run_slots(int n, int ep, bit random_commits, bit random_mode);
    int target = slots + n;
    while (slots < target) run_cycle(ep, random_commits, random_mode);
  endtask

  function automatic script_t dscript(bit [3:0] expect_out);
    script_t s = clean_script();
    s.expect_out = int'(expect_out);
    return s;
  endfunction

  initial begin
    bit [3:0] e[FRAME_SLOTS];
    script_t s;
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'(seed) * 32'h9e3779b9 + 32'd7;
    errors = 0;
    slots = 0;
    frames = 0;
    cyc = 0;
    obs_edge = 0;
    commit_pend = 0;
    mode_sh = 0;
    frame_len_sh = 6'(FRAME_SLOTS);
    slot_len_sh = 17'(SLOT_RESET);
    table_sh = '0;
    adapt_en = '1;
    sb_en = '1;
    touch_due = -1;
    for (int c = 0; c < N_CHAIN; c++) begin
      cfg_fail_limit[c] = 4'd4;
      cfg_min_energy[c] = 32'd1000;
      cfg_margin[c] = 16'(rnd_range(0, 16'h2000));
      cfg_settle[c] = 16'(100 + c);
      for (int sb = 0; sb < NSB; sb++) cfg_tune[c][sb] = 16'(16'h1000 * c + sb + 1);
      profile[c] = P_MIXED;
      m_quar[c] = 0;
      m_fail[c] = 0;
      m_rot[c] = 3;
      m_active[c] = 0;
      m_last[c] = '0;
      f_got[c] = 0;
      f_due[c] = 0;
      f_missed[c] = 0;
      for (int sb = 0; sb < NSB; sb++) begin
        m_prov[c][sb] = 0;
        m_res[c][sb]  = 0;
        m_en[c][sb]   = 0;
        m_upd[c][sb]  = 0;
      end
    end
    for (int i = 0; i < FRAME_SLOTS; i++) m_table[i] = '0;
    m_mode = 0;
    m_flen = FRAME_SLOTS;
    m_slen = SLOT_RESET;
    m_len_cur = SLOT_RESET;
    m_idx = 0;
    m_cnt = 0;
    m_ov = 0;
    f_strict = 1;
    pack_cfg();
    drive();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    last_clear = 0;
    // the first cycle out of reset is cycle 0 of the first slot
    cyc = -1;

    // strict mode, random tables and events
    $display("episode: strict mode, random, cycle %0d", cyc);
    random_frame(0);
    lost_ep = 1;
    run_slots(40 * FRAME_SLOTS, 0, 1, 0);

    // work-conserving mode
    $display("episode: work-conserving mode, random, cycle %0d", cyc);
    random_frame(1);
    run_slots(40 * FRAME_SLOTS, 1, 1, 1);
    lost_ep = 0;
    if (stat_lost_held == 0 || stat_lost_carry == 0 || !stat_lost_idle)
      fail($sformatf(
           "observation resets not covered: %0d slots after a held flag, %0d still closed, idle %0d",
           stat_lost_held,
           stat_lost_carry,
           stat_lost_idle
           ));

    // directed rollback, R2-1 and R2-5 on chain 0, L3 only
    $display("episode: directed rollback cases, cycle %0d", cyc);
    for (int i = 0; i < FRAME_SLOTS; i++) e[i] = {1'b1, 3'(i % 2)};
    set_frame(0, 4, 300, e);
    adapt_en = '0;
    adapt_en[0] = 1'b1;
    adapt_en[1] = 1'b1;
    sb_en = '1;
    sb_en[NSB*0+:NSB] = 4'b0001;
    profile[0] = P_GOOD;
    profile[1] = P_GOOD;
    while (commit_pend) run_cycle(2, 0, 0);
    for (int c = 0; c < 2; c++) begin
      if (m_quar[c]) begin
        release_req = c;
        run_cycle(2, 0, 0);
        run_cycle(2, 0, 0);
      end
    end
    // start chain 0 from a clean L3 baseline, touched in a slot of chain 1
    begin
      int guard_slots;
      guard_slots = slots + 4 * FRAME_SLOTS;
      while (!(m_ov && m_oc == 1 && m_cnt == 10) && slots < guard_slots) run_cycle(2, 0, 0);
      if (slots >= guard_slots) fail("chain 1 got no slot in the directed frame");
    end
    touch_due = cyc + 1;
    touch_chain = 0;
    touch_sb = 0;
    run_cycle(2, 0, 0);
    directed.push_back(dscript(O_UPDATE));  // baseline and first update
    s = dscript(O_ROLLBACK);
    s.grow = 1;
    directed.push_back(s);  // grown residual rolls back
    directed.push_back(dscript(O_UPDATE));
    s = dscript(O_NORM_FAIL);
    s.shrink = 1;
    s.sv_out = O_NORM_FAIL;
    directed.push_back(s);  // R2-1, check passes, no flip afterwards
    s = dscript(O_UPDATE);
    s.touch_after = 1;
    directed.push_back(s);
    s = dscript(O_ORX_CLIP);
    s.cap_out = O_ORX_CLIP;
    directed.push_back(s);  // R2-5, touched sub-band cannot roll back
    directed.push_back(dscript(O_UPDATE));
    s = dscript(O_ROLLBACK);
    s.cap_out = O_ORX_CLIP;
    directed.push_back(s);  // clip in a check slot rolls back
    directed.push_back(dscript(O_UPDATE));
    s = dscript(O_LOW_SIGNAL);
    s.al_low = 1;
    directed.push_back(s);  // check stays pending
    s = dscript(O_UPDATE);
    s.shrink = 1;
    directed.push_back(s);
    s = dscript(O_RECONFIG);
    s.reconf_last = 1;
    s.shrink = 1;
    directed.push_back(s);  // R4-10, solve done, pair reconfigured in the last cycle
    directed.push_back(dscript(O_UPDATE));
    s = dscript(O_RECONFIG);
    s.reconf_last = 1;
    s.shrink = 1;
    s.sv_out = O_NORM_FAIL;
    directed.push_back(s);  // R4-10, a counted outcome decided earlier is replaced
    directed.push_back(dscript(O_UPDATE));
    run_slots(3 * FRAME_SLOTS, 2, 0, 0);
    begin
      int guard_slots;
      guard_slots = slots + 8 * FRAME_SLOTS;
      while (directed.size() > 0 && slots < guard_slots) run_slots(1, 2, 0, 0);
      if (directed.size() > 0) fail("chain 0 did not run every directed slot");
    end
    run_slots(4, 2, 0, 0);
    if (!stat_r21 || !stat_r25 || !stat_grown_rb || stat_r410 != 2)
      fail("a directed case did not run");

    // R4-3: the fifth-order pair is reconfigured late in a failing L3 check
    // slot that quarantines chain 0, so the quarantine flips back L3 only
    $display("episode: reconfiguration before a quarantine, cycle %0d", cyc);
    sb_en[NSB*0+:NSB] = 4'b0101;
    cfg_fail_limit[0] = 4'd1;
    pack_cfg();
    s = dscript(O_UPDATE);
    s.shrink = 1;
    directed.push_back(s);  // L5
    s = dscript(O_ROLLBACK);
    s.cap_out = O_ORX_CLIP;
    s.reconf_other = 1;
    directed.push_back(s);  // L3 check slot
    begin
      int guard_slots;
      guard_slots = slots + 8 * FRAME_SLOTS;
      while (directed.size() > 0 && slots < guard_slots) run_slots(1, 2, 0, 0);
      if (directed.size() > 0) fail("chain 0 did not run the reconfiguration case");
    end
    run_slots(1, 2, 0, 0);
    if (!stat_r43 || !m_quar[0]) fail("the reconfiguration case did not quarantine chain 0");
    cfg_fail_limit[0] = 4'd4;
    pack_cfg();
    release_req = 0;
    run_slots(2, 2, 0, 0);

    // R4-11 and R5-5: a retune wait that reaches its limit, chain 0 on L3
    // from a wiped baseline, so that only the last case meets a pending check
    $display("episode: retune wait limit, cycle %0d", cyc);
    sb_en[NSB*0+:NSB] = 4'b0001;
    begin
      int guard_slots;
      guard_slots = slots + 4 * FRAME_SLOTS;
      while (!(m_ov && m_oc == 1 && m_cnt == 10) && slots < guard_slots) run_cycle(2, 0, 0);
      if (slots >= guard_slots) fail("chain 1 got no slot before the retune wait cases");
    end
    touch_due = cyc + 1;
    touch_chain = 0;
    touch_sb = 0;
    run_cycle(2, 0, 0);
    s = dscript(O_ORX_TIMEOUT);
    s.wait_case = W_STOP_FLOW;
    directed.push_back(s);
    s = dscript(O_ORX_TIMEOUT);
    s.wait_case = W_STOP_STALL;
    directed.push_back(s);
    s = dscript(O_STREAM_GAP);
    s.wait_case = W_STALL;
    directed.push_back(s);
    s = dscript(O_STREAM_GAP);
    s.wait_case = W_ONE_BEAT;
    directed.push_back(s);
    s = dscript(O_STREAM_GAP);
    s.wait_case = W_LATE_BEAT;
    directed.push_back(s);
    directed.push_back(dscript(O_UPDATE));
    s = dscript(O_ROLLBACK);
    s.wait_case = W_STOP_FLOW;
    directed.push_back(s);  // counted outcome in a check slot
    begin
      int guard_slots;
      guard_slots = slots + 8 * FRAME_SLOTS;
      while (directed.size() > 0 && slots < guard_slots) run_slots(1, 2, 0, 0);
      if (directed.size() > 0) fail("chain 0 did not run every retune wait case");
    end
    run_slots(1, 2, 0, 0);
    for (int w = W_STOP_FLOW; w < W_CASES; w++)
    if (stat_wait[w] == 0) fail($sformatf("retune wait case %0d did not run", w));
    if (m_fail[0] != 1)
      fail($sformatf("chain 0 fail count %0d after the wait cases, expected 1", m_fail[0]));
    sb_en = '1;

    // quarantine of one chain at its limit, then release
    $display("episode: quarantine and release, cycle %0d", cyc);
    for (int i = 0; i < FRAME_SLOTS; i++) e[i] = {1'b1, 3'(i % N_CHAIN)};
    set_frame(0, FRAME_SLOTS, 300, e);
    adapt_en = '1;
    sb_en = '1;
    for (int c = 0; c < N_CHAIN; c++) profile[c] = P_MIXED;
    profile[2] = P_BAD;
    cfg_fail_limit[2] = 4'd3;
    pack_cfg();
    run_slots(4 * FRAME_SLOTS, 3, 0, 0);
    if (!m_quar[2]) fail("chain 2 was not quarantined");
    profile[2]  = P_GOOD;
    release_req = 2;
    run_slots(2 * FRAME_SLOTS, 3, 0, 0);
    if (m_quar[2] || !stat_release) fail("chain 2 was not released");

    // every chain quarantined, the frame keeps running
    $display("episode: every chain quarantined, cycle %0d", cyc);
    for (int c = 0; c < N_CHAIN; c++) begin
      profile[c] = P_BAD;
      cfg_fail_limit[c] = 4'd2;
    end
    pack_cfg();
    run_slots(4 * FRAME_SLOTS, 4, 0, 0);
    for (int c = 0; c < N_CHAIN; c++)
    if (!m_quar[c]) fail($sformatf("chain %0d not quarantined", c));
    begin
      int frames_before;
      frames_before = frames;
      run_slots(2 * FRAME_SLOTS, 4, 0, 0);
      if (frames < frames_before + 2) fail("frame stopped with every chain quarantined");
      idle_frames_all_quar = frames - frames_before;
    end

    $display("observation resets: %0d slots after a held flag, %0d still closed", stat_lost_held,
             stat_lost_carry);
    $display("slots %0d frames %0d strict frames counted %0d, moved in work-conserving mode %0d",
             slots, frames, strict_frames_checked, stat_wc_moved);
    for (int o = 0; o < 14; o++) $display("  outcome %0d: %0d slots", o, stat_out[o]);
    $display("  idle frames with every chain quarantined: %0d", idle_frames_all_quar);
    for (int w = W_STOP_FLOW; w < W_CASES; w++)
    $display("  directed retune wait case %0d: %0d slots", w, stat_wait[w]);
    if (errors != 0) $fatal(1, "FAIL tb_sched, %0d errors", errors);
    $display("PASS tb_sched");
    $finish;
  end
endmodule
