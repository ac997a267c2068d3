`timescale 1ps / 1ps

module fuj_tb_top #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 32,
    parameter integer CFR_EN = 0,
    parameter integer FIFTH_EN = 1,
    parameter integer FARROW_EN = 1
);
  import fuj_tb_pkg::*;

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  // Forward latency of each build, checked against the header below
  localparam integer LAT = (CFR_EN != 0) ? 80 : 44;
  localparam integer PEAK_RUN = 32;  // beats with a peak in one train
  localparam integer CARRIER_MAX = 65536;
  localparam integer HIST = 8192;  // freeze history per chain, cycles
  localparam integer QUIET_PRE = 8;  // cycles without counter events before a counter read
  localparam integer QUIET_MARGIN = 4;  // events allowed up to this many cycles before setup
  localparam integer SYNC_BEATS = 64;
  localparam integer LONG_GAP_COVER = 2000;
  localparam integer APB_HANG = 1000;
  localparam integer N_COVER = 24;

  fuj_tb_harness #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FARROW_EN)
  ) tb ();

  // The observation stream is driven by this bench, idle until reset ends
  initial begin
    tb.s_axis_orx_tvalid = 1'b0;
    tb.s_axis_orx_tdata  = '0;
    tb.s_axis_orx_tuser  = '0;
  end

  // TEST SETTINGS
  string       out_dir = ".";
  int unsigned seed = 1;
  longint      cycles_min = 30000;
  longint      watchdog = 0;
  int          amp = 16384;  // peak magnitude in LSB, 16384 is -6 dBFS
  int          full_scale = 0;
  int          bp_level = 1;  // 0 always ready, 1 mixed, 2 heavy
  int          gap_level = 1;  // 0 continuous, 1 mixed, 2 heavy
  int          long_gap_len = 3000;
  int          rst_dp_count = 0;
  int          rst_obs_count = 0;
  int          cnt_read_every = 0;
  int          replay_setup = 1;
  int          orx_ready_required = 0;
  int          latency_all = 0;  // every valid beat must be measured
  int          peak_train = 0;  // period in beats of a train of peaks, 0 for none
  int          adv_check = 0;  // latency counted in advancing cycles, and the drain rule
  string       carrier_file = "";
  string       require_list = "";
  bit          cfg_ready = 1'b0;

  // BENCH STATE
  typedef struct {
    longint t;
    longint ftot;
    longint adv;  // cycles with s_axis_tready high before the entry cycle
    bit after_gap;
  } beat_t;

  longint cyc = 0;
  int errors = 0;
  string cover_name[N_COVER];
  longint cover_count[N_COVER];

  fuj_tb_rng rng_in[N_CHAIN];
  fuj_tb_rng rng_out[N_CHAIN];
  fuj_tb_rng rng_data[N_CHAIN];
  fuj_tb_rng rng_ctl;
  fuj_tb_rng rng_apb;
  fuj_tb_rng rng_obs;

  // input data sources
  logic [31:0] carrier[CARRIER_MAX];
  int carrier_len = 0;
  longint gen_beats[N_CHAIN];
  bit train_valid[N_CHAIN];

  int fd_in[N_CHAIN];
  int fd_out[N_CHAIN];
  int fd_apb;
  int fd_rst;

  // reset bookkeeping, written on clk_dp falling edges only
  longint dp_rise_cyc = -10;
  longint dp_fall_cyc = 0;
  int dp_reset_count = 0;
  longint obs_rise_cyc = -10;
  int obs_reset_count = 0;
  bit resets_done = 1'b0;
  longint first_ready_wait_max = 0;

  // per-chain stream bookkeeping
  beat_t exp_q[N_CHAIN][$];
  longint ftot[N_CHAIN];
  longint ftot_hist[N_CHAIN][HIST];
  bit head_shown[N_CHAIN];
  longint last_hs[N_CHAIN];
  bit stall_prev[N_CHAIN];
  logic [63:0] stall_data[N_CHAIN];
  bit in_stall_prev[N_CHAIN];
  logic [63:0] in_stall_data[N_CHAIN];
  bit frozen_prev[N_CHAIN];
  longint entered[N_CHAIN];
  longint valid_in[N_CHAIN];
  longint out_cnt[N_CHAIN];
  longint idle_run[N_CHAIN];
  longint burst_run[N_CHAIN];
  longint stall_run[N_CHAIN];
  longint last_valid_cyc[N_CHAIN];
  longint my_idle[N_CHAIN];
  longint my_stall[N_CHAIN];
  longint last_idle_ev[N_CHAIN];
  longint last_stall_ev[N_CHAIN];
  longint lat_n[N_CHAIN];
  longint lat_min[N_CHAIN];
  longint lat_max[N_CHAIN];
  longint lat_obstructed[N_CHAIN];
  longint adv_cnt[N_CHAIN];
  longint adv_checked[N_CHAIN];
  bit drain_hold[N_CHAIN];
  longint single_stalls[N_CHAIN];
  longint held_cycles[N_CHAIN];
  bit first_offer[N_CHAIN];
  bit first_offer_pending[N_CHAIN];
  int first_offer_kind[N_CHAIN];
  longint first_offer_cyc[N_CHAIN];

  // traffic pattern state
  int in_mode[N_CHAIN];
  int in_left[N_CHAIN];
  int in_prob[N_CHAIN];
  longint long_gap_at[N_CHAIN];
  int long_gap_left[N_CHAIN];
  bit long_gap_done[N_CHAIN];
  int out_mode[N_CHAIN];
  int out_left[N_CHAIN];
  int out_prob[N_CHAIN];
  bit drain = 1'b0;
  bit quiet_req = 1'b0;

  // APB driver state
  fuj_tb_op_t script[$];
  fuj_tb_op_t inj_q[$];
  int setup_end = 0;
  longint setup_done_cyc = -1;
  bit script_done = 1'b0;
  bit apb_tight = 1'b0;
  bit [N_CHAIN-1:0] out_hold = '0;  // m_axis_tready held low by the script
  bit apb_pause = 1'b0;
  bit apb_busy = 1'b0;
  longint apb_setup_cyc = 0;
  longint apb_access_start = -1;
  longint apb_accesses = 0;
  longint apb_errors_seen = 0;
  longint cnt_checks = 0;

  // observation port
  longint obs_cyc = 0;
  int obs_since_rise = 0;
  int obs_dp_low_edges = 0;
  longint orx_ready_cycles = 0;
  longint orx_not_ready_cycles = 0;
  longint orx_handshakes = 0;
  longint orx_offered_cycles = 0;
  bit orx_first_offer = 1'b0;
  bit orx_stall_prev = 1'b0;
  logic [36:0] orx_stall_data;
  logic [4:0] orx_tag = '0;

  // ERRORS AND COVER POINTS
  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors == 40) $display("ERROR further errors are counted but not printed");
  endfunction

  function automatic int cover_index(string name);
    for (int i = 0; i < N_COVER; i++) if (cover_name[i] == name) return i;
    $display("ERROR bench: unknown cover point %s", name);
    errors++;
    return -1;
  endfunction

  function automatic void cover_hit(string name);
    int i;
    i = cover_index(name);
    if (i >= 0) cover_count[i]++;
  endfunction

  initial begin
    cover_name[0]  = "swap_under_traffic";
    cover_name[1]  = "commit_under_traffic";
    cover_name[2]  = "long_gap";
    cover_name[3]  = "gap_latency";
    cover_name[4]  = "burst_64";
    cover_name[5]  = "stall_longer_than_pipeline";
    cover_name[6]  = "pipeline_freeze";
    cover_name[7]  = "full_scale_input";
    cover_name[8]  = "dp_reset_inflight";
    cover_name[9]  = "obs_reset_inflight";
    cover_name[10] = "apb_wait_through_dp_reset";
    cover_name[11] = "apb_first_cycle_dp";
    cover_name[12] = "beat_first_cycle_dp";
    cover_name[13] = "apb_during_obs_reset";
    cover_name[14] = "apb_first_cycle_obs";
    cover_name[15] = "beat_first_cycle_obs";
    cover_name[16] = "orx_first_cycle_obs";
    cover_name[17] = "idle_cnt_checked";
    cover_name[18] = "stall_cnt_checked";
    cover_name[19] = "counter_clear";
    cover_name[20] = "pslverr";
    cover_name[21] = "peak_train";
    cover_name[22] = "single_stall";
    cover_name[23] = "drain_after_stall";
    for (int i = 0; i < N_COVER; i++) cover_count[i] = 0;
  end

  // SETTINGS AND LOG FILES
  initial begin
    int tmp;
    void'($value$plusargs("DIR=%s", out_dir));
    void'($value$plusargs("SEED=%d", seed));
    if ($value$plusargs("CYCLES=%d", tmp)) cycles_min = tmp;
    if ($value$plusargs("WATCHDOG=%d", tmp)) watchdog = tmp;
    void'($value$plusargs("AMP=%d", amp));
    void'($value$plusargs("FULL_SCALE=%d", full_scale));
    void'($value$plusargs("BP=%d", bp_level));
    void'($value$plusargs("GAPS=%d", gap_level));
    void'($value$plusargs("LONG_GAP=%d", long_gap_len));
    void'($value$plusargs("RST_DP=%d", rst_dp_count));
    void'($value$plusargs("RST_OBS=%d", rst_obs_count));
    void'($value$plusargs("CNT_READ_EVERY=%d", cnt_read_every));
    void'($value$plusargs("REPLAY_SETUP=%d", replay_setup));
    void'($value$plusargs("ORX_READY_REQUIRED=%d", orx_ready_required));
    void'($value$plusargs("LATENCY_ALL=%d", latency_all));
    void'($value$plusargs("REQUIRE=%s", require_list));
    void'($value$plusargs("PEAK_TRAIN=%d", peak_train));
    void'($value$plusargs("CARRIER=%s", carrier_file));
    void'($value$plusargs("ADV_CHECK=%d", adv_check));
    if (watchdog == 0) watchdog = 4 * cycles_min + 200000;
    if (LAT != FUJ_LAT_CORE + ((CFR_EN != 0) ? FUJ_LAT_CFR : 0))
      $fatal(
          1,
          "header latency %0d differs from the specified %0d",
          FUJ_LAT_CORE + ((CFR_EN != 0) ? FUJ_LAT_CFR : 0),
          LAT
      );
    if (peak_train != 0 && peak_train <= PEAK_RUN)
      $fatal(1, "PEAK_TRAIN must be longer than %0d beats", PEAK_RUN);
    if (carrier_file != "") load_carrier();

    for (int c = 0; c < N_CHAIN; c++) begin
      rng_in[c]   = new(seed, 64'(100 + c));
      rng_out[c]  = new(seed, 64'(200 + c));
      rng_data[c] = new(seed, 64'(300 + c));
    end
    rng_ctl = new(seed, 64'd1);
    rng_apb = new(seed, 64'd2);
    rng_obs = new(seed, 64'd3);

    for (int c = 0; c < N_CHAIN; c++) begin
      fd_in[c]  = $fopen($sformatf("%s/in%0d.log", out_dir, c), "w");
      fd_out[c] = $fopen($sformatf("%s/out%0d.log", out_dir, c), "w");
      if (fd_in[c] == 0 || fd_out[c] == 0) $fatal(1, "cannot open stream logs in %s", out_dir);
      ftot[c] = 0;
      head_shown[c] = 0;
      last_hs[c] = -1000000;
      stall_prev[c] = 0;
      in_stall_prev[c] = 0;
      frozen_prev[c] = 0;
      entered[c] = 0;
      valid_in[c] = 0;
      out_cnt[c] = 0;
      idle_run[c] = 0;
      burst_run[c] = 0;
      stall_run[c] = 0;
      last_valid_cyc[c] = -1000000;
      my_idle[c] = 0;
      my_stall[c] = 0;
      last_idle_ev[c] = -1000000;
      last_stall_ev[c] = -1000000;
      lat_n[c] = 0;
      lat_min[c] = 1 << 40;
      lat_max[c] = 0;
      lat_obstructed[c] = 0;
      adv_cnt[c] = 0;
      adv_checked[c] = 0;
      drain_hold[c] = 0;
      single_stalls[c] = 0;
      held_cycles[c] = 0;
      first_offer[c] = 1;
      first_offer_pending[c] = 0;
      first_offer_kind[c] = 0;
      first_offer_cyc[c] = 0;
      in_mode[c] = 0;
      in_left[c] = 0;
      in_prob[c] = 50;
      out_mode[c] = 0;
      out_left[c] = 0;
      out_prob[c] = 75;
      long_gap_left[c] = 0;
      long_gap_done[c] = (long_gap_len <= 0);
      long_gap_at[c] = longint'(cycles_min / 5) + rng_ctl.range(0, int'(cycles_min / 2));
      gen_beats[c] = 0;
      train_valid[c] = 1;
    end
    fd_apb = $fopen($sformatf("%s/apb.log", out_dir), "w");
    fd_rst = $fopen($sformatf("%s/rst.log", out_dir), "w");
    if (fd_apb == 0 || fd_rst == 0) $fatal(1, "cannot open logs in %s", out_dir);

    $display("TB settings: N_CHAIN=%0d CFR_EN=%0d FIFTH_EN=%0d FARROW_EN=%0d L=%0d seed=%0d",
             N_CHAIN, CFR_EN, FIFTH_EN, FARROW_EN, LAT, seed);
    $display(
        "TB settings: cycles=%0d amp=%0d full_scale=%0d bp=%0d gaps=%0d long_gap=%0d rst_dp=%0d rst_obs=%0d cnt_read_every=%0d",
        cycles_min, amp, full_scale, bp_level, gap_level, long_gap_len, rst_dp_count,
        rst_obs_count, cnt_read_every);
    cfg_ready = 1'b1;
  end

  always @(posedge tb.clk_dp) cyc <= cyc + 1;

  // TRAFFIC PATTERNS
  function automatic bit next_valid(int c);
    int pick;
    if (long_gap_left[c] > 0) begin
      long_gap_left[c]--;
      return 1'b0;
    end
    if (!long_gap_done[c] && cyc >= long_gap_at[c]) begin
      long_gap_done[c] = 1'b1;
      long_gap_left[c] = long_gap_len - 1;
      return 1'b0;
    end
    if (gap_level == 0) return 1'b1;
    if (in_left[c] <= 0) begin
      pick = rng_in[c].range(0, 99);
      if (gap_level >= 2) pick = pick / 2 + 50;
      if (pick < 40) begin
        in_mode[c] = 0;
        in_left[c] = rng_in[c].range(8, 400);
      end else if (pick < 75) begin
        in_mode[c] = 1;
        in_left[c] = rng_in[c].range(32, 600);
        pick = rng_in[c].below(4);
        case (pick)
          0: in_prob[c] = 30;
          1: in_prob[c] = 50;
          2: in_prob[c] = 75;
          default: in_prob[c] = 90;
        endcase
      end else begin
        in_mode[c] = 2;
        if (rng_in[c].chance(85)) in_left[c] = rng_in[c].range(1, 40);
        else in_left[c] = rng_in[c].range(100, 1500);
      end
    end
    in_left[c]--;
    case (in_mode[c])
      0: return 1'b1;
      1: return rng_in[c].chance(in_prob[c]);
      default: return 1'b0;
    endcase
  endfunction

  // Level 3 keeps the output ready and drops it for one cycle now and then,
  // with a few short and long stalls among them.
  function automatic bit next_isolated_stall(int c);
    int pick;
    if (out_left[c] > 0) begin
      out_left[c]--;
      return out_mode[c] == 0;
    end
    if (out_mode[c] != 0) begin
      out_mode[c] = 0;
      out_left[c] = rng_out[c].range(20, 400) - 1;
      return 1'b1;
    end
    out_mode[c] = 2;
    pick = rng_out[c].range(0, 99);
    if (pick < 80) out_left[c] = 0;
    else if (pick < 95) out_left[c] = rng_out[c].range(1, 3);
    else out_left[c] = rng_out[c].range(LAT + 8, 2 * LAT);
    return 1'b0;
  endfunction

  function automatic bit next_ready(int c);
    int pick;
    if (bp_level == 0) return 1'b1;
    if (bp_level == 3) return next_isolated_stall(c);
    if (out_left[c] <= 0) begin
      pick = rng_out[c].range(0, 99);
      if (bp_level >= 2) pick = pick / 2 + 50;
      if (pick < 40) begin
        out_mode[c] = 0;
        out_left[c] = rng_out[c].range(16, 800);
      end else if (pick < 75) begin
        out_mode[c] = 1;
        out_left[c] = rng_out[c].range(16, 400);
        pick = rng_out[c].below(3);
        case (pick)
          0: out_prob[c] = 50;
          1: out_prob[c] = 75;
          default: out_prob[c] = 90;
        endcase
      end else if (pick < 95) begin
        out_mode[c] = 2;
        out_left[c] = rng_out[c].range(1, 6);
      end else begin
        out_mode[c] = 2;
        out_left[c] = rng_out[c].range(LAT + 8, 4 * LAT + 200);
      end
    end
    out_left[c]--;
    case (out_mode[c])
      0: return 1'b1;
      1: return rng_out[c].chance(out_prob[c]);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [15:0] next_component(int c);
    int a;
    int q;
    int s;
    logic [31:0] w;
    if (full_scale != 0) begin
      w = rng_data[c].word();
      q = rng_data[c].below(8);
      case (q)
        0: return 16'h7fff;
        1: return 16'h8000;
        2: return 16'h8001;
        default: return w[15:0];
      endcase
    end
    // Four uniforms give a rounded amplitude distribution. Two percent of the
    // components sit at the peak so that every run reaches its stated level.
    a = (amp * 181) >>> 8;
    if (rng_data[c].chance(2)) return rng_data[c].chance(50) ? 16'(a) : 16'(-a);
    q = a / 4;
    s = 0;
    for (int i = 0; i < 4; i++) s += rng_data[c].range(-q, q);
    return 16'(s);
  endfunction

  task automatic load_carrier();
    int fd;
    string line;
    logic [31:0] word;
    fd = $fopen(carrier_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", carrier_file);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 8 || line[0] == "/" || line[0] == "#") continue;
      if ($sscanf(line, "%h", word) != 1) $fatal(1, "bad carrier line %s", line);
      if (carrier_len >= CARRIER_MAX) $fatal(1, "carrier longer than %0d", CARRIER_MAX);
      carrier[carrier_len] = word;
      carrier_len++;
    end
    $fclose(fd);
    if (carrier_len < 2) $fatal(1, "no samples in %s", carrier_file);
  endtask

  // A train holds 16 beats with the peak on sample 0, then 16 with it on
  // sample 1, so the peaks stay two or three samples apart and every beat of
  // the train has one. The quiet beats after it keep the next train apart.
  function automatic logic [63:0] peak_beat(int c, int k);
    logic [15:0] big_i, big_q, quiet[4];
    int a;
    a = (amp * 181) >>> 8;
    big_i = rng_data[c].chance(50) ? 16'(a) : 16'(-a);
    big_q = rng_data[c].chance(50) ? 16'(a) : 16'(-a);
    for (int i = 0; i < 4; i++) quiet[i] = 16'(rng_data[c].range(-a / 16, a / 16));
    if (k < PEAK_RUN / 2) return {quiet[3], quiet[2], big_q, big_i};
    return {big_q, big_i, quiet[1], quiet[0]};
  endfunction

  function automatic logic [63:0] next_beat(int c, bit valid);
    logic [63:0] beat;
    longint k;
    int pos;
    k   = gen_beats[c]++;
    pos = (peak_train != 0) ? int'(k % peak_train) : PEAK_RUN;
    if (pos < PEAK_RUN) begin
      train_valid[c] = (pos == 0 || train_valid[c]) && valid;
      if (pos == PEAK_RUN - 1 && train_valid[c]) cover_hit("peak_train");
      return peak_beat(c, pos);
    end
    if (carrier_len != 0) begin
      longint i;
      i = 2 * k + 4099 * c;
      beat[31:0] = carrier[int'(i%longint'(carrier_len))];
      beat[63:32] = carrier[int'((i+1)%longint'(carrier_len))];
      return beat;
    end
    for (int i = 0; i < 4; i++) beat[16*i+:16] = next_component(c);
    return beat;
  endfunction

  function automatic bit full_scale_beat(logic [63:0] beat);
    for (int i = 0; i < 4; i++)
    if (beat[16*i+:16] == 16'h7fff || beat[16*i+:16] == 16'h8000) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_inflight();
    for (int c = 0; c < N_CHAIN; c++) if (exp_q[c].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit gap_blocks_quiet();
    for (int c = 0; c < N_CHAIN; c++) begin
      if (long_gap_left[c] > 0) return 1'b1;
      if (!long_gap_done[c] && long_gap_at[c] <= cyc + 64) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Beats in flight are lost and the counters restart when the datapath
  // reset is asserted. Called on the clk_dp falling edge of the assertion.
  function automatic void dp_reset_tracking();
    for (int c = 0; c < N_CHAIN; c++) begin
      exp_q[c].delete();
      head_shown[c] = 0;
      last_hs[c] = -1000000;
      stall_prev[c] = 0;
      in_stall_prev[c] = 0;
      frozen_prev[c] = 0;
      stall_run[c] = 0;
      idle_run[c] = 0;
      burst_run[c] = 0;
      my_idle[c] = 0;
      my_stall[c] = 0;
      first_offer_pending[c] = 0;
      drain_hold[c] = 0;
    end
  endfunction

  // DATAPATH PORTS, CHECKS AND LOGS
  // Cycle 0 is skipped by every check and log. A flop whose random initial
  // reset input is already low sees no reset edge at 1 ps and is only cleared
  // by the first clock edge, so the outputs before it are random.
  always @(posedge tb.clk_dp) begin
    bit in_rst;
    if (cfg_ready && cyc >= 1) begin
      in_rst = !tb.rst_dp_n || (cyc <= dp_rise_cyc + 1);

      // ports of a domain in reset
      if (in_rst) begin
        if (tb.s_axis_tready !== '0)
          fail($sformatf("s_axis_tready %b while in datapath reset", tb.s_axis_tready));
        if (tb.m_axis_tvalid !== '0)
          fail($sformatf("m_axis_tvalid %b while in datapath reset", tb.m_axis_tvalid));
        if (tb.pready !== 1'b0) fail("pready high while in datapath reset");
        if (tb.irq !== '0) fail("irq high while in datapath reset");
        if (tb.orx_retune !== 1'b0 || tb.orx_chain !== '0 || tb.orx_tune !== '0 || tb.orx_settle !== '0)
          fail("ORx control outputs not low while in datapath reset");
      end else begin
        if ($isunknown({tb.s_axis_tready, tb.m_axis_tvalid, tb.pready, tb.irq, tb.orx_retune}))
          fail("X on a valid, ready or control output after reset");
      end

      for (int c = 0; c < N_CHAIN; c++) begin
        bit tv, tr, mv, mr;
        logic [63:0] td, md;
        longint adv_before;
        tv = tb.s_axis_tvalid[c];
        tr = tb.s_axis_tready[c];
        td = tb.s_axis_tdata[64*c+:64];
        mv = tb.m_axis_tvalid[c];
        mr = tb.m_axis_tready[c];
        md = tb.m_axis_tdata[64*c+:64];
        adv_before = adv_cnt[c];

        // drain rule: after an output stall no input until the buffer is empty
        if (adv_check != 0 && !in_rst && cyc > dp_rise_cyc + 3) begin
          int occupied;
          occupied = 0;
          while (occupied < exp_q[c].size() && occupied < 8 &&
                 exp_q[c][occupied].adv + LAT <= adv_before)
          occupied++;
          if (drain_hold[c] && occupied == 0) begin
            drain_hold[c] = 0;
            cover_hit("drain_after_stall");
          end
          if (drain_hold[c]) held_cycles[c]++;
          if (tr !== !drain_hold[c])
            fail($sformatf(
                 "chain %0d: s_axis_tready %b with the output buffer %s (%0d beats waiting)",
                 c,
                 tr,
                 drain_hold[c] ? "not yet empty after a stall" : "free",
                 occupied
                 ));
        end

        // bench driver rule
        if (in_stall_prev[c] && tb.rst_dp_n && (!tv || td !== in_stall_data[c]))
          fail($sformatf("bench: chain %0d input changed while stalled", c));
        in_stall_prev[c] = tv && !tr && tb.rst_dp_n;
        in_stall_data[c] = td;

        // input side
        if (tr === 1'b1) begin
          $fwrite(fd_in[c], "%0d %0d %016h\n", cyc, tv, tv ? td : 64'd0);
          entered[c]++;
          adv_cnt[c]++;
          if (tv) begin
            beat_t beat;
            beat.t = cyc;
            beat.ftot = ftot[c];
            beat.adv = adv_before;
            beat.after_gap = idle_run[c] >= LONG_GAP_COVER;
            exp_q[c].push_back(beat);
            valid_in[c]++;
            if (idle_run[c] >= LONG_GAP_COVER) cover_hit("long_gap");
            idle_run[c] = 0;
            burst_run[c]++;
            if (burst_run[c] == 64) cover_hit("burst_64");
            last_valid_cyc[c] = cyc;
            if (full_scale_beat(td)) cover_hit("full_scale_input");
            if (first_offer_pending[c]) begin
              first_offer_pending[c] = 0;
              if (cyc - first_offer_cyc[c] > first_ready_wait_max)
                first_ready_wait_max = cyc - first_offer_cyc[c];
              if (first_offer_kind[c] == 1) cover_hit("beat_first_cycle_dp");
              if (first_offer_kind[c] == 2) cover_hit("beat_first_cycle_obs");
            end
          end else begin
            idle_run[c]++;
            burst_run[c] = 0;
            if (my_idle[c] < 64'hffff_ffff) my_idle[c]++;
            last_idle_ev[c] = cyc;
          end
        end else if (!in_rst) begin
          ftot[c]++;
          if (!frozen_prev[c]) cover_hit("pipeline_freeze");
        end
        frozen_prev[c] = !tr && !in_rst;
        ftot_hist[c][int'(cyc%HIST)] = ftot[c];

        // output side: presentation and latency
        if (mv === 1'b1) begin
          if (!head_shown[c]) begin
            head_shown[c] = 1;
            if (exp_q[c].size() == 0) begin
              fail($sformatf("chain %0d: output beat %016h with no input beat", c, md));
            end else begin
              beat_t beat;
              longint lat, due;
              bit obstructed;
              beat = exp_q[c][0];
              lat  = cyc - beat.t;
              due  = beat.t + LAT;
              if (adv_check != 0) begin
                adv_checked[c]++;
                if (adv_before - beat.adv != LAT)
                  fail($sformatf(
                       "chain %0d: beat accepted in cycle %0d presented in cycle %0d after %0d cycles with s_axis_tready high, L is %0d",
                       c,
                       beat.t,
                       cyc,
                       adv_before - beat.adv,
                       LAT
                       ));
              end
              if (lat < LAT) begin
                fail($sformatf(
                     "chain %0d: beat accepted in cycle %0d presented after %0d cycles, L is %0d",
                     c,
                     beat.t,
                     lat,
                     LAT
                     ));
              end else begin
                obstructed = last_hs[c] >= due;
                if (!obstructed && lat > LAT) begin
                  if (cyc - due < HIST) obstructed = ftot_hist[c][int'(due%HIST)] != beat.ftot;
                  else obstructed = 1;
                end
                if (lat == LAT || !obstructed) begin
                  lat_n[c]++;
                  if (lat < lat_min[c]) lat_min[c] = lat;
                  if (lat > lat_max[c]) lat_max[c] = lat;
                  if (lat != LAT)
                    fail($sformatf(
                         "chain %0d: beat accepted in cycle %0d with the output free presented after %0d cycles, L is %0d",
                         c,
                         beat.t,
                         lat,
                         LAT
                         ));
                  else if (beat.after_gap) cover_hit("gap_latency");
                end else begin
                  lat_obstructed[c]++;
                end
              end
            end
          end
          if (stall_prev[c] && md !== stall_data[c])
            fail($sformatf("chain %0d: m_axis_tdata changed while stalled", c));
        end else if (stall_prev[c]) begin
          fail($sformatf("chain %0d: m_axis_tvalid dropped while stalled", c));
        end

        if (mv === 1'b1 && mr) begin
          $fwrite(fd_out[c], "%0d %016h\n", cyc, md);
          out_cnt[c]++;
          if (exp_q[c].size() != 0) void'(exp_q[c].pop_front());
          head_shown[c] = 0;
          last_hs[c] = cyc;
        end
        if (mv === 1'b1 && !mr) begin
          if (my_stall[c] < 64'hffff_ffff) my_stall[c]++;
          last_stall_ev[c] = cyc;
          stall_run[c]++;
          if (stall_run[c] == LAT + 1) cover_hit("stall_longer_than_pipeline");
          if (!in_rst) drain_hold[c] = 1;
        end else begin
          if (stall_run[c] == 1 && mv === 1'b1) begin
            single_stalls[c]++;
            cover_hit("single_stall");
          end
          stall_run[c] = 0;
        end
        stall_prev[c] = (mv === 1'b1) && !mr && !in_rst;
        stall_data[c] = md;

        // next input beat
        if (!tb.rst_dp_n) begin
          tb.s_axis_tvalid[c] <= 1'b0;
          tb.s_axis_tdata[64*c+:64] <= next_beat(c, 1'b0);
        end else if (!(tv && tr !== 1'b1)) begin
          bit nv;
          if (first_offer[c]) begin
            nv = 1'b1;
            first_offer[c] = 0;
            first_offer_pending[c] = 1;
            first_offer_cyc[c] = cyc;
          end else if (drain) begin
            nv = 1'b0;
          end else if (quiet_req) begin
            nv = 1'b1;
          end else begin
            nv = next_valid(c);
          end
          tb.s_axis_tvalid[c] <= nv;
          tb.s_axis_tdata[64*c+:64] <= next_beat(c, nv);
        end

        // next output ready
        if (drain) tb.m_axis_tready[c] <= 1'b1;
        else if (out_hold[c]) tb.m_axis_tready[c] <= 1'b0;
        else tb.m_axis_tready[c] <= quiet_req ? 1'b1 : next_ready(c);
      end

      // APB events seen at the port
      if (tb.psel && !tb.penable) apb_setup_cyc = cyc;
      if (tb.psel && tb.penable && tb.pready === 1'b1) begin
        int win;
        int ch;
        logic [11:0] off;
        win = int'(tb.paddr[15:12]);
        ch  = win - 1;
        off = tb.paddr[11:0];
        if (tb.pslverr) cover_hit("pslverr");
        if (win >= 1 && win <= N_CHAIN) begin
          if (tb.pwrite && !tb.pslverr) begin
            if (off == FUJ_RC_IDLE_CNT) begin
              my_idle[ch] = 0;
              cover_hit("counter_clear");
            end
            if (off == FUJ_RC_STALL_CNT) begin
              my_stall[ch] = 0;
              cover_hit("counter_clear");
            end
            if (off == FUJ_RC_SWAP && cyc - last_valid_cyc[ch] <= 16)
              cover_hit("swap_under_traffic");
            if (off == FUJ_RC_COMMIT && cyc - last_valid_cyc[ch] <= 16)
              cover_hit("commit_under_traffic");
          end
          if (!tb.pwrite && (off == FUJ_RC_IDLE_CNT || off == FUJ_RC_STALL_CNT)) begin
            longint expect_value, last_event;
            bit is_idle;
            string name;
            is_idle = off == FUJ_RC_IDLE_CNT;
            if (is_idle) name = "IDLE_CNT";
            else name = "STALL_CNT";
            expect_value = is_idle ? my_idle[ch] : my_stall[ch];
            last_event   = is_idle ? last_idle_ev[ch] : last_stall_ev[ch];
            if (tb.pslverr) begin
              fail($sformatf("pslverr on a read of chain %0d %s", ch, name));
            end else if (last_event >= apb_setup_cyc - QUIET_MARGIN) begin
              fail($sformatf(
                   "bench: chain %0d %s read with a port event in cycle %0d, setup in %0d",
                   ch,
                   name,
                   last_event,
                   apb_setup_cyc
                   ));
            end else if (64'(tb.prdata) != expect_value) begin
              fail($sformatf(
                   "chain %0d %s read %0d, the port showed %0d events since the last clear",
                   ch,
                   name,
                   tb.prdata,
                   expect_value
                   ));
            end else begin
              cnt_checks++;
              if (is_idle) cover_hit("idle_cnt_checked");
              else cover_hit("stall_cnt_checked");
            end
          end
        end
      end
    end
  end

  // OBSERVATION PORT
  always @(posedge tb.clk_obs) begin
    bit in_rst;
    if (cfg_ready && cyc >= 1) begin
      obs_cyc++;
      if (!tb.rst_obs_n) obs_since_rise = 0;
      else if (obs_since_rise < 1000000) obs_since_rise++;
      if (!tb.rst_dp_n) obs_dp_low_edges++;
      else obs_dp_low_edges = 0;
      in_rst = !tb.rst_obs_n || obs_since_rise <= 2;

      // The observation side sees a datapath reset through a synchronizer,
      // so tready is checked from the third clk_obs edge of that reset on.
      if ((in_rst || obs_dp_low_edges > 2) && tb.s_axis_orx_tready !== 1'b0)
        fail("s_axis_orx_tready high while a domain is in reset");
      if (!in_rst && tb.rst_dp_n && $isunknown(tb.s_axis_orx_tready))
        fail("X on s_axis_orx_tready after reset");
      if (tb.s_axis_orx_tready === 1'b1) orx_ready_cycles++;
      else if (!in_rst && tb.rst_dp_n && cyc > dp_rise_cyc + 200 && obs_since_rise > 64)
        orx_not_ready_cycles++;
      if (tb.s_axis_orx_tvalid) orx_offered_cycles++;
      if (tb.s_axis_orx_tvalid && tb.s_axis_orx_tready === 1'b1) orx_handshakes++;

      if (orx_stall_prev && tb.rst_obs_n &&
          (!tb.s_axis_orx_tvalid || {tb.s_axis_orx_tuser, tb.s_axis_orx_tdata} !== orx_stall_data))
        fail("bench: observation input changed while stalled");
      orx_stall_prev = tb.s_axis_orx_tvalid && tb.s_axis_orx_tready !== 1'b1 && tb.rst_obs_n;
      orx_stall_data = {tb.s_axis_orx_tuser, tb.s_axis_orx_tdata};

      if (!tb.rst_obs_n) begin
        tb.s_axis_orx_tvalid <= 1'b0;
      end else if (!(tb.s_axis_orx_tvalid && tb.s_axis_orx_tready !== 1'b1)) begin
        bit nv;
        if (rng_obs.chance(1)) orx_tag = 5'(rng_obs.below(32));
        nv = rng_obs.chance(90);
        if (orx_first_offer) begin
          nv = 1'b1;
          orx_first_offer = 1'b0;
          cover_hit("orx_first_cycle_obs");
        end
        tb.s_axis_orx_tvalid <= nv;
        tb.s_axis_orx_tdata  <= rng_obs.word();
        tb.s_axis_orx_tuser  <= orx_tag;
      end
    end
  end

  // APB DRIVER
  function automatic bit is_counter(logic [15:0] addr);
    int win;
    win = int'(addr[15:12]);
    return win >= 1 && win <= N_CHAIN &&
        (addr[11:0] == FUJ_RC_IDLE_CNT || addr[11:0] == FUJ_RC_STALL_CNT);
  endfunction

  function automatic void split_words(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte ch;
      ch = line[i];
      if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(ch)};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  task automatic load_script();
    string path;
    string line;
    int fd;
    int line_no;
    path = $sformatf("%s/apb_script.txt", out_dir);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    line_no   = 0;
    setup_end = -1;
    forever begin
      string tok[$];
      int n;
      fuj_tb_op_t op;
      bit ok;
      bit [31:0] value;
      longint count;
      int got;
      got = $fgets(line, fd);
      if (got <= 0) break;
      line_no++;
      split_words(line, tok);
      n = tok.size();
      if (n == 0 || tok[0].substr(0, 0) == "#") continue;
      op.line = line_no;
      op.start = 0;
      op.count = 0;
      op.addr = '0;
      op.data = '0;
      op.strb = '0;
      ok = 1'b0;
      if (tok[0] == "W" && n == 4) begin
        op.kind = OP_WRITE;
        ok = parse_hex(tok[1], value);
        op.addr = value[15:0];
        ok = ok && value[31:16] == 0 && parse_hex(tok[2], value);
        op.data = value;
        ok = ok && parse_hex(tok[3], value) && value[31:4] == 0;
        op.strb = value[3:0];
      end else if (tok[0] == "R" && n == 2) begin
        op.kind = OP_READ;
        ok = parse_hex(tok[1], value) && value[31:16] == 0;
        op.addr = value[15:0];
      end else if (tok[0] == "WAIT" && n == 2) begin
        op.kind = OP_WAIT;
        ok = parse_dec(tok[1], count);
        op.count = count;
      end else if (tok[0] == "SYNC" && n == 1) begin
        op.kind = OP_SYNC;
        ok = 1'b1;
      end else if ((tok[0] == "HOLD" || tok[0] == "RELEASE") && n == 2) begin
        // HOLD keeps m_axis_tready of one chain low, so that it enters no beat
        op.kind = OP_HOLD;
        ok = parse_dec(tok[1], count) && count < N_CHAIN;
        op.addr = 16'(count);
        op.count = tok[0] == "HOLD";
      end else if ((tok[0] == "TIGHT" || tok[0] == "LOOSE") && n == 1) begin
        // TIGHT runs accesses back to back with no idle cycle, so that a
        // script under continuous traffic lands on known beats
        op.kind = OP_TIGHT;
        op.count = tok[0] == "TIGHT";
        ok = 1'b1;
      end
      if (!ok) begin
        fail($sformatf("%s line %0d not understood: %s", path, line_no, line));
        continue;
      end
      if (setup_end < 0 && (op.kind == OP_WAIT || op.kind == OP_SYNC)) setup_end = script.size();
      script.push_back(op);
    end
    $fclose(fd);
    if (setup_end < 0) setup_end = script.size();
    $display("TB script: %0d operations, setup block of %0d", script.size(), setup_end);
  endtask

  // Origins of inserted accesses, kept in the op line field.
  localparam integer ORIGIN_DP_FIRST = -10;  // + option 0..2
  localparam integer ORIGIN_OBS_FIRST = -20;  // + option 0..2
  localparam integer ORIGIN_READBACK = -2;
  localparam integer ORIGIN_COUNTER = -3;
  localparam integer ORIGIN_REPLAY = -4;

  function automatic bit dp_out_of_reset_since(longint edge_cyc);
    return tb.rst_dp_n && dp_rise_cyc + 2 <= edge_cyc;
  endfunction

  // The bus is released only when the driver goes idle, never at the end of
  // an access.
  task automatic apb_do(fuj_tb_op_t op);
    bit write;
    bit quiet;
    bit err;
    logic [31:0] rdata;
    longint start_cyc;
    int resets_before;
    int access_edges;
    int wait_states;
    bit hung;
    logic [31:0] wdata;
    logic [2:0] prot;
    apb_busy = 1'b1;
    write = op.kind == OP_WRITE;
    quiet = !write && is_counter(op.addr);
    if (quiet) begin
      tb.apb_release();
      while (gap_blocks_quiet()) @(posedge tb.clk_dp);
      quiet_req = 1'b1;
      repeat (QUIET_PRE) @(posedge tb.clk_dp);
    end

    resets_before = dp_reset_count;
    start_cyc = cyc;
    apb_access_start = cyc;
    wdata = write ? op.data : rng_apb.word();
    prot = 3'(rng_apb.below(8));
    tb.apb_access(write, op.addr, wdata, write ? op.strb : 4'h0, prot, APB_HANG, rdata, err,
                  wait_states, hung);
    access_edges = wait_states + 1;
    if (hung)
      fail($sformatf("APB access to %04h started in cycle %0d has no pready", op.addr, start_cyc));
    apb_accesses++;
    if (err) apb_errors_seen++;
    if (write) $fwrite(fd_apb, "W %0d %04h %08h %1h %0d\n", cyc, op.addr, op.data, op.strb, err);
    else $fwrite(fd_apb, "R %0d %04h %08h %0d\n", cyc, op.addr, rdata, err);

    // wait states, checked when the whole access ran out of reset
    if (dp_reset_count == resets_before && dp_out_of_reset_since(start_cyc + 1)) begin
      if (write && access_edges != 1)
        fail($sformatf(
             "write to %04h completed after %0d wait states, expected none",
             op.addr,
             access_edges - 1
             ));
      if (!write && access_edges != 3)
        fail($sformatf(
             "read of %04h completed after %0d wait states, expected two", op.addr, access_edges - 1
             ));
    end

    if (op.line == ORIGIN_DP_FIRST) cover_hit("apb_wait_through_dp_reset");
    if (op.line == ORIGIN_DP_FIRST + 1 || op.line == ORIGIN_DP_FIRST + 2)
      cover_hit("apb_first_cycle_dp");
    if (op.line == ORIGIN_OBS_FIRST) cover_hit("apb_during_obs_reset");
    if (op.line == ORIGIN_OBS_FIRST + 1 || op.line == ORIGIN_OBS_FIRST + 2)
      cover_hit("apb_first_cycle_obs");

    if (quiet) quiet_req = 1'b0;
    apb_busy = 1'b0;
  endtask

  longint sync_base[N_CHAIN];

  function automatic bit sync_met();
    for (int c = 0; c < N_CHAIN; c++) if (entered[c] - sync_base[c] < SYNC_BEATS) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void push_counter_reads();
    fuj_tb_op_t op;
    int c;
    c = rng_apb.below(N_CHAIN);
    op.kind = OP_READ;
    op.data = '0;
    op.strb = '0;
    op.count = 0;
    op.start = 0;
    op.line = ORIGIN_COUNTER;
    op.addr = 16'(32'h1000 * (c + 1)) | 16'(FUJ_RC_IDLE_CNT);
    inj_q.push_back(op);
    op.addr = 16'(32'h1000 * (c + 1)) | 16'(FUJ_RC_STALL_CNT);
    inj_q.push_back(op);
    if (rng_apb.chance(40)) begin
      op.kind = OP_WRITE;
      op.strb = 4'hf;
      op.addr = 16'(32'h1000 * (c + 1)) |
          16'(rng_apb.chance(50) ? FUJ_RC_IDLE_CNT : FUJ_RC_STALL_CNT);
      inj_q.push_back(op);
    end
  endfunction

  initial begin : apb_driver
    int pc;
    longint wait_until;
    bit sync_active;
    int gap;
    longint next_cnt_read;
    fuj_tb_op_t op;
    while (!cfg_ready) #1;
    load_script();
    pc = 0;
    wait_until = 0;
    sync_active = 0;
    next_cnt_read = cnt_read_every;
    @(posedge tb.clk_dp);
    forever begin
      if (inj_q.size() != 0 && cyc >= inj_q[0].start) begin
        op = inj_q.pop_front();
        apb_do(op);
        continue;
      end
      if (sync_active && sync_met()) sync_active = 0;
      if (!apb_pause && !sync_active && cyc >= wait_until && pc < script.size()) begin
        op = script[pc];
        pc++;
        case (op.kind)
          OP_WRITE, OP_READ: begin
            apb_do(op);
            gap = apb_tight ? 0 : rng_apb.below(3);
            if (gap != 0) tb.apb_release();
            repeat (gap) @(posedge tb.clk_dp);
            continue;
          end
          OP_WAIT: begin
            wait_until = cyc + op.count;
            if (setup_done_cyc < 0) setup_done_cyc = cyc;
          end
          OP_TIGHT: apb_tight = op.count != 0;
          OP_HOLD:  out_hold[int'(op.addr)] = op.count != 0;
          default: begin
            sync_active = 1;
            for (int c = 0; c < N_CHAIN; c++) sync_base[c] = entered[c];
            if (setup_done_cyc < 0) setup_done_cyc = cyc;
          end
        endcase
      end else if (!apb_pause && !drain && cnt_read_every > 0 && cyc >= next_cnt_read &&
                   inj_q.size() == 0 && tb.rst_dp_n && cyc > dp_rise_cyc + 4) begin
        push_counter_reads();
        next_cnt_read = cyc + cnt_read_every;
      end
      if (!script_done && pc >= script.size() && !sync_active && cyc >= wait_until) begin
        script_done = 1;
        if (setup_done_cyc < 0) setup_done_cyc = cyc;
      end
      tb.apb_release();
      @(posedge tb.clk_dp);
    end
  end

  // RESET INJECTION
  function automatic fuj_tb_op_t first_cycle_write(int origin, longint start);
    fuj_tb_op_t op;
    int c;
    int i;
    c = rng_ctl.below(N_CHAIN);
    i = rng_ctl.below(FUJ_NCOEF);
    op.kind = OP_WRITE;
    op.addr = 16'(32'h1000 * (c + 1)) | 16'(FUJ_RC_COEF) | 16'(64 + 4 * i);  // L3, bank 1
    op.data[31:16] = 16'(rng_ctl.range(-2048, 2047));
    op.data[15:0] = 16'(rng_ctl.range(-2048, 2047));
    op.strb = 4'hf;
    op.count = 0;
    op.start = start;
    op.line = origin;
    return op;
  endfunction

  function automatic fuj_tb_op_t readback(fuj_tb_op_t written);
    fuj_tb_op_t op;
    op = written;
    op.kind = OP_READ;
    op.start = 0;
    op.line = ORIGIN_READBACK;
    return op;
  endfunction

  task automatic pause_driver();
    apb_pause = 1'b1;
    while (apb_busy || inj_q.size() != 0) @(negedge tb.clk_dp);
    for (int w = 0; w < 2000 && !any_inflight(); w++) @(negedge tb.clk_dp);
  endtask

  task automatic resume_driver();
    while (apb_busy || inj_q.size() != 0) @(negedge tb.clk_dp);
    apb_pause = 1'b0;
  endtask

  task automatic dp_reset(int option);
    int hold;
    fuj_tb_op_t first;
    pause_driver();
    tb.rst_dp_n = 1'b0;
    dp_fall_cyc = cyc;
    dp_reset_count++;
    $fwrite(fd_rst, "DP %0d\n", cyc);
    if (any_inflight()) cover_hit("dp_reset_inflight");
    dp_reset_tracking();
    hold = rng_ctl.range(3, 300);
    $display("TB datapath reset %0d asserted in cycle %0d for %0d cycles, first access option %0d",
             dp_reset_count, cyc, hold, option);
    if (option == 0) begin
      first = first_cycle_write(ORIGIN_DP_FIRST, cyc);
      inj_q.push_back(first);
    end
    repeat (hold) @(negedge tb.clk_dp);
    tb.rst_dp_n = 1'b1;
    dp_rise_cyc = cyc;
    for (int c = 0; c < N_CHAIN; c++) begin
      first_offer[c] = 1;
      first_offer_kind[c] = 1;
    end
    if (option != 0) begin
      first = first_cycle_write(ORIGIN_DP_FIRST + option, cyc + option - 1);
      inj_q.push_back(first);
    end
    inj_q.push_back(readback(first));
    if (replay_setup != 0)
      for (int i = 0; i < setup_end; i++) begin
        fuj_tb_op_t op;
        op = script[i];
        if (op.kind != OP_WRITE && op.kind != OP_READ) continue;
        op.start = 0;
        op.line  = ORIGIN_REPLAY;
        inj_q.push_back(op);
      end
    resume_driver();
  endtask

  task automatic obs_reset(int option);
    int hold;
    fuj_tb_op_t first;
    pause_driver();
    tb.rst_obs_n = 1'b0;
    obs_reset_count++;
    $fwrite(fd_rst, "OBS %0d\n", cyc);
    if (any_inflight()) cover_hit("obs_reset_inflight");
    hold = rng_ctl.range(2, 100);
    $display("TB observation reset %0d asserted in cycle %0d for %0d clk_obs cycles, option %0d",
             obs_reset_count, cyc, hold, option);
    if (option == 0) begin
      first = first_cycle_write(ORIGIN_OBS_FIRST, cyc);
      inj_q.push_back(first);
    end
    repeat (2 * hold) @(negedge tb.clk_dp);
    tb.rst_obs_n = 1'b1;
    obs_rise_cyc = cyc;
    orx_first_offer = 1'b1;
    for (int c = 0; c < N_CHAIN; c++) begin
      first_offer[c] = 1;
      first_offer_kind[c] = 2;
    end
    // option 1 starts in the first clk_dp cycle after the pin rises, option 2
    // in the first cycle after the two clk_obs synchronizer edges
    if (option != 0) begin
      first = first_cycle_write(ORIGIN_OBS_FIRST + option, option == 1 ? cyc : cyc + 4);
      inj_q.push_back(first);
    end
    inj_q.push_back(readback(first));
    resume_driver();
  endtask

  initial begin : reset_control
    int hold_dp;
    int hold_obs;
    int kinds[$];
    longint span;
    while (!cfg_ready) #1;
    $fwrite(fd_rst, "DP 0\nOBS 0\n");
    hold_obs = rng_ctl.range(3, 10);
    hold_dp  = rng_ctl.range(8, 20);
    fork
      tb.power_on_reset(hold_dp, hold_obs);
      begin
        @(posedge tb.rst_obs_n);
        obs_rise_cyc = cyc;
      end
      begin
        @(posedge tb.rst_dp_n);
        dp_rise_cyc = cyc;
      end
    join

    // both kinds alternate when a test asks for both
    for (int i = 0; i < rst_dp_count || i < rst_obs_count; i++) begin
      if (i < rst_dp_count) kinds.push_back(i % 3);
      if (i < rst_obs_count) kinds.push_back(3 + i % 3);
    end
    if (kinds.size() != 0) begin
      while (setup_done_cyc < 0) @(negedge tb.clk_dp);
      span = (cycles_min - cyc - 2000) / (kinds.size() + 1);
      if (span < 1500) span = 1500;
      foreach (kinds[k]) begin
        repeat (rng_ctl.range(int'(span / 2), int'(span))) @(negedge tb.clk_dp);
        if (kinds[k] < 3) dp_reset(kinds[k]);
        else obs_reset(kinds[k] - 3);
      end
    end
    resets_done = 1'b1;
  end

  // END OF RUN
  function automatic bit required(string name);
    string rest;
    int i;
    rest = require_list;
    while (rest.len() > 0) begin
      string item;
      i = 0;
      while (i < rest.len() && rest[i] != ",") i++;
      item = rest.substr(0, i - 1);
      if (item == name) return 1'b1;
      if (i >= rest.len()) break;
      rest = rest.substr(i + 1, rest.len() - 1);
    end
    return 1'b0;
  endfunction

  function automatic void report();
    longint all_n, all_min, all_max, all_obstructed;
    all_n = 0;
    all_min = 1 << 40;
    all_max = 0;
    all_obstructed = 0;
    for (int c = 0; c < N_CHAIN; c++) begin
      $display(
          "TB chain %0d: entered %0d, valid in %0d, out %0d, latency measured on %0d beats min %0d max %0d, %0d beats behind a busy output",
          c, entered[c], valid_in[c], out_cnt[c], lat_n[c], lat_n[c] != 0 ? lat_min[c] : 0,
          lat_max[c], lat_obstructed[c]);
      if (adv_check != 0)
        $display(
            "TB chain %0d: %0d beats presented after exactly %0d advancing cycles, %0d single-cycle stalls, input held %0d cycles to drain the output buffer",
            c,
            adv_checked[c],
            LAT,
            single_stalls[c],
            held_cycles[c]
        );
      all_n += lat_n[c];
      all_obstructed += lat_obstructed[c];
      if (lat_n[c] != 0 && lat_min[c] < all_min) all_min = lat_min[c];
      if (lat_max[c] > all_max) all_max = lat_max[c];
    end
    $display("LATENCY L=%0d measured=%0d min=%0d max=%0d obstructed=%0d", LAT, all_n,
             all_n != 0 ? all_min : 0, all_max, all_obstructed);
    $display("TB APB: %0d accesses, %0d with pslverr, %0d counter reads checked", apb_accesses,
             apb_errors_seen, cnt_checks);
    $display(
        "TB resets: %0d datapath, %0d observation; longest wait for the first beat after a reset %0d cycles",
        dp_reset_count, obs_reset_count, first_ready_wait_max);
    $display(
        "TB ORx: tready high in %0d clk_obs cycles, low in %0d cycles out of reset and flush, %0d handshakes, tvalid offered in %0d cycles",
        orx_ready_cycles, orx_not_ready_cycles, orx_handshakes, orx_offered_cycles);
    for (int i = 0; i < N_COVER; i++) begin
      string note;
      note = "";
      if (required(cover_name[i])) note = " (required)";
      $display("COVER %s %0d%s", cover_name[i], cover_count[i], note);
    end
  endfunction

  task automatic finish_run();
    longint all_n;
    all_n = 0;
    for (int c = 0; c < N_CHAIN; c++) begin
      if (valid_in[c] == 0) fail($sformatf("chain %0d carried no valid beat", c));
      if (lat_n[c] == 0) fail($sformatf("chain %0d: no beat had its latency measured", c));
      if (exp_q[c].size() != 0)
        fail($sformatf("chain %0d: %0d beats never left the pipeline", c, exp_q[c].size()));
      if (latency_all != 0 && lat_obstructed[c] != 0)
        fail($sformatf(
             "chain %0d: %0d beats were not measured, and every beat must be", c, lat_obstructed[c]
             ));
      if (adv_check != 0 && (adv_checked[c] == 0 || adv_checked[c] < out_cnt[c]))
        fail($sformatf(
             "chain %0d: %0d beats left but %0d were checked in advancing cycles",
             c,
             out_cnt[c],
             adv_checked[c]
             ));
      if (lat_n[c] != 0 && (lat_min[c] != LAT || lat_max[c] != LAT))
        fail($sformatf(
             "chain %0d: latency min %0d max %0d, L is %0d", c, lat_min[c], lat_max[c], LAT));
      all_n += lat_n[c];
    end
    for (int i = 0; i < N_COVER; i++)
      if (required(cover_name[i]) && cover_count[i] == 0)
        fail($sformatf("required cover point %s not hit", cover_name[i]));
    if (!tb.rst_dp_n || !tb.rst_obs_n)
      fail("bench: a reset pin is still asserted at the end of the run");
    if (orx_offered_cycles == 0) fail("bench: the observation input was never offered a beat");
    if (orx_ready_required != 0 && orx_not_ready_cycles != 0)
      fail($sformatf(
           "s_axis_orx_tready low in %0d cycles out of reset and flush", orx_not_ready_cycles));
    report();
    for (int c = 0; c < N_CHAIN; c++) begin
      $fclose(fd_in[c]);
      $fclose(fd_out[c]);
    end
    $fclose(fd_apb);
    $fclose(fd_rst);
    if (errors != 0) begin
      $display("TB FAIL: %0d errors", errors);
      $fatal(1, "testbench found %0d errors", errors);
    end
    $display("TB PASS");
    $finish;
  endtask

  initial begin : run_control
    longint drain_start;
    while (!cfg_ready) #1;
    @(posedge tb.clk_dp);
    while (!(script_done && resets_done && cyc >= cycles_min && inj_q.size() == 0 && !apb_busy))
    @(posedge tb.clk_dp);
    drain = 1'b1;
    drain_start = cyc;
    while ((any_inflight() || tb.s_axis_tvalid != '0) && cyc < drain_start + 20 * LAT + 2000)
    @(posedge tb.clk_dp);
    repeat (2 * LAT + 8) @(posedge tb.clk_dp);
    finish_run();
  end

  always @(posedge tb.clk_dp) begin
    if (cfg_ready && cyc == watchdog) begin
      fail($sformatf(
           "watchdog: run not finished after %0d cycles (script done %0d, resets done %0d, APB access pending since %0d)",
           watchdog,
           script_done,
           resets_done,
           apb_busy ? apb_access_start : -1
           ));
      report();
      $fatal(1, "testbench watchdog");
    end
  end

endmodule
