`timescale 1ps / 1ps

module fuj_tb_iso #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 4,
    parameter integer CFR_EN = 0,
    parameter integer FIFTH_EN = 1,
    parameter integer FARROW_EN = 1
);
  import fuj_tb_pkg::*;

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer LAT = FUJ_LAT_CORE + ((CFR_EN != 0) ? FUJ_LAT_CFR : 0);
  localparam integer CARRIER_MAX = 65536;
  localparam integer APB_HANG = 1000;
  localparam integer RESET_CYCLES = 24;
  localparam integer MAX_BOUNDS = 4096;

  fuj_tb_harness #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FARROW_EN)
  ) tb ();

  // TEST SETTINGS
  string out_dir = ".";
  string script_file = "";
  string bounds_file = "";
  string carrier_file = "dv/tests/cases/carrier_100m.hex";
  int unsigned seed = 1;
  longint run_cycles = 100000;
  int fault_kind = 0;  // 0 none, 1 clip, 2 tag, 3 stop, 4 stall
  longint fault_after = 1200;  // cycles after the retune for tag, stop and stall
  longint stall_len = 2000;
  real clip_scale = 8.0;
  int protect_len = 12000;  // owner kept clean after its retune
  int quiet_pre = 400;  // every chain clean around a slot start
  int quiet_post = 400;
  int traffic = 1;  // 0 continuous and always ready outside faults
  int hold_chain = -1;  // output held not ready for hold_len cycles from hold_at
  longint hold_at = 0;
  int hold_len = 0;
  real amp_scale = 1.0;

  // BENCH STATE
  longint cyc = 0;
  longint anchor = -1;  // edge index of the first edge after rst_dp_n rises
  int errors = 0;
  bit running = 1'b0;
  bit script_done = 1'b0;

  fuj_tb_rng rng_in[N_CHAIN];
  fuj_tb_rng rng_out[N_CHAIN];

  int fd_out[N_CHAIN];
  int fd_apb;
  int fd_ctl;
  int fd_rdy;

  logic [31:0] carrier[CARRIER_MAX];
  int carrier_len = 0;

  longint bounds[MAX_BOUNDS];
  int n_bounds = 0;
  int next_bound = 0;

  function automatic longint rel();
    return (anchor < 0) ? -1 : cyc - anchor;
  endfunction

  // MESSAGES
  function automatic void fail(string msg);
    $display("ERROR cycle %0d: %s", rel(), msg);
    errors++;
  endfunction

  // SETTINGS AND FILES
  initial begin
    int fd;
    string line;
    longint value;
    logic [31:0] word;
    void'($value$plusargs("DIR=%s", out_dir));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", run_cycles));
    void'($value$plusargs("SCRIPT=%s", script_file));
    void'($value$plusargs("BOUNDS=%s", bounds_file));
    void'($value$plusargs("CARRIER=%s", carrier_file));
    void'($value$plusargs("FAULT=%d", fault_kind));
    void'($value$plusargs("FAULT_AFTER=%d", fault_after));
    void'($value$plusargs("STALL_LEN=%d", stall_len));
    void'($value$plusargs("CLIP_SCALE=%f", clip_scale));
    void'($value$plusargs("PROTECT=%d", protect_len));
    void'($value$plusargs("TRAFFIC=%d", traffic));
    void'($value$plusargs("HOLD_CHAIN=%d", hold_chain));
    void'($value$plusargs("HOLD_AT=%d", hold_at));
    void'($value$plusargs("HOLD_LEN=%d", hold_len));
    if (script_file == "") script_file = {out_dir, "/apb_script.txt"};
    if (bounds_file == "") bounds_file = {out_dir, "/bounds.txt"};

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
    if (carrier_len == 0) $fatal(1, "no samples in %s", carrier_file);

    fd = $fopen(bounds_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bounds_file);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%d", value) != 1) continue;
      if (n_bounds >= MAX_BOUNDS) $fatal(1, "more than %0d slot bounds", MAX_BOUNDS);
      bounds[n_bounds] = value;
      n_bounds++;
    end
    $fclose(fd);

    for (int c = 0; c < N_CHAIN; c++) begin
      rng_in[c]  = new(64'(seed), 64'(100 + c));
      rng_out[c] = new(64'(seed), 64'(200 + c));
      fd_out[c]  = $fopen($sformatf("%s/out%0d.log", out_dir, c), "w");
      if (fd_out[c] == 0) $fatal(1, "cannot write in %s", out_dir);
    end
    fd_apb = $fopen({out_dir, "/apb.log"}, "w");
    fd_ctl = $fopen({out_dir, "/orx_ctl.log"}, "w");
    fd_rdy = $fopen({out_dir, "/ready.log"}, "w");
  end

  // PA AND ORX MODELS
  wire    [   N_CHAIN-1:0] pa_valid;
  wire    [64*N_CHAIN-1:0] pa_beat;
  wire    [64*N_CHAIN-1:0] pa_data;
  longint                  pa_in_beat [N_CHAIN];
  longint                  pa_out_beat[N_CHAIN];

  for (genvar c = 0; c < N_CHAIN; c++) begin : g_pa
    fuj_pa_model u_pa (
        .clk(tb.clk_dp),
        .in_valid(tb.m_axis_tvalid[c] && tb.m_axis_tready[c]),
        .in_beat(pa_in_beat[c]),
        .in_data(tb.m_axis_tdata[64*c+:64]),
        .out_valid(pa_valid[c]),
        .out_beat(pa_out_beat[c]),
        .out_data(pa_data[64*c+:64])
    );
    assign pa_beat[64*c+:64] = pa_out_beat[c];
  end

  int     orx_delay = 0;
  int     orx_fine = 0;  // off the sub-band grid, the alignment measures the fraction
  real    orx_gain3 = 1.0;
  real    orx_gain5 = 8.0;
  real    orx_noise = -80.0;
  real    cmd_scale = 1.0;
  bit     cmd_stop = 1'b0;
  bit     cmd_wrong_tag = 1'b0;
  int     cmd_extra_delay = 0;
  int     orx_tunes;
  longint orx_tune_sample;
  int     orx_tune_subband;
  longint orx_out_index;
  int     orx_out_tune;
  int     orx_contract_errors;
  longint orx_starved;

  initial begin
    void'($value$plusargs("ORX_DELAY=%d", orx_delay));
    void'($value$plusargs("ORX_GAIN3=%f", orx_gain3));
    void'($value$plusargs("ORX_GAIN5=%f", orx_gain5));
    void'($value$plusargs("ORX_NOISE=%f", orx_noise));
  end

  fuj_orx_model #(
      .N_CHAIN(N_CHAIN)
  ) u_orx (
      .clk_dp(tb.clk_dp),
      .clk_obs(tb.clk_obs),
      .rst_obs_n(tb.rst_obs_n),
      .pa_valid(pa_valid),
      .pa_beat(pa_beat),
      .pa_data(pa_data),
      .orx_retune(tb.orx_retune),
      .orx_chain(tb.orx_chain),
      .orx_tune(tb.orx_tune),
      .orx_settle(tb.orx_settle),
      .s_axis_orx_tvalid(tb.s_axis_orx_tvalid),
      .s_axis_orx_tready(tb.s_axis_orx_tready),
      .s_axis_orx_tdata(tb.s_axis_orx_tdata),
      .s_axis_orx_tuser(tb.s_axis_orx_tuser),
      .cfg_delay(orx_delay),
      .cfg_fine_delay(orx_fine),
      .cfg_gain_third(orx_gain3),
      .cfg_gain_fifth(orx_gain5),
      .cfg_noise_dbfs(orx_noise),
      .cfg_seed(int'(seed)),
      .cmd_scale(cmd_scale),
      .cmd_stop(cmd_stop),
      .cmd_wrong_tag(cmd_wrong_tag),
      .cmd_extra_delay(cmd_extra_delay),
      .tune_count(orx_tunes),
      .tune_sample(orx_tune_sample),
      .tune_subband(orx_tune_subband),
      .out_index(orx_out_index),
      .out_tune(orx_out_tune),
      .contract_errors(orx_contract_errors),
      .starved(orx_starved)
  );

  // CYCLE COUNT AND RESET
  always @(posedge tb.clk_dp) cyc <= cyc + 1;

  initial begin
    tb.power_on_reset(RESET_CYCLES, RESET_CYCLES);
    @(posedge tb.clk_dp);
    anchor  = cyc;
    running = 1'b1;
    $fdisplay(fd_apb, "# anchor edge %0d", anchor);
  end

  // ORX CONTROL TRACE
  // The first cycle of every orx_retune pulse is logged with the control
  // outputs, and every change of the held outputs is logged apart, so the
  // checker can see that they only move at slot starts.
  bit            retune_prev = 1'b0;
  int            retune_len = 0;
  int            tuned_chain = -1;
  longint        tuned_cycle = 0;
  logic   [ 2:0] chain_prev = '0;
  logic   [15:0] tune_prev = '0;
  logic   [15:0] settle_prev = '0;
  longint        retunes = 0;

  always @(posedge tb.clk_dp) begin
    if (running) begin
      if (tb.orx_retune && !retune_prev) begin
        // the pulse rose on the edge before, which must be a rising clk_obs edge
        if (tb.clk_obs !== 1'b0) fail("orx_retune did not start on a rising clk_obs edge");
        $fdisplay(fd_ctl, "RETUNE %0d %0d %04h %0d %0d", rel(), tb.orx_chain, tb.orx_tune,
                  tb.orx_settle, tb.s_axis_tready[tb.orx_chain]);
        tuned_chain <= int'(tb.orx_chain);
        tuned_cycle <= rel();
        retunes <= retunes + 1;
      end
      if (tb.orx_retune) retune_len <= retune_len + 1;
      else if (retune_prev) begin
        if (retune_len != 2) fail($sformatf("orx_retune high for %0d cycles", retune_len));
        retune_len <= 0;
      end
      if (tb.orx_chain !== chain_prev || tb.orx_tune !== tune_prev || tb.orx_settle !== settle_prev)
        $fdisplay(fd_ctl, "HOLD %0d %0d %04h %0d", rel(), tb.orx_chain, tb.orx_tune, tb.orx_settle);
      if ($isunknown(
              {
                tb.orx_retune,
                tb.orx_chain,
                tb.orx_tune,
                tb.orx_settle,
                tb.irq,
                tb.s_axis_tready,
                tb.m_axis_tvalid
              }
          ))
        fail("control output unknown out of reset");
      retune_prev <= tb.orx_retune;
      chain_prev  <= tb.orx_chain;
      tune_prev   <= tb.orx_tune;
      settle_prev <= tb.orx_settle;
    end
  end

  // FAULTS
  // A fault acts while the ORx is tuned to a chain of the fault mask, so it
  // follows the owner of the observation path and never another chain.
  logic [N_CHAIN-1:0] fault_mask = '0;
  function automatic bit fault_now();
    return tuned_chain >= 0 && fault_mask[tuned_chain];
  endfunction

  function automatic longint since_tune();
    return rel() - tuned_cycle;
  endfunction

  always @(negedge tb.clk_dp) begin
    cmd_scale     <= (fault_kind == 1 && fault_now()) ? clip_scale : 1.0;
    cmd_wrong_tag <= fault_kind == 2 && fault_now() && since_tune() >= fault_after;
    cmd_stop      <= fault_kind == 3 && fault_now() && since_tune() >= fault_after;
  end

  function automatic bit stall_fault(int c);
    return fault_kind == 4 && fault_now() && tuned_chain == c && since_tune() >= fault_after &&
        since_tune() < fault_after + stall_len;
  endfunction

  // QUIET WINDOWS
  // Every chain runs clean around each slot start, so the owner's retune is
  // never held, and the owner stays clean from its retune to past the end of
  // its capture. Gaps and stalls fall everywhere else.
  function automatic bit quiet(int c);
    longint t;
    t = rel();
    if (traffic == 0) return 1'b1;
    for (int i = (next_bound > 0) ? next_bound - 1 : 0; i < n_bounds && i <= next_bound + 1; i++)
    if (t >= bounds[i] - quiet_pre && t < bounds[i] + quiet_post) return 1'b1;
    if (tuned_chain == c && t - tuned_cycle < protect_len) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge tb.clk_dp)
    if (running)
      while (next_bound < n_bounds && bounds[next_bound] + quiet_post <= rel()) next_bound++;

  // CHAIN TRAFFIC
  // Input data come from the carrier file at a different offset per chain and
  // advance only on accepted beats, so a chain's data sequence never depends
  // on another chain.
  longint data_idx[N_CHAIN];
  int in_gap[N_CHAIN];
  int in_burst[N_CHAIN];
  int out_stall[N_CHAIN];
  longint entered[N_CHAIN];
  longint valid_in[N_CHAIN];
  longint out_cnt[N_CHAIN];
  longint beat_q[N_CHAIN][$];
  bit hold_prev[N_CHAIN];
  logic [63:0] hold_data[N_CHAIN];
  bit rdy_prev[N_CHAIN];
  logic [N_CHAIN-1:0] s_axis_tready_q = '0;  // as sampled at the last edge

  initial begin
    for (int c = 0; c < N_CHAIN; c++) begin
      data_idx[c] = longint'(c) * 4099;
      in_gap[c] = 0;
      in_burst[c] = 0;
      out_stall[c] = 0;
      entered[c] = 0;
      valid_in[c] = 0;
      out_cnt[c] = 0;
      pa_in_beat[c] = 0;
      hold_prev[c] = 1'b0;
      rdy_prev[c] = 1'b0;
    end
  end

  function automatic logic [15:0] scale_component(logic [15:0] v);
    real r;
    r = $floor(real'($signed(v)) * amp_scale + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return 16'($rtoi(r));
  endfunction

  function automatic logic [31:0] sample_at(longint i);
    logic [31:0] w;
    w = carrier[int'(i%longint'(carrier_len))];
    if (amp_scale == 1.0) return w;
    return {scale_component(w[31:16]), scale_component(w[15:0])};
  endfunction

  // drive for the next edge
  always @(negedge tb.clk_dp) begin
    if (running) begin
      for (int c = 0; c < N_CHAIN; c++) begin
        // input: a valid beat is held until it is taken
        if (!(tb.s_axis_tvalid[c] && !s_axis_tready_q[c])) begin
          bit offer;
          if (quiet(c)) offer = 1'b1;
          else if (in_gap[c] > 0) begin
            offer = 1'b0;
            in_gap[c]--;
          end else if (in_burst[c] > 0) begin
            offer = 1'b1;
            in_burst[c]--;
          end else begin
            offer = 1'b1;
            in_burst[c] = rng_in[c].range(8, 600);
            in_gap[c] = rng_in[c].chance(20) ? rng_in[c].range(100, 1500) : rng_in[c].range(1, 40);
          end
          tb.s_axis_tvalid[c] <= offer;
          if (offer)
            tb.s_axis_tdata[64*c+:64] <= {sample_at(data_idx[c] + 1), sample_at(data_idx[c])};
          else tb.s_axis_tdata[64*c+:64] <= {rng_in[c].word(), rng_in[c].word()};
        end

        // output ready
        if (stall_fault(c) || (c == hold_chain && rel() >= hold_at && rel() < hold_at + hold_len))
          tb.m_axis_tready[c] <= 1'b0;
        else if (quiet(c)) begin
          tb.m_axis_tready[c] <= 1'b1;
          out_stall[c] = 0;
        end else if (out_stall[c] > 0) begin
          tb.m_axis_tready[c] <= 1'b0;
          out_stall[c]--;
        end else if (rng_out[c].chance(2)) begin
          out_stall[c] = rng_out[c].chance(30) ? rng_out[c].range(LAT + 8, 4 * LAT + 200) :
              rng_out[c].range(1, 6);
          tb.m_axis_tready[c] <= 1'b0;
        end else tb.m_axis_tready[c] <= rng_out[c].chance(90);

        pa_in_beat[c] = (beat_q[c].size() != 0) ? beat_q[c][0] : -1;
      end
    end
  end

  // sample at the edge
  always @(posedge tb.clk_dp) begin
    if (running) begin
      for (int c = 0; c < N_CHAIN; c++) begin
        if (tb.s_axis_tready[c] !== rdy_prev[c])
          $fdisplay(fd_rdy, "%0d %0d %0d", rel(), c, tb.s_axis_tready[c]);
        rdy_prev[c] = tb.s_axis_tready[c];
        if (tb.s_axis_tready[c]) begin
          if (tb.s_axis_tvalid[c]) begin
            beat_q[c].push_back(entered[c]);
            valid_in[c]++;
            data_idx[c] += 2;
          end
          entered[c]++;
        end

        // output handshake and stability
        if (tb.m_axis_tvalid[c] && tb.m_axis_tready[c]) begin
          if (beat_q[c].size() == 0)
            fail($sformatf("chain %0d: output beat with none accepted", c));
          else begin
            $fdisplay(fd_out[c], "%0d %0d %016h", beat_q[c][0], rel(), tb.m_axis_tdata[64*c+:64]);
            void'(beat_q[c].pop_front());
          end
          out_cnt[c]++;
        end
        if (hold_prev[c] && (!tb.m_axis_tvalid[c] || tb.m_axis_tdata[64*c+:64] !== hold_data[c]))
          fail($sformatf("chain %0d: m_axis changed while stalled", c));
        hold_prev[c] = tb.m_axis_tvalid[c] && !tb.m_axis_tready[c];
        hold_data[c] = tb.m_axis_tdata[64*c+:64];
      end
      s_axis_tready_q <= tb.s_axis_tready;
    end
  end

  // APB DRIVER
  // Script lines: AT <cycle> waits until the setup phase can be sampled at
  // that cycle (counted from the anchor edge), W <addr> <data> [strb],
  // R <addr>, FAULT <mask>, AMP <scale>, EXTRA <sub-band samples>,
  // HOLD <chain> <cycles> (output not ready from the next edge), END.
  task automatic apb(input bit write, input bit [15:0] addr, input bit [31:0] data,
                     input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                     output longint t_setup, output longint t_done);
    logic [2:0] prot;
    int wait_states;
    bit hung;
    prot = 3'($urandom_range(0, 7));
    tb.apb_access(write, addr, write ? data : 32'hdead_beef, write ? strb : 4'h0, prot, APB_HANG,
                  rdata, err, wait_states, hung);
    if (hung) fail($sformatf("APB access to %04h without pready", addr));
    t_done  = rel();
    t_setup = t_done - wait_states - 1;
    @(negedge tb.clk_dp);
  endtask

  // The bus is released only where the script waits for an edge or ends.
  initial begin
    int fd;
    string line;
    string op;
    longint at;
    bit [31:0] a;
    bit [31:0] d;
    bit [31:0] s;
    bit [31:0] rdata;
    bit err;
    longint t_setup;
    longint t_done;
    int n;
    int hold;
    real scale;
    wait (running);
    fd = $fopen(script_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", script_file);
    @(negedge tb.clk_dp);
    while ($fgets(
        line, fd
    ) != 0) begin
      op = "";
      n  = $sscanf(line, "%s", op);
      if (n != 1 || op[0] == "#") continue;
      if (op == "AT") begin
        if ($sscanf(line, "AT %d", at) != 1) $fatal(1, "bad line %s", line);
        // at a falling edge rel() already names the next rising edge
        if (rel() > at) fail($sformatf("script late for AT %0d", at));
        if (rel() < at) tb.apb_release();
        while (rel() < at) @(negedge tb.clk_dp);
      end else if (op == "W") begin
        if ($sscanf(line, "W %h %h %h", a, d, s) != 3) $fatal(1, "bad line %s", line);
        apb(1'b1, a[15:0], d, s[3:0], rdata, err, t_setup, t_done);
        $fdisplay(fd_apb, "W %0d %0d %04h %08h %01h %0d", t_setup, t_done, a[15:0], d, s[3:0], err);
      end else if (op == "R") begin
        if ($sscanf(line, "R %h", a) != 1) $fatal(1, "bad line %s", line);
        apb(1'b0, a[15:0], 32'd0, 4'h0, rdata, err, t_setup, t_done);
        $fdisplay(fd_apb, "R %0d %0d %04h %08h 0 %0d", t_setup, t_done, a[15:0], rdata, err);
      end else if (op == "FAULT") begin
        if ($sscanf(line, "FAULT %h", a) != 1) $fatal(1, "bad line %s", line);
        fault_mask = a[N_CHAIN-1:0];
        $fdisplay(fd_apb, "F %0d %0d %02h", rel(), rel(), a[7:0]);
      end else if (op == "EXTRA") begin
        if ($sscanf(line, "EXTRA %d", n) != 1) $fatal(1, "bad line %s", line);
        cmd_extra_delay = n;
        $fdisplay(fd_apb, "E %0d %0d %0d", rel(), rel(), n);
      end else if (op == "AMP") begin
        if ($sscanf(line, "AMP %f", scale) != 1) $fatal(1, "bad line %s", line);
        amp_scale = scale;
        $fdisplay(fd_apb, "A %0d %0d %f", rel(), rel(), scale);
      end else if (op == "HOLD") begin
        if ($sscanf(line, "HOLD %d %d", n, hold) != 2) $fatal(1, "bad line %s", line);
        hold_chain = n;
        hold_at = rel();
        hold_len = hold;
        $fdisplay(fd_apb, "H %0d %0d %0d %0d", rel(), rel(), n, hold);
      end else if (op == "END") begin
        break;
      end else $fatal(1, "unknown script line %s", line);
    end
    $fclose(fd);
    tb.apb_release();
    script_done = 1'b1;
  end

  // END OF RUN AND CYCLE WATCHDOG
  initial begin
    wait (running);
    while (rel() < run_cycles) @(posedge tb.clk_dp);
    if (!script_done) fail("cycle watchdog: script not finished at the end of the run");
    if (orx_contract_errors != 0) fail($sformatf("ORx contract errors %0d", orx_contract_errors));
    for (int c = 0; c < N_CHAIN; c++) begin
      $display("CHAIN %0d entered %0d valid %0d out %0d", c, entered[c], valid_in[c], out_cnt[c]);
      $fclose(fd_out[c]);
    end
    $display("RETUNES %0d ORX_TUNES %0d STARVED %0d", retunes, orx_tunes, orx_starved);
    $fclose(fd_apb);
    $fclose(fd_ctl);
    $fclose(fd_rdy);
    if (errors != 0) begin
      $display("TB FAIL %0d errors", errors);
      $fatal(1, "testbench errors");
    end
    $display("TB PASS");
    $finish;
  end

endmodule
