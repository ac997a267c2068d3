`timescale 1ps / 1ps

module fuj_tb_adapt #(
    parameter integer N_CHAIN = 2,
    parameter integer FRAME_SLOTS = 32,
    parameter integer CFR_EN = 0,
    parameter integer FIFTH_EN = 1,
    parameter integer FARROW_EN = 1
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer LAT = FUJ_LAT_CORE + ((CFR_EN != 0) ? FUJ_LAT_CFR : 0);
  localparam integer CARRIER_MAX = 65536;
  localparam integer APB_HANG = 2000;
  localparam integer POLL_EVERY = 256;
  localparam integer MEASURE_BEATS = 8192;  // 16,384 samples for the Welch estimate
  localparam integer ADAPT_CHAIN = 0;

  fuj_tb_harness #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FARROW_EN)
  ) tb ();

  // TEST SETTINGS
  string test_name = "loop";
  string out_dir = ".";
  string setup_file = "";
  string carrier_file = "dv/tests/cases/carrier_100m.hex";
  int unsigned seed = 1;
  longint watchdog = 2000000;
  int updates_wanted = 16;
  int measure_from = 0;  // first update count at which the PA output is recorded, 0 for none
  int measure_every = 8;
  int gap_at = 1500;  // cycles from the retune to the injected gap
  int record_streams = 0;
  int orx_on_grid = 0;
  logic [3:0] one_subband = 4'h1;  // sub-band of the single-sub-band sequences
  int stall_len = 8;  // cycles of the injected output stall
  real clip_scale = 32.0;  // ORx scale of a clipping slot

  // BENCH STATE
  longint cyc = 0;
  int errors = 0;
  int fd_slots;
  int fd_in;
  int fd_orx;
  int fd_events;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cyc, msg);
    if (fd_events != 0) $fwrite(fd_events, "error %0d %s\n", cyc, msg);
  endfunction

  always @(posedge tb.clk_dp) begin
    cyc <= cyc + 1;
    if (cyc == watchdog) begin
      $display("ERROR cycle %0d: watchdog, the test did not finish", cyc);
      $fatal(1, "watchdog");
    end
  end

  // CARRIER
  logic [31:0] carrier[CARRIER_MAX];
  int carrier_len = 0;

  task automatic load_carrier();
    int fd;
    string line;
    logic [31:0] word;
    fd = $fopen(carrier_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", carrier_file);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 8 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) != 1) $fatal(1, "bad carrier line %s", line);
      if (carrier_len >= CARRIER_MAX) $fatal(1, "carrier longer than %0d samples", CARRIER_MAX);
      carrier[carrier_len] = word;
      carrier_len++;
    end
    $fclose(fd);
    if (carrier_len < 2 || carrier_len % 2 != 0)
      $fatal(1, "carrier %s: odd or empty", carrier_file);
  endtask

  // CHAIN STREAMS
  // entered[] counts the beats that entered each chain since the datapath
  // reset, which is the beat index of the specification. out_q holds the
  // indices of the valid beats still inside the chain, in order.
  longint entered[N_CHAIN];
  longint entered_q[N_CHAIN];  // beats entered before this edge, for other processes
  longint data_pos[N_CHAIN];
  longint out_q[N_CHAIN][$];
  longint out_head[N_CHAIN];
  bit in_idle_req[N_CHAIN];  // one idle beat at the next entering cycle
  int out_stall_left[N_CHAIN];  // cycles with m_axis_tready low
  logic [N_CHAIN-1:0] pa_valid;
  logic [64*N_CHAIN-1:0] pa_beat;
  logic [64*N_CHAIN-1:0] pa_data;
  logic [N_CHAIN-1:0] pa_out_valid;
  logic [64*N_CHAIN-1:0] pa_out_beat;
  logic [64*N_CHAIN-1:0] pa_out_data;
  longint idle_beats_sent = 0;
  longint record_until = 0;
  longint slot_len = FUJ_SLOT_LEN_DEF;
  longint stall_cycles_sent = 0;
  bit log_stalls = 0;  // write every stalled output cycle of the adapting chain

  function automatic logic [63:0] carrier_beat(int c, longint pos);
    longint i;
    i = (2 * pos + 5000 * c) % carrier_len;
    return {carrier[int'((i+1)%carrier_len)], carrier[int'(i)]};
  endfunction

  initial begin
    for (int c = 0; c < N_CHAIN; c++) begin
      entered[c] = 0;
      entered_q[c] = 0;
      data_pos[c] = 0;
      out_head[c] = -1;
      in_idle_req[c] = 0;
      out_stall_left[c] = 0;
    end
  end

  always @(posedge tb.clk_dp or negedge tb.rst_dp_n) begin
    if (!tb.rst_dp_n) begin
      for (int c = 0; c < N_CHAIN; c++) begin
        entered[c] = 0;
        entered_q[c] <= 0;
        out_q[c].delete();
        out_head[c] <= -1;
      end
      tb.s_axis_tvalid <= '0;
      tb.m_axis_tready <= '0;
    end else begin
      for (int c = 0; c < N_CHAIN; c++) begin
        if (log_stalls && c == ADAPT_CHAIN && tb.m_axis_tvalid[c] && !tb.m_axis_tready[c])
          $fwrite(
              fd_events,
              "stall %0d beat %0d\n",
              cyc,
              (out_q[c].size() != 0) ? out_q[c][0] : longint'(-1)
          );
        if (tb.m_axis_tvalid[c] && tb.m_axis_tready[c]) begin
          if (out_q[c].size() == 0)
            fail($sformatf("chain %0d put out a beat that never entered", c));
          else void'(out_q[c].pop_front());
        end
        if (tb.s_axis_tready[c]) begin
          if (tb.s_axis_tvalid[c]) begin
            out_q[c].push_back(entered[c]);
            if (record_streams != 0 && c == ADAPT_CHAIN && (cyc < 20000 || cyc < record_until))
              $fwrite(fd_in, "%0d %0d %016h\n", cyc, entered[c], tb.s_axis_tdata[64*c+:64]);
            data_pos[c]++;
          end
          entered[c]++;
        end
        out_head[c]  <= (out_q[c].size() != 0) ? out_q[c][0] : -1;
        entered_q[c] <= entered[c];

        // next offer, held until it enters
        if (tb.s_axis_tready[c] || !tb.s_axis_tvalid[c]) begin
          if (in_idle_req[c] && tb.s_axis_tvalid[c]) begin
            tb.s_axis_tvalid[c] <= 1'b0;
            in_idle_req[c] = 0;
            idle_beats_sent++;
          end else begin
            tb.s_axis_tvalid[c] <= 1'b1;
            tb.s_axis_tdata[64*c+:64] <= carrier_beat(c, data_pos[c]);
          end
        end
        if (out_stall_left[c] > 0) begin
          tb.m_axis_tready[c] <= 1'b0;
          out_stall_left[c]--;
          stall_cycles_sent++;
        end else begin
          tb.m_axis_tready[c] <= 1'b1;
        end
      end
    end
  end

  // PA MODELS
  for (genvar c = 0; c < N_CHAIN; c++) begin : g_pa
    assign pa_valid[c] = tb.m_axis_tvalid[c] && tb.m_axis_tready[c];
    assign pa_beat[64*c+:64] = 64'(out_head[c]);
    assign pa_data[64*c+:64] = tb.m_axis_tdata[64*c+:64];

    fuj_pa_model u_pa (
        .clk(tb.clk_dp),
        .in_valid(pa_valid[c]),
        .in_beat(pa_beat[64*c+:64]),
        .in_data(pa_data[64*c+:64]),
        .out_valid(pa_out_valid[c]),
        .out_beat(pa_out_beat[64*c+:64]),
        .out_data(pa_out_data[64*c+:64])
    );
  end

  // PA OUTPUT RECORDING
  // The PA model registers its beat once, so its output trails pa_data by a
  // cycle. The recorder writes the PA input of the same beat beside it.
  logic [64*N_CHAIN-1:0] pa_data_d;
  always @(posedge tb.clk_dp) pa_data_d <= pa_data;

  int fd_pa = 0;
  longint pa_record_left = 0;
  longint pa_record_last = -1;
  longint pa_record_gaps = 0;

  always @(posedge tb.clk_dp) begin
    longint beat;
    if (pa_record_left > 0 && pa_out_valid[ADAPT_CHAIN]) begin
      beat = longint'(pa_out_beat[64*ADAPT_CHAIN+:64]);
      if (pa_record_last >= 0 && beat != pa_record_last + 1) pa_record_gaps++;
      pa_record_last = beat;
      $fwrite(fd_pa, "%0d %016h %016h\n", beat, pa_out_data[64*ADAPT_CHAIN+:64],
              pa_data_d[64*ADAPT_CHAIN+:64]);
      pa_record_left--;
    end
  end


  task automatic record_pa(string name);
    fd_pa = $fopen($sformatf("%s/%s", out_dir, name), "w");
    if (fd_pa == 0) $fatal(1, "cannot open %s/%s", out_dir, name);
    pa_record_last = -1;
    pa_record_gaps = 0;
    pa_record_left = MEASURE_BEATS;
    while (pa_record_left > 0) @(posedge tb.clk_dp);
    @(posedge tb.clk_dp);
    $fclose(fd_pa);
    fd_pa = 0;
    if (pa_record_gaps != 0)
      fail($sformatf("%s: %0d gaps in the recorded PA output", name, pa_record_gaps));
  endtask

  // ORX MODEL
  int orx_delay = 3;
  int orx_fine = 0;
  real orx_gain_third = 1.0;
  real orx_gain_fifth = 8.0;
  real orx_noise = -80.0;
  real orx_scale = 1.0;
  bit orx_stop = 0;
  bit orx_wrong_tag = 0;
  int orx_extra_delay = 0;
  int orx_tune_count;
  longint orx_tune_sample;
  int orx_tune_subband;
  longint orx_out_index;
  int orx_out_tune;
  int orx_contract_errors;
  longint orx_starved;

  fuj_orx_model #(
      .N_CHAIN(N_CHAIN)
  ) u_orx (
      .clk_dp(tb.clk_dp),
      .clk_obs(tb.clk_obs),
      .rst_obs_n(tb.rst_obs_n),
      .pa_valid(pa_out_valid),
      .pa_beat(pa_out_beat),
      .pa_data(pa_out_data),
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
      .cfg_gain_third(orx_gain_third),
      .cfg_gain_fifth(orx_gain_fifth),
      .cfg_noise_dbfs(orx_noise),
      .cfg_seed(int'(seed)),
      .cmd_scale(orx_scale),
      .cmd_stop(orx_stop),
      .cmd_wrong_tag(orx_wrong_tag),
      .cmd_extra_delay(orx_extra_delay),
      .tune_count(orx_tune_count),
      .tune_sample(orx_tune_sample),
      .tune_subband(orx_tune_subband),
      .out_index(orx_out_index),
      .out_tune(orx_out_tune),
      .contract_errors(orx_contract_errors),
      .starved(orx_starved)
  );

  // ORX RECORDING
  // After retune number orx_watch_retune, orx_watch_seen takes the cycle of
  // the first settled sample accepted at the port with the tag orx_watch_tag.
  // A sample is settled when it is accepted on clk_obs edge orx_settle + 1
  // after the tuning edge or later, and cyc is read here one cycle before the
  // cycle that the accepting edge starts.
  longint orx_accepted = 0;
  int orx_watch_retune = -1;
  logic [4:0] orx_watch_tag = '0;
  longint orx_watch_from = -1;
  longint orx_watch_seen = -1;

  always @(posedge tb.clk_obs) begin
    if (tb.s_axis_orx_tvalid && tb.s_axis_orx_tready) begin
      if (orx_watch_from >= 0 && orx_watch_seen < 0 &&
          cyc >= orx_watch_from + 2 * longint'(tb.orx_settle) + 3 &&
          tb.s_axis_orx_tuser == orx_watch_tag)
        orx_watch_seen = cyc;
      if (record_streams != 0 && cyc < record_until)
        $fwrite(
            fd_orx,
            "%0d %0d %0d %0d %08h %02h\n",
            cyc,
            orx_accepted,
            orx_out_tune,
            orx_out_index,
            tb.s_axis_orx_tdata,
            tb.s_axis_orx_tuser
        );
      orx_accepted++;
    end
  end

  // RETUNE MONITOR
  // The beat that enters in the first cycle of the pulse fixes the latched
  // NCO phase. The ORx model reports its own mixer origin n_a on the tuning
  // edge, and the loop phase in NORM_GAIN assumes n_r - n_a = 2 L + 1.
  bit retune_prev = 0;
  bit check_retune_spacing = 1;  // cleared by sequences that move the retune in its slot
  longint retune_cyc[$];
  longint retune_beat[$];
  int retunes = 0;
  int tune_checked = 0;

  always @(posedge tb.clk_dp) begin
    if (tb.rst_dp_n && tb.orx_retune && !retune_prev) begin
      if (!tb.s_axis_tready[tb.orx_chain])
        fail("orx_retune rose in a cycle in which the owner enters no beat");
      if (check_retune_spacing && retune_cyc.size() != 0) begin
        longint spacing;
        spacing = (cyc - retune_cyc[$]) % slot_len;
        if (spacing > 8 && spacing < slot_len - 8)
          fail($sformatf(
               "retune %0d cycles after a slot boundary, the slot length is %0d", spacing, slot_len
               ));
      end
      if (retunes == orx_watch_retune) orx_watch_from = cyc;
      retune_cyc.push_back(cyc);
      retune_beat.push_back(entered_q[tb.orx_chain]);
      $fwrite(fd_events, "retune %0d chain %0d beat %0d tune %04h settle %0d fine %0d\n", cyc,
              tb.orx_chain, entered_q[tb.orx_chain], tb.orx_tune, tb.orx_settle,
              (orx_on_grid != 0) ? int'((2 * entered_q[tb.orx_chain] + 3) % 4) : orx_fine);
      retunes++;
      if (tb.orx_chain == 3'(ADAPT_CHAIN)) record_until = cyc + 24000;

      // the ORx on the chain's sub-band grid, so that the loop delay is a whole sub-band sample
      if (orx_on_grid != 0) orx_fine <= int'((2 * entered_q[tb.orx_chain] + 3) % 4);
    end
    retune_prev <= tb.orx_retune;
    if (!tb.rst_dp_n && (tb.orx_retune || tb.orx_chain != 0 || tb.orx_tune != 0 || tb.orx_settle != 0))
      fail($sformatf(
           "ORx outputs not low in a datapath reset: retune %0d chain %0d tune %04h settle %0d",
           tb.orx_retune,
           tb.orx_chain,
           tb.orx_tune,
           tb.orx_settle
           ));
    if (orx_tune_count > tune_checked && retune_beat.size() >= orx_tune_count) begin
      longint k;
      k = 2 * retune_beat[orx_tune_count-1] - orx_tune_sample;
      $fwrite(fd_events, "tuned %0d n_a %0d offset %0d\n", orx_tune_count, orx_tune_sample, k);
      if (k != 2 * LAT + 1)
        fail($sformatf(
             "ORx mixer origin %0d samples before the retune beat, calibration assumes %0d",
             k,
             2 * LAT + 1
             ));
      tune_checked = orx_tune_count;
    end
  end

  // RETUNE EDGE CHECK
  // clk_obs toggles only on rising clk_dp edges, so it is high in the middle
  // of exactly the cycles that a rising clk_obs edge starts.
  a_retune_on_obs_edge :
  assert property (@(negedge tb.clk_dp) disable iff (!tb.rst_dp_n || tb.clk_offset != 0) $rose(
      tb.orx_retune
  ) |-> tb.clk_obs)
  else fail("orx_retune rose in a cycle that no rising clk_obs edge starts");

  // APB MASTER
  // One process makes every bus access, and apb_access hands it the request
  // and waits for it in the same time step. Otherwise the harness task is
  // inlined at each of about 800 call sites, into one C++ coroutine of over
  // 200,000 lines that holds up the compile.
  longint apb_start_cyc;
  int apb_wait_states;
  bit apb_busy = 0;
  bit apb_req_write;
  logic [15:0] apb_req_addr;
  logic [31:0] apb_req_wdata;
  logic [3:0] apb_req_strb;
  logic [31:0] apb_rsp_data;
  bit apb_rsp_err;

  initial begin
    bit hung;
    forever begin
      wait (apb_busy);
      tb.apb_access(apb_req_write, apb_req_addr, apb_req_wdata, apb_req_strb, 3'd0, APB_HANG,
                    apb_rsp_data, apb_rsp_err, apb_wait_states, hung);
      if (hung) $fatal(1, "APB access to %04h has no pready", apb_req_addr);
      $fwrite(fd_events, "apb %s %0d %04h %08h %0d %0d\n", apb_req_write ? "W" : "R", cyc,
              apb_req_addr, apb_req_write ? apb_req_wdata : apb_rsp_data, apb_rsp_err,
              apb_wait_states);
      tb.apb_release();
      @(posedge tb.clk_dp);
      apb_busy = 0;
    end
  end

  task automatic apb_access(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    if (apb_busy) $fatal(1, "bench: two APB accesses at once");
    apb_start_cyc = cyc;
    apb_req_write = write;
    apb_req_addr = addr;
    apb_req_wdata = wdata;
    apb_req_strb = write ? strb : 4'h0;
    apb_busy = 1;
    wait (!apb_busy);
    rdata = apb_rsp_data;
    err = apb_rsp_err;
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, data, 4'hf, rdata, err);
    if (err) fail($sformatf("write of %08h to %04h ended with pslverr", data, addr));
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("read of %04h ended with pslverr", addr));
  endtask

  function automatic logic [15:0] chain_addr(int c, logic [11:0] offset);
    return 16'(32'h1000 * (c + 1)) | 16'(offset);
  endfunction

  task automatic read48(logic [15:0] addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(addr, low);
    apb_read(addr + 16'd4, high);
    value = longint'({high[15:0], low});
  endtask

  // SETUP SCRIPT
  // "w addr data" is an APB write that must succeed, "orx name value" sets
  // the ORx model.
  task automatic run_setup();
    int fd;
    string line;
    string key;
    string name;
    logic [31:0] addr;
    logic [31:0] data;
    real value;
    int lines;
    if (setup_file == "") $fatal(1, "+SETUP=<file> missing");
    fd = $fopen(setup_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", setup_file);
    lines = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      key = "";
      void'($sscanf(line, "%s", key));
      if (key == "w") begin
        if ($sscanf(line, "w %h %h", addr, data) != 2) $fatal(1, "setup: bad line %s", line);
        apb_write(addr[15:0], data);
      end else if (key == "orx") begin
        if ($sscanf(line, "orx %s %f", name, value) != 2) $fatal(1, "setup: bad line %s", line);
        case (name)
          "delay": orx_delay = int'(value);
          "gain_third": orx_gain_third = value;
          "gain_fifth": orx_gain_fifth = value;
          "noise": orx_noise = value;
          "on_grid": orx_on_grid = int'(value);
          "fine": orx_fine = int'(value);
          default: $fatal(1, "setup: unknown ORx setting %s", name);
        endcase
      end else begin
        $fatal(1, "setup: unknown line %s", line);
      end
      lines++;
    end
    $fclose(fd);
    $display("setup: %0d lines from %s", lines, setup_file);
  endtask

  // SLOT MONITOR
  // SCHED_STATUS is polled often enough to see every slot. When the slot
  // index moves, the adapting chain's outcome and sub-band registers are
  // read and logged.
  typedef struct {
    int index;
    int outcome;
    int subband;
    bit valid;
    longint res;
    longint energy;
    int updates;
    longint start_cyc;
    bit own;  // SCHED_STATUS named the adapting chain as owner during the slot
  } slot_t;

  string outcome_name[16];
  slot_t slots[$];
  int last_slot_index = -1;
  longint last_slot_cyc = -1;
  int updates_seen = 0;
  int overruns = 0;
  bit overrun_expected = 0;

  initial begin
    outcome_name[0]  = "UPDATE";
    outcome_name[1]  = "IDLE";
    outcome_name[2]  = "ORX_LOST";
    outcome_name[3]  = "STREAM_GAP";
    outcome_name[4]  = "RECONFIG";
    outcome_name[5]  = "LOW_SIGNAL";
    outcome_name[6]  = "ORX_TIMEOUT";
    outcome_name[7]  = "ORX_TAG";
    outcome_name[8]  = "ORX_CLIP";
    outcome_name[9]  = "ALIGN_FAIL";
    outcome_name[10] = "SOLVE_FAIL";
    outcome_name[11] = "NORM_FAIL";
    outcome_name[12] = "OVERRUN";
    outcome_name[13] = "ROLLBACK";
    outcome_name[14] = "code 14";
    outcome_name[15] = "code 15";
  end

  // Waits for the next slot boundary and returns the record of the slot that
  // ended, read from the adapting chain's registers.
  task automatic next_slot_run(output slot_t s);
    logic [31:0] status;
    logic [31:0] word;
    int index;
    longint spacing;
    bit own;
    own = 0;
    forever begin
      repeat (POLL_EVERY) @(posedge tb.clk_dp);
      apb_read(16'(FUJ_RG_SCHED_STATUS), status);
      index = int'(status[12:8]);
      if (last_slot_index < 0) begin
        last_slot_index = index;
        last_slot_cyc   = cyc;
        continue;
      end
      if (index != last_slot_index) break;
      if (status[19] && status[18:16] == 3'(ADAPT_CHAIN)) own = 1;
      if (cyc - last_slot_cyc > slot_len + 4 * POLL_EVERY)
        fail($sformatf(
             "slot %0d has run %0d cycles, SLOT_LEN is %0d", index, cyc - last_slot_cyc, slot_len));
    end
    spacing = cyc - last_slot_cyc;
    last_slot_index = index;
    last_slot_cyc = cyc;
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_LAST_OUTCOME), word);
    s.index = slots.size();
    s.outcome = int'(word[3:0]);
    s.subband = int'(word[5:4]);
    s.valid = word[8];
    s.start_cyc = cyc - spacing;
    s.own = own;
    read48(chain_addr(ADAPT_CHAIN, FUJ_RC_RES_POWER + 12'(8 * s.subband)), s.res);
    read48(chain_addr(ADAPT_CHAIN, FUJ_RC_REF_ENERGY + 12'(8 * s.subband)), s.energy);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_UPDATE_CNT + 12'(4 * s.subband)), word);
    s.updates = int'(word);
    slots.push_back(s);
    if (own && s.valid && s.outcome == int'(FUJ_OUT_OVERRUN) && !overrun_expected) begin
      overruns++;
      fail($sformatf("slot %0d of sub-band %0d ended with OVERRUN", s.index, s.subband));
    end
    if (own && s.valid && s.outcome == int'(FUJ_OUT_UPDATE)) updates_seen++;
    if (own)
      $display(
          "slot %0d: %s, sub-band %0d, residual %0d, reference energy %0d, ratio %e, updates %0d",
          s.index,
          s.valid ? outcome_name[s.outcome] : "no outcome",
          s.subband,
          s.res,
          s.energy,
          (s.energy != 0) ? real'(s.res) / real'(s.energy) : 0.0,
          s.updates
      );
    $fwrite(
        fd_slots,
        "slot %0d cycle %0d own %0d outcome %0d valid %0d subband %0d res %0d energy %0d updates %0d\n",
        s.index, cyc, own, s.outcome, s.valid, s.subband, s.res, s.energy, s.updates);
  endtask

  // SEQUENCES
  task automatic reset_both();
    tb.power_on_reset(8, 8);
    repeat (64) @(posedge tb.clk_dp);
  endtask

  task automatic set_bypass(bit bypass);
    logic [31:0] status;
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_FWD_CTRL), {31'd0, bypass});
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    $fwrite(fd_events, "commit %0d bypass %0d\n", cyc, bypass);
    do apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status); while (status[0]);

    // the correction is unspecified for 32 beats around the boundary
    repeat (LAT + 64) @(posedge tb.clk_dp);
  endtask

  task automatic set_adapt(bit enable, logic [3:0] subbands);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_CTRL), {24'd0, subbands, 3'd0, enable});
    $fwrite(fd_events, "ctrl %0d adapt %0d subbands %1h\n", cyc, enable, subbands);
  endtask

  // Word 12 holds the bank's shift where the build has one; a pslverr there reads as no shift.
  // Loops around bus accesses are kept as loops, so that the generated code
  // holds one copy of the access per loop.
  task automatic read_bank(int subband, int bank, output logic [31:0] words[13]);
    bit err;
    /*verilator unroll_disable*/
    for (int i = 0; i < 12; i++)
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * subband + 64 * bank + 4 * i)),
               words[i]);
    apb_access(1'b0, chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * subband + 64 * bank + 48)),
               32'h0, 4'h0, words[12], err);
    if (err) words[12] = 32'hffff_ffff;
  endtask

  task automatic dump_banks(string tag);
    logic [31:0] words  [13];
    logic [31:0] status;
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    $fwrite(fd_events, "status %s %0d %08h\n", tag, cyc, status);
    /*verilator unroll_disable*/
    for (int sb = 0; sb < 4; sb++) begin
      /*verilator unroll_disable*/
      for (int k = 0; k < 2; k++) begin
        read_bank(sb, k, words);
        $fwrite(fd_events, "bank %s %0d %0d", tag, sb, k);
        for (int i = 0; i < 13; i++) $fwrite(fd_events, " %08h", words[i]);
        $fwrite(fd_events, "\n");
      end
    end
  endtask

  // Reads what a slot may change and writes it to the event log, so that
  // two snapshots can be compared.
  typedef struct {
    logic [31:0] banks[4][2][13];
    logic [31:0] delay[4];
    longint res[4];
    longint energy[4];
    logic [31:0] updates[4];
    logic [31:0] fail_cnt;
    logic [31:0] status;
  } snapshot_t;

  task automatic snapshot_run(string tag, output snapshot_t snap);
    logic [31:0] words[13];
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), snap.status);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_FAIL_CNT), snap.fail_cnt);
    $fwrite(fd_events, "status %s %0d %08h fail %0d\n", tag, cyc, snap.status, snap.fail_cnt);
    /*verilator unroll_disable*/
    for (int sb = 0; sb < 4; sb++) begin
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_DELAY + 12'(4 * sb)), snap.delay[sb]);
      read48(chain_addr(ADAPT_CHAIN, FUJ_RC_RES_POWER + 12'(8 * sb)), snap.res[sb]);
      read48(chain_addr(ADAPT_CHAIN, FUJ_RC_REF_ENERGY + 12'(8 * sb)), snap.energy[sb]);
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_UPDATE_CNT + 12'(4 * sb)), snap.updates[sb]);
      $fwrite(fd_events, "subband %s %0d %0d delay %08h res %0d energy %0d updates %0d\n", tag,
              cyc, sb, snap.delay[sb], snap.res[sb], snap.energy[sb], snap.updates[sb]);
      /*verilator unroll_disable*/
      for (int k = 0; k < 2; k++) begin
        read_bank(sb, k, words);
        $fwrite(fd_events, "bank %s %0d %0d %0d", tag, cyc, sb, k);
        for (int i = 0; i < 13; i++) begin
          snap.banks[sb][k][i] = words[i];
          $fwrite(fd_events, " %08h", words[i]);
        end
        $fwrite(fd_events, "\n");
      end
    end
  endtask

  // SLOT AND SNAPSHOT SERVICE
  // The two readers run in a process of their own for the same reason as the
  // APB master, and the caller waits for them in the same time step.
  int service_cmd = 0;  // 1 next_slot, 2 snapshot
  string service_tag;
  slot_t service_slot;
  snapshot_t service_snap;

  initial begin
    forever begin
      wait (service_cmd != 0);
      if (service_cmd == 1) next_slot_run(service_slot);
      else snapshot_run(service_tag, service_snap);
      service_cmd = 0;
    end
  end

  task automatic next_slot(output slot_t s);
    if (service_cmd != 0) $fatal(1, "bench: two service calls at once");
    service_cmd = 1;
    wait (service_cmd == 0);
    s = service_slot;
  endtask

  task automatic snapshot(string tag, output snapshot_t snap);
    if (service_cmd != 0) $fatal(1, "bench: two service calls at once");
    service_tag = tag;
    service_cmd = 2;
    wait (service_cmd == 0);
    snap = service_snap;
  endtask

  function automatic int snapshot_diff(snapshot_t a, snapshot_t b);
    int n;
    n = 0;
    if (a.fail_cnt != b.fail_cnt) n++;
    for (int sb = 0; sb < 4; sb++) begin
      if (a.delay[sb] != b.delay[sb] || a.res[sb] != b.res[sb] || a.energy[sb] != b.energy[sb] ||
          a.updates[sb] != b.updates[sb])
        n++;
      for (int k = 0; k < 2; k++)
      for (int i = 0; i < 13; i++) if (a.banks[sb][k][i] != b.banks[sb][k][i]) n++;
    end
    return n;
  endfunction

  // next slot that the adapting chain owned
  task automatic next_own_slot(output slot_t s, input int limit);
    int n;
    n = 0;
    do begin
      next_slot(s);
      n++;
      if (n > limit) $fatal(1, "no slot of chain %0d in %0d slots", ADAPT_CHAIN, limit);
    end while (!s.own);
  endtask

  task automatic wait_retune(output longint at);
    int start_count;
    start_count = retunes;
    while (retunes == start_count) @(posedge tb.clk_dp);
    at = cyc;
  endtask

  // The next retune that tunes the ORx to the adapting chain
  task automatic wait_own_retune(output longint at);
    wait_retune(at);
    while (tb.orx_chain != 3'(ADAPT_CHAIN)) wait_retune(at);
  endtask

  // The first retune of the adapting chain, which must fall in the wait of
  // its first owned slot after reset
  task automatic wait_first_own_retune(output longint at);
    wait_own_retune(at);
    if (at < slot_start(FRAME_SLOTS) || at > slot_start(FRAME_SLOTS) + 256)
      $fatal(1, "bench: first retune in cycle %0d, outside the first owned slot", at);
  endtask

  task automatic expect_outcome(slot_t s, int outcome);
    if (!s.valid || s.outcome != outcome)
      fail($sformatf(
           "slot %0d ended with %s, expected %s",
           s.index,
           s.valid ? outcome_name[s.outcome] : "no outcome",
           outcome_name[outcome]
           ));
  endtask

  function automatic real ratio(slot_t s);
    return (s.energy != 0) ? real'(s.res) / real'(s.energy) : 0.0;
  endfunction

  task automatic seq_loop(logic [3:0] subbands);
    slot_t s;
    int slot_count;
    int own_count;
    int measured_at;
    bit enabled;
    bit want;
    set_bypass(1'b1);
    record_pa("pa_bypass.txt");
    set_bypass(1'b0);
    set_adapt(1'b1, subbands);
    enabled = 1;
    slot_count = 0;
    own_count = 0;
    measured_at = -1;

    // ADAPT_EN is cleared during the slot that can make the last update and set again when
    // that slot fails, so no update beyond the wanted number is made.
    while (updates_seen < updates_wanted && own_count < 2 * updates_wanted + 8) begin
      logic [31:0] status;
      next_slot(s);
      slot_count++;
      if (s.own) own_count++;
      if (updates_seen >= updates_wanted) break;

      // The recording ends long before the slot's solve, so it sees one set.
      if (measure_from > 0 && updates_seen >= measure_from && updates_seen != measured_at &&
          (updates_seen - measure_from) % measure_every == 0) begin
        record_pa($sformatf("pa_u%0d.txt", updates_seen));
        measured_at = updates_seen;
      end

      // a quarantined chain owns no more slots
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
      if (status[2]) begin
        fail($sformatf("chain quarantined after %0d updates in %0d slots", updates_seen, own_count
             ));
        break;
      end
      want = !(updates_seen == updates_wanted - 1 && enabled);
      if (want != enabled) begin
        set_adapt(want, subbands);
        enabled = want;
      end
    end
    if (enabled) set_adapt(1'b0, subbands);
    next_slot(s);
    if (updates_seen < updates_wanted)
      fail($sformatf("%0d updates in %0d slots, %0d wanted", updates_seen, own_count, updates_wanted
           ));
    $display("updates %0d in %0d slots of the chain", updates_seen, own_count);
    dump_banks("final");
    record_pa("pa_dpd.txt");
  endtask

  // Slots recorded for the reference model, with the banks after each.
  task automatic seq_slot(int count);
    slot_t s;
    snapshot_t snap;
    set_adapt(1'b1, 4'hf);
    snapshot("before", snap);
    /*verilator unroll_disable*/
    for (int i = 0; i < count; i++) begin
      next_own_slot(s, 64);
      if (i == count - 1) set_adapt(1'b0, 4'hf);
      snapshot($sformatf("after%0d", i), snap);

      // chain output with the new coefficients, for the forward-path check
      if (i == 0) record_pa("pa_after0.txt");
    end
  endtask

  // OP-3: from c = 0, one update lowers the residual ratio by about (1 - mu)^2.
  task automatic seq_op3();
    slot_t first;
    slot_t second;
    real   fall;
    set_adapt(1'b1, one_subband);
    next_own_slot(first, 64);
    next_own_slot(second, 64);
    set_adapt(1'b0, one_subband);
    expect_outcome(first, FUJ_OUT_UPDATE);
    fall = ratio(second) / ratio(first);
    $display("OP-3: residual ratio %e before, %e after one update, fall %.2f dB, expected %.2f dB",
             ratio(first), ratio(second), 10.0 * $log10(fall), 20.0 * $log10(0.5));
    $fwrite(fd_events, "figure op3 %e %e\n", ratio(first), ratio(second));
  endtask

  // LE-1: an idle beat or an output stall during the capture.
  task automatic seq_gap(bit stall);
    slot_t s;
    snapshot_t snap_before;
    snapshot_t snap_after;
    longint at;
    snapshot("before", snap_before);
    set_adapt(1'b1, 4'hf);
    wait_own_retune(at);
    set_adapt(1'b0, 4'hf);
    while (cyc < at + gap_at) @(posedge tb.clk_dp);
    if (stall) out_stall_left[ADAPT_CHAIN] = 8;
    else in_idle_req[ADAPT_CHAIN] = 1;
    $fwrite(fd_events, "inject %0d %s\n", cyc, stall ? "stall" : "idle");
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_STREAM_GAP);
    snapshot("after", snap_after);
    if (snapshot_diff(snap_before, snap_after) != 0)
      fail($sformatf(
           "%0d coefficient, delay or residual fields changed in a STREAM_GAP slot",
           snapshot_diff(
               snap_before, snap_after
           )
           ));
  endtask

  // OP-2: slots of one sub-band a frame apart, residual falls every update.
  task automatic seq_op2(int count);
    slot_t s;
    real   last;
    last = -1.0;
    set_adapt(1'b1, one_subband);
    /*verilator unroll_disable*/
    for (int i = 0; i < count; i++) begin
      next_own_slot(s, 64);
      expect_outcome(s, FUJ_OUT_UPDATE);
      $fwrite(fd_events, "figure op2 %0d %e\n", i, ratio(s));
      if (last >= 0.0 && !(ratio(s) < last))
        fail($sformatf("residual ratio %e after update %0d did not fall below %e", ratio(s), i, last
             ));
      last = ratio(s);
    end
    set_adapt(1'b0, one_subband);
  endtask

  // BU-4: two slots of L3 at a nominal delay with the ORx delay set to match.
  task automatic seq_delay();
    slot_t first;
    slot_t second;
    snapshot_t snap;
    snapshot("before", snap);
    set_adapt(1'b1, one_subband);
    next_own_slot(first, 64);
    snapshot("after0", snap);
    next_own_slot(second, 64);
    set_adapt(1'b0, one_subband);
    snapshot("after1", snap);
    $display("BU-4: residual ratio %e then %e", ratio(first), ratio(second));
    $fwrite(fd_events, "figure bu4 %e %e\n", ratio(first), ratio(second));
  endtask

  // ID read whose setup phase is the first cycle after a reset ends
  task automatic first_cycle_read(string what);
    logic [31:0] data;
    bit err;
    apb_access(1'b0, 16'(FUJ_RG_ID), 32'h0, 4'h0, data, err);
    $fwrite(fd_events, "first_cycle %s %0d %08h %0d %0d\n", what, apb_start_cyc, data, err,
            apb_wait_states);
    if (err || data != FUJ_RM_ID_VALUE || apb_wait_states != 2)
      fail($sformatf(
           "ID read in the first cycle after the %s reset: %08h, pslverr %0d, %0d wait states",
           what,
           data,
           err,
           apb_wait_states
           ));
  endtask

  // Observation reset in mid-slot: ORX_LOST, not counted, nothing changed.
  task automatic seq_reset_obs();
    slot_t s;
    snapshot_t snap_before;
    snapshot_t snap_after;
    longint at;
    snapshot("before", snap_before);
    set_adapt(1'b1, 4'hf);
    wait_retune(at);
    set_adapt(1'b0, 4'hf);
    while (cyc < at + 1500) @(posedge tb.clk_dp);
    #333;
    tb.rst_obs_n = 1'b0;
    $fwrite(fd_events, "obs_reset %0d\n", cyc);
    repeat (100) @(posedge tb.clk_dp);
    #333;
    tb.rst_obs_n = 1'b1;

    // the observation side leaves reset on the second clk_obs edge
    repeat (2) @(posedge tb.clk_obs);
    first_cycle_read("observation");
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_ORX_LOST);
    snapshot("after", snap_after);
    if (snapshot_diff(snap_before, snap_after) != 0)
      fail($sformatf(
           "%0d fields changed in an ORX_LOST slot", snapshot_diff(snap_before, snap_after)));

    // the next slot adapts again
    set_adapt(1'b1, 4'hf);
    next_own_slot(s, 64);
    set_adapt(1'b0, 4'hf);
    expect_outcome(s, FUJ_OUT_UPDATE);
  endtask

  // Datapath reset in mid-slot: every register, setting and coefficient cleared.
  task automatic seq_reset_dp();
    longint at;
    logic [31:0] word;
    longint wide;
    slot_t s;
    set_adapt(1'b1, 4'hf);
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);
    wait_retune(at);
    while (cyc < at + 1500) @(posedge tb.clk_dp);
    #333;
    tb.rst_dp_n = 1'b0;
    $fwrite(fd_events, "dp_reset %0d\n", cyc);
    repeat (50) @(posedge tb.clk_dp);
    #333;
    tb.rst_dp_n = 1'b1;

    // the synchronized reset is released on the second edge, so the access starts in the cycle after
    repeat (2) @(posedge tb.clk_dp);
    first_cycle_read("datapath");
    if (tb.orx_retune || tb.orx_chain != 0 || tb.orx_tune != 0 || tb.orx_settle != 0)
      fail("ORx control outputs not low after the datapath reset");
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_CTRL), word);
    if (word != 0) fail($sformatf("CTRL %08h after the datapath reset", word));
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), word);
    if (word != 0) fail($sformatf("NCO3_FREQ %08h after the datapath reset", word));
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_LAST_OUTCOME), word);
    if (word != 0) fail($sformatf("LAST_OUTCOME %08h after the datapath reset", word));
    apb_read(16'(FUJ_RG_FRAME_LEN), word);
    if (word != FRAME_SLOTS) fail($sformatf("FRAME_LEN %0d after the datapath reset", word));
    /*verilator unroll_disable*/
    for (int sb = 0; sb < 4; sb++) begin
      read48(chain_addr(ADAPT_CHAIN, FUJ_RC_RES_POWER + 12'(8 * sb)), wide);
      if (wide != 0) fail($sformatf("RES_POWER[%0d] %0d after the datapath reset", sb, wide));
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_UPDATE_CNT + 12'(4 * sb)), word);
      if (word != 0) fail($sformatf("UPDATE_CNT[%0d] %0d after the datapath reset", sb, word));
      /*verilator unroll_disable*/
      for (int k = 0; k < 2; k++)
      for (int i = 0; i < 12; i++) begin
        apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * sb + 64 * k + 4 * i)), word);
        if (word != 0)
          fail($sformatf("COEF[%0d][%0d][%0d] %08h after the datapath reset", sb, k, i, word));
      end
    end
  endtask

  // REVIEW CASES AT THE TOP
  function automatic int subband_index(logic [3:0] mask);
    for (int i = 0; i < 4; i++) if (mask[i]) return i;
    return 0;
  endfunction

  task automatic wait_status(int bit_index, bit value, string what);
    logic [31:0] status;
    longint start;
    start = cyc;
    forever begin
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
      if (status[bit_index] == value) break;
      if (cyc - start > 3 * slot_len) begin
        fail($sformatf("STATUS bit %0d (%s) stayed at %0d", bit_index, what, !value));
        break;
      end
      repeat (16) @(posedge tb.clk_dp);
    end
  endtask

  task automatic wait_no_flip();
    logic [31:0] status;
    longint start;
    start = cyc;
    do begin
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
      if (cyc - start > 20000) begin
        fail($sformatf("FLIP_PEND %1h for 20,000 cycles", status[7:4]));
        break;
      end
    end while (status[7:4] != 0);
  endtask

  task automatic commit_setting(logic [11:0] offset, logic [31:0] value);
    apb_write(chain_addr(ADAPT_CHAIN, offset), value);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    $fwrite(fd_events, "commit %0d offset %03h value %08h\n", cyc, offset, value);
    wait_status(0, 1'b0, "COMMIT_PEND");
  endtask

  // A failed slot after a passed check: the select, the active bank and the
  // update count stay, the flag is gone and the failure is counted.
  task automatic expect_kept(snapshot_t earlier, snapshot_t later, int sb, string what);
    int k;
    k = int'(earlier.status[8+sb]);
    if (later.status[8+sb] != earlier.status[8+sb])
      fail($sformatf("%s: BANK_SEL[%0d] flipped from %0d", what, sb, k));
    for (int i = 0; i < 13; i++)
      if (later.banks[sb][k][i] != earlier.banks[sb][k][i])
        fail($sformatf(
             "%s: word %0d of the set that was active changed, %08h to %08h",
             what,
             i,
             earlier.banks[sb][k][i],
             later.banks[sb][k][i]
             ));
    if (later.status[12+sb]) fail($sformatf("%s: PROVISIONAL[%0d] still set", what, sb));
    if (later.status[7:4] != 0) fail($sformatf("%s: FLIP_PEND %1h", what, later.status[7:4]));
    if (later.updates[sb] != earlier.updates[sb])
      fail($sformatf(
           "%s: UPDATE_CNT[%0d] moved from %0d to %0d",
           what,
           sb,
           earlier.updates[sb],
           later.updates[sb]
           ));
    if (later.fail_cnt != earlier.fail_cnt + 1)
      fail($sformatf(
           "%s: FAIL_CNT %0d later %0d, one counted failure", what, later.fail_cnt, earlier.fail_cnt
           ));
  endtask

  function automatic bit bank_zero(snapshot_t a, int sb, int k);
    for (int i = 0; i < 12; i++) if (a.banks[sb][k][i] != 0) return 0;
    return 1;
  endfunction

  function automatic int words_changed(snapshot_t a, snapshot_t b, int sb, int k);
    int n;
    n = 0;
    for (int i = 0; i < 13; i++) if (a.banks[sb][k][i] != b.banks[sb][k][i]) n++;
    return n;
  endfunction

  // R2-1: the check slot passes and its solve ends with NORM_FAIL.
  task automatic seq_r21_norm();
    slot_t s;
    snapshot_t updated;
    snapshot_t checked;
    int sb;
    sb = subband_index(one_subband);
    set_adapt(1'b1, one_subband);
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);
    snapshot("update", updated);
    if (!updated.status[12+sb]) fail("R2-1: the update is not provisional");

    // a bound of 2^-24 fails every nonzero set, applied before the check slot
    commit_setting(FUJ_RC_NORM_BOUND, 32'd1);
    next_own_slot(s, 64);
    set_adapt(1'b0, one_subband);
    expect_outcome(s, FUJ_OUT_NORM_FAIL);
    repeat (LAT + 256) @(posedge tb.clk_dp);
    snapshot("check", checked);
    expect_kept(updated, checked, sb, "R2-1 NORM_FAIL");
    $display(
        "R2-1 NORM_FAIL: check slot %0d ended %s, BANK_SEL[%0d] %0d -> %0d, FAIL_CNT %0d, %0d of 13 words of the inactive bank changed",
        s.index, outcome_name[s.outcome], sb, updated.status[8+sb], checked.status[8+sb],
        checked.fail_cnt, words_changed(updated, checked, sb, 1 - int'(updated.status[8+sb])));
    $fwrite(fd_events, "figure r21 %0d %0d %0d\n", s.outcome, checked.status[8+sb], words_changed(
            updated, checked, sb, 1 - int'(updated.status[8+sb])));
  endtask

  // Polls word 0 of a bank from 26,000 cycles after the retune until the
  // solver writes it and returns the write's cycle after the retune, within
  // the poll period of five cycles.
  task automatic time_writes(int sb, int bank, longint retune_at, output longint offset);
    logic [31:0] first;
    logic [31:0] word;
    longint last_seen;
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * sb + 64 * bank)), first);
    while (cyc < retune_at + 26000) @(posedge tb.clk_dp);
    offset = -1;
    last_seen = cyc;
    while (cyc < retune_at + 38000) begin
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * sb + 64 * bank)), word);
      if (word != first) begin
        offset = (last_seen + apb_start_cyc) / 2 + 1 - retune_at;
        break;
      end
      last_seen = apb_start_cyc;
    end
    $fwrite(fd_events, "writes %0d bank %0d offset %0d\n", retune_at, bank, offset);
    if (offset < 0) fail($sformatf("no solver write to bank %0d within 38,000 cycles", bank));
  endtask

  // R2-1: the check slot passes and the slot ends with OVERRUN during the
  // solver's writes. The first check slot measures when its writes come, and
  // the slot length of the second is set so that the guard point, 8 cycles
  // before the end, falls on about the sixth of the 13 writes. The retune starts
  // in the second or third cycle of the slot.
  task automatic seq_r21_overrun();
    slot_t s;
    snapshot_t start;
    snapshot_t updated;
    snapshot_t checked;
    longint at;
    longint first_offset;
    longint check_offset;
    longint length;
    int sb;
    int k;
    sb = subband_index(one_subband);
    snapshot("start", start);
    k = int'(start.status[8+sb]);
    set_adapt(1'b1, one_subband);
    wait_retune(at);
    time_writes(sb, 1 - k, at, first_offset);
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);

    wait_retune(at);
    time_writes(sb, k, at, check_offset);
    length = check_offset + 6 + 8 + 1;
    $display(
        "R2-1 OVERRUN: first write %0d cycles after the retune in the update slot, %0d in the check slot, next slot length %0d",
        first_offset, check_offset, length);
    if (length < FUJ_SLOT_LEN_MIN || length > FUJ_SLOT_LEN_MAX)
      $fatal(1, "slot length %0d outside the register range", length);
    apb_write(16'(FUJ_RG_SLOT_LEN), 32'(length));
    apb_write(16'(FUJ_RG_FRAME_COMMIT), 32'd1);
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);
    snapshot("update", updated);
    if (!updated.status[12+sb]) fail("R2-1: the second update is not provisional");

    overrun_expected = 1;
    next_own_slot(s, 64);
    set_adapt(1'b0, one_subband);
    overrun_expected = 0;
    expect_outcome(s, FUJ_OUT_OVERRUN);
    repeat (LAT + 256) @(posedge tb.clk_dp);
    snapshot("check", checked);
    expect_kept(updated, checked, sb, "R2-1 OVERRUN");
    $display(
        "R2-1 OVERRUN: check slot %0d of %0d cycles ended %s, BANK_SEL[%0d] %0d -> %0d, FAIL_CNT %0d, %0d of 13 words of the inactive bank changed",
        s.index, length, outcome_name[s.outcome], sb, updated.status[8+sb], checked.status[8+sb],
        checked.fail_cnt, words_changed(updated, checked, sb, 1 - int'(updated.status[8+sb])));
    $fwrite(fd_events, "figure r21 %0d %0d %0d %0d %0d %0d\n", s.outcome, checked.status[8+sb],
            words_changed(updated, checked, sb, 1 - int'(updated.status[8+sb])), first_offset,
            check_offset, length);
  endtask

  // R2-5: a software set swapped in over a provisional update, then a clipped slot.
  task automatic seq_r25();
    slot_t s;
    snapshot_t updated;
    snapshot_t loaded;
    snapshot_t clipped;
    logic [31:0] words[13];
    int sb;
    int k;
    sb = subband_index(one_subband);
    set_adapt(1'b1, one_subband);
    next_own_slot(s, 64);
    set_adapt(1'b0, one_subband);
    expect_outcome(s, FUJ_OUT_UPDATE);
    wait_status(1, 1'b0, "ADAPT_ACTIVE");
    wait_no_flip();
    snapshot("update", updated);
    k = int'(updated.status[8+sb]);
    if (!updated.status[12+sb]) fail("R2-5: the update is not provisional");

    // the software set is the update halved, with its shift
    for (int i = 0; i < 12; i++) begin
      logic [15:0] re;
      logic [15:0] im;
      re = updated.banks[sb][k][i][15:0];
      im = updated.banks[sb][k][i][31:16];
      words[i] = {$signed(im) >>> 1, $signed(re) >>> 1};
    end
    words[12] = updated.banks[sb][k][12];
    /*verilator unroll_disable*/
    for (int i = 0; i < 12; i++)
      apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * sb + 64 * (1 - k) + 4 * i)),
                words[i]);
    if (words[12] != 32'hffff_ffff)
      apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF_EXP + 12'(128 * sb + 64 * (1 - k))), words[12]);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_SWAP), 32'(1 << sb));
    $fwrite(fd_events, "software_set %0d bank %0d\n", cyc, 1 - k);
    wait_no_flip();
    snapshot("software", loaded);
    if (loaded.status[8+sb] == updated.status[8+sb]) fail("R2-5: the software swap did not flip");
    if (loaded.status[12+sb])
      fail("R2-5: PROVISIONAL still set after an accepted software write and swap");
    for (int i = 0; i < 13; i++)
      if (loaded.banks[sb][1-k][i] != words[i])
        fail($sformatf(
             "R2-5: word %0d of the software set reads %08h, written %08h",
             i,
             loaded.banks[sb][1-k][i],
             words[i]
             ));

    // a counted failure with no provisional update must not roll back
    orx_scale = clip_scale;
    set_adapt(1'b1, one_subband);
    next_own_slot(s, 64);
    set_adapt(1'b0, one_subband);
    orx_scale = 1.0;
    expect_outcome(s, FUJ_OUT_ORX_CLIP);
    repeat (LAT + 256) @(posedge tb.clk_dp);
    snapshot("clip", clipped);
    if (clipped.status[8+sb] != loaded.status[8+sb])
      fail("R2-5: the ORX_CLIP slot flipped the select away from the software set");
    for (int i = 0; i < 13; i++)
      if (clipped.banks[sb][1-k][i] != words[i])
        fail($sformatf(
             "R2-5: word %0d of the software set changed to %08h", i, clipped.banks[sb][1-k][i]));
    if (clipped.status[7:4] != 0) fail($sformatf("R2-5: FLIP_PEND %1h", clipped.status[7:4]));
    if (clipped.fail_cnt != loaded.fail_cnt + 1)
      fail($sformatf("R2-5: FAIL_CNT %0d after %0d", clipped.fail_cnt, loaded.fail_cnt));
    $display(
        "R2-5: update in bank %0d, software set in bank %0d, clipped slot %0d ended %s, BANK_SEL[%0d] %0d -> %0d -> %0d, RES_POWER[%0d] %0d after the software write",
        k, 1 - k, s.index, outcome_name[s.outcome], sb, updated.status[8+sb], loaded.status[8+sb],
        clipped.status[8+sb], sb, loaded.res[sb]);
    $fwrite(fd_events, "figure r25 %0d %0d %0d %0d\n", s.outcome, updated.status[8+sb],
            loaded.status[8+sb], clipped.status[8+sb]);
  endtask

  // R4-7: a one-cycle output stall near the end of the stream watch of the
  // second slot. The stall is placed from the first sample with the expected
  // tag that the port accepts after that slot's retune, because the capture
  // starts from it. The first slot is a normal one, from which the checker
  // finds where the reference starts after that sample.
  task automatic seq_r47();
    slot_t s;
    longint at;
    int count;
    int sb;
    sb = 0;
    while (sb < 3 && !one_subband[sb]) sb++;
    set_adapt(1'b1, one_subband);
    count = retunes;
    orx_watch_tag = {2'(sb), 3'(ADAPT_CHAIN)};
    orx_watch_retune = count + 1;
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);
    while (retunes < count + 2) @(posedge tb.clk_dp);
    at = retune_cyc[count+1];
    set_adapt(1'b0, one_subband);
    while (orx_watch_seen < 0 && cyc < at + 8000) @(posedge tb.clk_dp);
    if (orx_watch_seen < 0) $fatal(1, "no ORx sample with the expected tag after the retune");
    if (cyc >= orx_watch_seen + gap_at) $fatal(1, "GAP_AT %0d has passed", gap_at);
    while (cyc < orx_watch_seen + gap_at) @(posedge tb.clk_dp);
    log_stalls = 1;
    out_stall_left[ADAPT_CHAIN] = stall_len;
    $fwrite(fd_events, "inject %0d stall %0d retune %0d tagged %0d\n", cyc, stall_len, at,
            orx_watch_seen);
    next_own_slot(s, 64);
    log_stalls = 0;
    $display(
        "R4-7: %0d-cycle output stall %0d cycles after the first tagged ORx sample, which came %0d cycles after the retune, slot %0d ended %s",
        stall_len, gap_at, orx_watch_seen - at, s.index,
        s.valid ? outcome_name[s.outcome] : "no outcome");
  endtask

  // R4-11: clk_obs stops, with no observation reset, while the owner's stream flows.
  task automatic seq_r411();
    slot_t s;
    logic [31:0] fail_before;
    logic [31:0] fail_after;
    int count;
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_FAIL_CNT), fail_before);
    set_adapt(1'b1, one_subband);
    tb.clk_obs_hold = 1;
    $fwrite(fd_events, "clk_obs_stop %0d\n", cyc);
    count = retunes;
    next_own_slot(s, 64);
    set_adapt(1'b0, one_subband);
    tb.clk_obs_hold = 0;
    $fwrite(fd_events, "clk_obs_start %0d\n", cyc);
    expect_outcome(s, FUJ_OUT_ORX_TIMEOUT);
    if (retunes != count) fail("orx_retune pulsed with clk_obs stopped");
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_FAIL_CNT), fail_after);
    if (fail_after != fail_before + 1)
      fail($sformatf(
           "R4-11: FAIL_CNT %0d after %0d, the timeout is counted", fail_after, fail_before));
    $display("R4-11: slot %0d with clk_obs stopped ended %s, FAIL_CNT %0d -> %0d", s.index,
             s.valid ? outcome_name[s.outcome] : "no outcome", fail_before, fail_after);
  endtask

  // R2-3: two updates, then the PA's one-sample memory term changes. The
  // active bank is never all zero again, so the stored delay must stay.
  task automatic seq_r23(int after_change);
    slot_t s;
    snapshot_t snap;
    snapshot_t prev;
    logic [31:0] delay;
    int sb;
    int k;
    sb = subband_index(one_subband);
    set_adapt(1'b1, one_subband);
    for (int i = 0; i < 2 + after_change; i++) begin
      if (i == 2) begin
        g_pa[ADAPT_CHAIN].u_pa.use_alt = 1'b1;
        $fwrite(fd_events, "pa_alt %0d\n", cyc);
        $display("R2-3: PA memory term changed at cycle %0d", cyc);
      end
      next_own_slot(s, 64);
      if (i == 1 + after_change) set_adapt(1'b0, one_subband);
      snapshot($sformatf("after%0d", i), snap);
      $display("R2-3: slot %0d ended %s, DELAY[%0d] %04h, BANK_SEL %0d", s.index,
               s.valid ? outcome_name[s.outcome] : "no outcome", sb, snap.delay[sb][15:0],
               snap.status[8+sb]);
      if (i < 2) expect_outcome(s, FUJ_OUT_UPDATE);
      if (i == 0) begin
        delay = snap.delay[sb];
        if (!delay[15]) fail("R2-3: no delay stored by the first update");
      end else begin
        k = int'(prev.status[8+sb]);
        if (bank_zero(prev, sb, k))
          fail($sformatf("R2-3: the active bank was all zero before slot %0d", s.index));
        if (snap.delay[sb] != delay)
          fail($sformatf(
               "R2-3: DELAY[%0d] changed from %04h to %04h in slot %0d",
               sb,
               delay[15:0],
               snap.delay[sb][15:0],
               s.index
               ));
      end
      $fwrite(fd_events, "figure r23 %0d %0d %0d\n", i, s.outcome, snap.delay[sb]);
      prev = snap;
    end
  endtask

  // OP-4: updates until converged, then 8 more that must all be kept with the
  // stored delay unchanged.
  task automatic seq_op4(int warm, int more);
    slot_t s;
    snapshot_t snap;
    logic [31:0] delay;
    int sb;
    int kept;
    real start_ratio;
    sb = subband_index(one_subband);
    set_adapt(1'b1, one_subband);
    kept = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < warm + more; i++) begin
      next_own_slot(s, 64);
      if (i == warm + more - 1) set_adapt(1'b0, one_subband);
      $fwrite(fd_events, "figure op4 %0d %0d %e\n", i, s.outcome, ratio(s));
      if (i == warm - 1) begin
        snapshot("converged", snap);
        delay = snap.delay[sb];
        start_ratio = ratio(s);
        if (!delay[15]) fail("OP-4: no delay stored after the warm-up updates");
      end
      if (i >= warm) begin
        if (s.outcome == int'(FUJ_OUT_UPDATE)) kept++;
        else
          fail($sformatf(
               "OP-4: slot %0d after convergence ended %s",
               s.index,
               s.valid ? outcome_name[s.outcome] : "no outcome"
               ));
      end
    end
    snapshot("final", snap);
    if (snap.delay[sb] != delay)
      fail($sformatf(
           "OP-4: DELAY[%0d] moved from %04h to %04h", sb, delay[15:0], snap.delay[sb][15:0]));
    $display(
        "OP-4: %0d of %0d updates after convergence kept, ratio %e at convergence, %e at the end, DELAY %04h -> %04h",
        kept, more, start_ratio, ratio(s), delay[15:0], snap.delay[sb][15:0]);
  endtask

  // Retunes to the chain and sub-band of the slot before, with the ORx
  // clipping every sample inside the settle count. Those samples carry the
  // expected tag, and the capture must not start on them.
  task automatic seq_settle(int count);
    slot_t s;
    set_adapt(1'b1, one_subband);
    /*verilator unroll_disable*/
    for (int i = 0; i < count; i++) begin
      next_own_slot(s, 64);
      expect_outcome(s, FUJ_OUT_UPDATE);
    end
    set_adapt(1'b0, one_subband);
    $display("settle: %0d clipped samples with the expected tag inside the settle count",
             u_orx.settle_junk_sent);
    if (u_orx.settle_junk_sent == 0) fail("no retune to the same chain and sub-band was reached");
  endtask

  // R5-12: a COMMIT that changes NCO3_FREQ is written after the stream watch
  // while the owner's output is held, and the hold lasts past the slot end,
  // so the pair is closed in the slot and reconfigured in the next one.
  task automatic seq_r512();
    slot_t s;
    longint at;
    logic [31:0] word;
    logic [31:0] status;
    logic [31:0] fail_before;
    logic [31:0] fail_after;
    logic [31:0] updates_before;
    set_adapt(1'b1, one_subband);
    wait_own_retune(at);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_FAIL_CNT), fail_before);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_UPDATE_CNT + 12'(4 * subband_index(one_subband))),
             updates_before);

    while (cyc < at + gap_at) @(posedge tb.clk_dp);
    out_stall_left[ADAPT_CHAIN] = int'(slot_len) - gap_at + 64;
    $fwrite(fd_events, "inject %0d stall %0d\n", cyc, out_stall_left[ADAPT_CHAIN]);
    repeat (16) @(posedge tb.clk_dp);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), word);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), word ^ 32'h0001_0000);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    $fwrite(fd_events, "commit %0d offset %03h value %08h\n", cyc, FUJ_RC_NCO3_FREQ,
            word ^ 32'h0001_0000);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    if (!status[0] || status[5:4] != 2'b11)
      fail($sformatf("STATUS %08h after the COMMIT, the pair is not closed", status));

    // The slot's own polls start late, so the record is that of the slot
    // that ends next. The commit must still wait after the slot end, or the
    // case is not reached.
    while (cyc < at + slot_len - 2000) @(posedge tb.clk_dp);
    set_adapt(1'b0, one_subband);
    next_slot(s);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    if (!status[0] || out_stall_left[ADAPT_CHAIN] == 0)
      fail("the COMMIT was applied before the slot ended");
    expect_outcome(s, FUJ_OUT_RECONFIG);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_FAIL_CNT), fail_after);
    if (s.updates != int'(updates_before))
      fail($sformatf("UPDATE_CNT %0d -> %0d in the closed slot", updates_before, s.updates));
    if (fail_after != fail_before)
      fail($sformatf("FAIL_CNT %0d -> %0d in the closed slot", fail_before, fail_after));
    wait_status(0, 1'b0, "COMMIT_PEND");
  endtask

  // Slots of the enabled sub-bands with a two-cycle output stall after the
  // first slot's stream watch. The stall holds s_axis_tready low for three
  // cycles, so later retunes fall on beats of the other parity, and a later
  // slot of the first sub-band uses its stored delay with the 4/8 correction.
  task automatic seq_slot_parity(int count);
    slot_t s;
    snapshot_t snap;
    longint at;
    set_adapt(1'b1, one_subband);
    snapshot("before", snap);
    wait_own_retune(at);
    while (cyc < at + gap_at) @(posedge tb.clk_dp);
    out_stall_left[ADAPT_CHAIN] = 2;
    $fwrite(fd_events, "inject %0d stall 2\n", cyc);
    /*verilator unroll_disable*/
    for (int i = 0; i < count; i++) begin
      next_own_slot(s, 64);
      if (i == count - 1) set_adapt(1'b0, one_subband);
      snapshot($sformatf("after%0d", i), snap);
    end
  endtask

  // R5-7: a second COMMIT writes NCO3_FREQ back while the first set is still
  // in the CFR. It is compared with the set applied by the first commit, so
  // it reconfigures the pair again. A COEF write of L3 after the first set
  // has reached the core and before the second clear ends with pslverr.
  task automatic seq_r57();
    logic [31:0] word;
    logic [31:0] status;
    logic [31:0] rdata;
    bit err;
    longint applied;
    longint second;
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), word);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), word ^ 32'h0001_0000);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    do apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status); while (status[0]);
    applied = cyc;
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), word);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    second = cyc;
    $fwrite(fd_events, "r57 applied %0d second %0d\n", applied, second);
    if (second - applied > 24)
      fail($sformatf("second COMMIT %0d cycles after the first was seen applied", second - applied
           ));

    while (cyc < applied + 50) @(posedge tb.clk_dp);
    apb_access(1'b1, chain_addr(ADAPT_CHAIN, FUJ_RC_COEF), 32'h0000_1234, 4'hf, rdata, err);
    $fwrite(fd_events, "r57 coef write %0d pslverr %0d\n", cyc, err);
    if (!err)
      fail(
          "COEF write of L3 accepted between the two clears, the second commit did not close the pair");
    wait_status(0, 1'b0, "COMMIT_PEND");
    wait_no_flip();
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF), rdata);
    if (rdata != 32'h0) fail($sformatf("L3 bank 0 word 0 is %08h after the second clear", rdata));
  endtask

  // R4-5: the UPDATE swap of L3 waits behind a held output, and clk_obs stops
  // for the retune wait of the next L3 slot. That wait ends with ORX_TIMEOUT,
  // which meets the pending check, so the slot ends with ROLLBACK and its flip
  // back cancels the waiting swap. The rejected set never goes on air.
  task automatic seq_r45();
    slot_t first;
    slot_t second;
    longint at;
    logic [31:0] status;
    int sb;
    bit sel_before;
    sb = subband_index(one_subband);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    sel_before = status[8+sb];
    set_adapt(1'b1, one_subband);
    wait_own_retune(at);

    while (cyc < at + slot_len - 1000) @(posedge tb.clk_dp);
    out_stall_left[ADAPT_CHAIN] = 2 * int'(slot_len);
    $fwrite(fd_events, "inject %0d stall %0d\n", cyc, out_stall_left[ADAPT_CHAIN]);
    while (cyc < at + slot_len - 500) @(posedge tb.clk_dp);
    tb.clk_obs_hold = 1;
    $fwrite(fd_events, "clk_obs_stop %0d\n", cyc);
    next_slot(first);
    expect_outcome(first, FUJ_OUT_UPDATE);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    if (!status[4+sb]) fail("no swap waits after the UPDATE slot, the case is not reached");

    while (cyc < at + slot_len + 1000) @(posedge tb.clk_dp);
    tb.clk_obs_hold = 0;
    $fwrite(fd_events, "clk_obs_start %0d\n", cyc);
    set_adapt(1'b0, one_subband);
    next_own_slot(second, 64);
    expect_outcome(second, FUJ_OUT_ROLLBACK);
    out_stall_left[ADAPT_CHAIN] = 0;
    wait_no_flip();
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    $display("R4-5: BANK_SEL %0d before the update, %0d after the cancelled swap", sel_before,
             status[8+sb]);
    if (status[8+sb] != sel_before) fail("the cancelled swap flipped the select");
  endtask

  // RETUNE CYCLE
  // Cycle n is the one that the clk_dp edge raising cyc to n + 1 ends, so a
  // clk_dp edge samples the ports of cycle cyc, and a rising clk_obs edge in
  // the same time step starts cycle cyc + 1. Each ring entry holds the cycle
  // that last wrote it, so a stale entry never reads as an event.
  localparam integer RETUNE_WAIT = 256;
  localparam integer RETUNE_RING = 4096;
  longint obs_rise_ring[RETUNE_RING];  // cycles that a rising clk_obs edge started
  longint beat_ring[N_CHAIN][RETUNE_RING];  // cycles in which the chain entered a beat
  bit pulse_prev = 0;
  longint pulse_start[$];
  int pulse_len[$];

  initial begin
    for (int i = 0; i < RETUNE_RING; i++) begin
      obs_rise_ring[i] = -1;
      for (int c = 0; c < N_CHAIN; c++) beat_ring[c][i] = -1;
    end
  end

  always @(posedge tb.clk_obs) obs_rise_ring[int'((cyc+1)%RETUNE_RING)] = cyc + 1;

  always @(posedge tb.clk_dp or negedge tb.rst_dp_n) begin
    if (!tb.rst_dp_n) begin
      pulse_prev <= 0;
    end else begin
      for (int c = 0; c < N_CHAIN; c++) begin
        if (tb.s_axis_tvalid[c] && tb.s_axis_tready[c])
          beat_ring[c][int'(cyc%RETUNE_RING)] = cyc;
      end
      if (tb.orx_retune && !pulse_prev) begin
        pulse_start.push_back(cyc);
        pulse_len.push_back(1);
      end else if (tb.orx_retune) begin
        pulse_len[pulse_len.size()-1] = pulse_len[pulse_len.size()-1] + 1;
      end
      pulse_prev <= tb.orx_retune;
    end
  end

  // The retune of the slot from cycle s is due in the first cycle from slot
  // cycle 1 that a rising clk_obs edge starts and in which the owner enters a
  // beat, and -1 when the wait reaches its limit first.
  function automatic longint retune_due(longint s, int owner);
    int i;
    for (longint t = s + 1; t <= s + RETUNE_WAIT; t++) begin
      i = int'(t % RETUNE_RING);
      if (obs_rise_ring[i] == t && beat_ring[owner][i] == t) return t;
    end
    return -1;
  endfunction

  // The slot of chain owner from cycle s, len cycles long, must have raised
  // orx_retune exactly once by now, in the cycle due and for two cycles, or
  // never when no retune is due.
  task automatic expect_retune(longint s, longint len, int owner, string what, output longint due);
    int found;
    bit edges;
    string ending;
    if (tb.clk_offset != 0) $fatal(1, "bench: the retune check needs clk_obs on clk_dp edges");
    if (cyc < s + RETUNE_WAIT + 8 || cyc > s + RETUNE_RING - 8)
      $fatal(1, "bench: retune of the slot from cycle %0d checked in cycle %0d", s, cyc);

    // expected cycle
    due = retune_due(s, owner);
    if (due >= 0) begin
      $fwrite(fd_events, "retune_due %0d chain %0d slot_start %0d\n", due, owner, s);
    end else begin
      edges = 0;
      for (longint t = s + 1; t <= s + RETUNE_WAIT; t++) begin
        if (obs_rise_ring[int'(t%RETUNE_RING)] == t) edges = 1;
      end
      ending = edges ? "STREAM_GAP" : "ORX_TIMEOUT";
      $display("%s: no retune due in slot cycles 1 to %0d, the wait ends with %s", what,
               RETUNE_WAIT, ending);
    end

    // pulses in the slot
    found = 0;
    foreach (pulse_start[i]) begin
      if (pulse_start[i] < s || pulse_start[i] >= s + len) continue;
      found++;
      $display("%s: orx_retune rose in slot cycle %0d and was high for %0d cycles", what,
               pulse_start[i] - s, pulse_len[i]);
      if (due < 0)
        fail($sformatf(
             "%s: orx_retune rose in slot cycle %0d, where the wait must end with %s",
             what,
             pulse_start[i] - s,
             ending
             ));
      else if (pulse_start[i] != due)
        fail($sformatf(
             "%s: orx_retune rose in slot cycle %0d, the first owner beat on a rising clk_obs edge is in slot cycle %0d",
             what,
             pulse_start[i] - s,
             due - s
             ));
      if (pulse_len[i] != 2)
        fail($sformatf("%s: orx_retune high for %0d cycles, expected 2", what, pulse_len[i]));
    end
    if (due >= 0 && found != 1)
      fail($sformatf(
           "%s: %0d retunes in the slot, expected one in slot cycle %0d", what, found, due - s));
  endtask

  // CLK_OBS STOPPED IN A RETUNE WAIT
  // Slot starts are counted from the first slot after the datapath reset,
  // which starts in the cycle before s_axis_tready first rises. The first
  // frame holds FRAME_SLOTS slots of the reset SLOT_LEN.
  longint slot_origin = -1;
  longint obs_slot_len = FUJ_SLOT_LEN_DEF;

  always @(posedge tb.clk_dp or negedge tb.rst_dp_n) begin
    if (!tb.rst_dp_n) slot_origin <= -1;
    else if (slot_origin < 0 && tb.s_axis_tready[ADAPT_CHAIN]) slot_origin <= cyc - 1;
  end

  function automatic longint slot_start(int k);
    if (k < FRAME_SLOTS) return slot_origin + longint'(k) * FUJ_SLOT_LEN_DEF;
    return slot_origin + longint'(FRAME_SLOTS) * FUJ_SLOT_LEN_DEF +
        longint'(k - FRAME_SLOTS) * obs_slot_len;
  endfunction

  // Returns in the time step of the rising clk_dp edge that starts cycle n.
  // cyc still holds the cycle that this edge ends.
  task automatic wait_cycle_start(longint n);
    if (cyc >= n - 1) $fatal(1, "bench: cycle %0d has already started", n);
    do @(posedge tb.clk_dp); while (cyc < n - 1);
  endtask

  // The stimulus places the first edge, so the rule must put the retune in slot cycle at.
  task automatic expect_restart_retune(longint s, int at, string what);
    longint due;
    expect_retune(s, obs_slot_len, ADAPT_CHAIN, what, due);
    if (due != s + at)
      fail($sformatf(
           "%s: the retune is due in slot cycle %0d, the case needs slot cycle %0d",
           what,
           (due < 0) ? due : due - s,
           at
           ));
  endtask

  task automatic expect_last_outcome(int outcome, string what);
    logic [31:0] word;
    int sb;
    sb = subband_index(one_subband);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_LAST_OUTCOME), word);
    $display("%s: LAST_OUTCOME %03h, %s of sub-band %0d", what, word[11:0],
             word[8] ? outcome_name[word[3:0]] : "no outcome", word[5:4]);
    if (!word[8] || int'(word[3:0]) != outcome || int'(word[5:4]) != sb)
      fail($sformatf(
           "%s: LAST_OUTCOME %03h, expected %s of sub-band %0d",
           what,
           word[11:0],
           outcome_name[outcome],
           sb
           ));
  endtask

  // Every slot of the test belongs to the adapting chain and ends at the guard
  // point with OVERRUN, because a slot of 16,384 cycles cannot hold the
  // correlation after the capture and alignment. clk_obs is first moved by one
  // cycle where needed, so that its rising edges start every slot.
  // late 0: a rising clk_obs edge in slot cycle 0 and none until slot cycle 40.
  // late 1: clk_obs stopped from 100 cycles before the slot start, and its
  // first edge in slot cycle 255, then in the next slot in slot cycle 256, the
  // last two cycles of the 256-cycle retune wait.
  task automatic seq_obs_restart(bit late);
    logic [31:0] word;
    longint s;
    int k;
    int tunes;
    apb_read(16'(FUJ_RG_SLOT_LEN), word);
    obs_slot_len = longint'(word[15:0]);
    check_retune_spacing = 0;
    if (slot_origin < 0) $fatal(1, "bench: no slot origin after the reset");
    k = FRAME_SLOTS;
    s = slot_start(k);
    if (cyc > s - 2000) $fatal(1, "bench: setup ran into the first owned slot");
    set_adapt(1'b1, one_subband);

    // clk_obs phase
    wait_cycle_start(cyc + 2);
    if ((cyc + 1 - slot_origin) % 2 != (tb.clk_obs ? 0 : 1)) begin
      if (!tb.clk_obs) @(posedge tb.clk_dp);
      tb.clk_obs_gap(3);
    end

    // a slot with clk_obs running: the retune starts in slot cycle 2
    wait_cycle_start(s);
    if (tb.clk_obs !== 1'b1) $fatal(1, "bench: no rising clk_obs edge starts slot %0d", k);
    wait_cycle_start(s + 400);
    expect_restart_retune(s, 2, "running clk_obs");
    k++;
    s = slot_start(k);
    tunes = orx_tune_count;

    if (!late) begin
      wait_cycle_start(s);
      if (tb.clk_obs !== 1'b1) $fatal(1, "bench: no rising clk_obs edge starts slot %0d", k);
      $fwrite(fd_events, "clk_obs_stop %0d\n", cyc + 1);
      tb.clk_obs_gap(40);
      $fwrite(fd_events, "clk_obs_start %0d\n", cyc + 1);
      expect_last_outcome(FUJ_OUT_OVERRUN, "slot with clk_obs running");
      wait_cycle_start(s + 400);
      expect_restart_retune(s, 40, "clk_obs stopped from slot cycle 1 to 39");
      if (orx_tune_count != tunes + 1) fail("the ORx did not tune after clk_obs started again");
      wait_cycle_start(s + obs_slot_len + 100);
      expect_last_outcome(FUJ_OUT_OVERRUN, "slot with clk_obs stopped from slot cycle 1 to 39");
    end else begin
      for (int at = 255; at <= 256; at++) begin
        longint from;
        string  what;
        from = s - 100 - (at - 255);
        wait_cycle_start(from);
        if (tb.clk_obs !== 1'b1) $fatal(1, "bench: no rising clk_obs edge in cycle %0d", from);
        $fwrite(fd_events, "clk_obs_stop %0d\n", from);
        fork
          tb.clk_obs_gap(int'(s + at - from));
        join_none
        wait_cycle_start(s + 50);
        what = $sformatf("slot before the restart in slot cycle %0d", at);
        expect_last_outcome(FUJ_OUT_OVERRUN, what);
        wait_cycle_start(s + 400);
        $fwrite(fd_events, "clk_obs_start %0d\n", s + at);
        expect_restart_retune(s, at, $sformatf("first clk_obs edge in slot cycle %0d", at));
        if (orx_tune_count != tunes + 1)
          fail($sformatf("the ORx did not tune after clk_obs started in slot cycle %0d", at));
        tunes = orx_tune_count;
        k++;
        s = slot_start(k);
      end
      wait_cycle_start(s + 100);
      expect_last_outcome(FUJ_OUT_OVERRUN, "slot with the first clk_obs edge in slot cycle 256");
    end
    set_adapt(1'b0, one_subband);
  endtask

  // REGISTER SWEEP WITH HARDWARE-SET FIELDS
  // Every word of the chain window up to the tap arrays, with its pslverr,
  // for the checker to compare against the reference model.
  task automatic sweep_chain(string tag);
    logic [31:0] word;
    bit err;
    /*verilator unroll_disable*/
    for (int offset = 0; offset < 'h100; offset += 4) begin
      apb_access(1'b0, chain_addr(ADAPT_CHAIN, 12'(offset)), 32'h0, 4'h0, word, err);
      $fwrite(fd_events, "sweep %s %0d %03h %08h %0d\n", tag, cyc, offset, word, err);
    end
  endtask

  // Two recorded UPDATE slots (L3, U3), a sweep, then an idle beat in the
  // chain's next slot and a second sweep. The chain owns every other slot.
  task automatic seq_regs_hw();
    slot_t s;
    snapshot_t snap;
    longint at;
    set_adapt(1'b1, 4'hf);
    snapshot("before", snap);
    /*verilator unroll_disable*/
    for (int i = 0; i < 2; i++) begin
      next_own_slot(s, 64);
      snapshot($sformatf("after%0d", i), snap);
    end
    sweep_chain("updated");

    wait_own_retune(at);
    set_adapt(1'b0, 4'hf);
    while (cyc < at + gap_at) @(posedge tb.clk_dp);
    in_idle_req[ADAPT_CHAIN] = 1;
    $fwrite(fd_events, "inject %0d idle\n", cyc);
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_STREAM_GAP);
    sweep_chain("gap");
  endtask

  // FR-5: a commit that changes the region filter of the third-order pair
  // clears the pair's stored residuals and provisional flags, so the next
  // slot measures a new baseline. Applied inside an owned slot of the pair,
  // it ends that slot with RECONFIG. Delays and banks are kept.
  task automatic seq_fr5();
    slot_t s;
    snapshot_t updated;
    snapshot_t changed;
    snapshot_t closed;
    logic [11:0] centre;
    logic [31:0] word;
    longint at;
    centre = FUJ_RC_RTAP + 12'(4 * (FUJ_RTAPS - 1));
    apb_read(chain_addr(ADAPT_CHAIN, centre), word);
    set_adapt(1'b1, 4'h1);

    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);
    snapshot("updated", updated);
    if (!updated.status[12] || updated.res[0] == 0)
      fail("no provisional L3 update with a stored residual, the case is not reached");

    // change between the update and its check
    commit_setting(centre, word ^ 32'h0000_0400);
    snapshot("changed", changed);
    if (changed.status[12]) fail("PROVISIONAL[0] still set after the RTAP commit");
    if (changed.res[0] != 0 || changed.energy[0] != 0)
      fail($sformatf(
           "RES_POWER[0] %0d and REF_ENERGY[0] %0d after the RTAP commit, expected 0",
           changed.res[0],
           changed.energy[0]
           ));
    if (changed.delay[0] != updated.delay[0])
      fail($sformatf("DELAY[0] %08h -> %08h after the RTAP commit", updated.delay[0],
                     changed.delay[0]));
    if (changed.status[11:8] != updated.status[11:8] || words_changed(updated, changed, 0, 0) != 0
        || words_changed(updated, changed, 0, 1) != 0)
      fail("the RTAP commit changed an L3 bank or its select");
    if (changed.updates[0] != updated.updates[0] || changed.fail_cnt != updated.fail_cnt)
      fail("the RTAP commit changed UPDATE_CNT[0] or FAIL_CNT");

    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);

    // change inside an owned slot of the pair
    wait_own_retune(at);
    snapshot("before_closed", updated);
    while (cyc < at + gap_at) @(posedge tb.clk_dp);
    commit_setting(centre, word);
    set_adapt(1'b0, 4'h1);
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_RECONFIG);
    snapshot("closed", closed);
    if (closed.status[12]) fail("PROVISIONAL[0] set after the RECONFIG slot");
    if (closed.res[0] != 0 || closed.energy[0] != 0)
      fail($sformatf("RES_POWER[0] %0d after the RECONFIG slot, expected 0", closed.res[0]));
    if (closed.updates[0] != updated.updates[0] || closed.fail_cnt != updated.fail_cnt)
      fail("the RECONFIG slot changed UPDATE_CNT[0] or FAIL_CNT");
    if (closed.delay[0] != updated.delay[0]) fail("the RECONFIG slot changed DELAY[0]");
  endtask

  // R5-8: NCO3_FREQ is changed and written back while its COMMIT waits
  // behind a held output. The commit then changes no setting, but it has
  // closed the pair, so both banks of L3 and U3 are cleared. L5 keeps its banks.
  task automatic load_banks(int sb_count);
    wait_status(0, 1'b0, "COMMIT_PEND");
    wait_no_flip();
    /*verilator unroll_disable*/
    for (int k = 1; k >= 0; k--) begin
      /*verilator unroll_disable*/
      for (int sb = 0; sb < sb_count; sb++)
      for (int i = 0; i < 12; i++)
        apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * sb + 64 * k + 4 * i)),
                  32'h0100_0200 + 32'(16 * sb + 4 * k + i));
      if (k == 1) begin
        apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_SWAP), 32'((1 << sb_count) - 1));
        wait_no_flip();
      end
    end
  endtask

  task automatic seq_r58();
    snapshot_t loaded;
    snapshot_t cleared;
    logic [31:0] nco;
    logic [31:0] status;
    load_banks(3);
    snapshot("loaded", loaded);
    for (int sb = 0; sb < 3; sb++)
      if (bank_zero(loaded, sb, 0) || bank_zero(loaded, sb, 1))
        fail($sformatf("sub-band %0d has an all-zero bank after loading", sb));

    out_stall_left[ADAPT_CHAIN] = 4000;
    repeat (64) @(posedge tb.clk_dp);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), nco);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), nco ^ 32'h0001_0000);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), nco);
    $fwrite(fd_events, "r58 written back %0d\n", cyc);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    if (!status[0] || status[5:4] != 2'b11)
      fail($sformatf("STATUS %08h after the write-back, the commit is not pending with L3 and U3 closed",
                     status));
    out_stall_left[ADAPT_CHAIN] = 0;
    wait_status(0, 1'b0, "COMMIT_PEND");
    wait_no_flip();

    snapshot("cleared", cleared);
    for (int sb = 0; sb < 2; sb++)
    for (int k = 0; k < 2; k++)
      if (!bank_zero(cleared, sb, k) || cleared.banks[sb][k][12] != 0)
        fail($sformatf("bank %0d of sub-band %0d not cleared by the written-back reconfiguration", k, sb));
    for (int k = 0; k < 2; k++)
      if (words_changed(loaded, cleared, 2, k) != 0)
        fail($sformatf("bank %0d of L5 changed by a third-order reconfiguration", k));
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), status);
    if (status != nco) fail($sformatf("NCO3_FREQ reads %08h, %08h written back", status, nco));
  endtask

  // R4-4: with FAIL_LIMIT 1 the ROLLBACK of a clipped L3 check slot also
  // quarantines the chain, so the slot's flip back and the quarantine's flip
  // back of L3 fall in one cycle. They are one request, so the select returns
  // to its value before the update and the zero set is on air again.
  task automatic seq_r44();
    slot_t s;
    snapshot_t fresh;
    snapshot_t updated;
    snapshot_t rolled;
    int k;
    snapshot("fresh", fresh);
    k = int'(fresh.status[8]);
    set_adapt(1'b1, 4'h1);
    next_own_slot(s, 64);
    expect_outcome(s, FUJ_OUT_UPDATE);
    wait_no_flip();
    snapshot("updated", updated);
    if (!updated.status[12] || updated.status[8] == fresh.status[8])
      fail("no provisional L3 update on air, the case is not reached");

    orx_scale = clip_scale;
    next_own_slot(s, 64);
    orx_scale = 1.0;
    expect_outcome(s, FUJ_OUT_ROLLBACK);
    wait_no_flip();
    snapshot("after", rolled);
    $display("R4-4: BANK_SEL[0] %0d before the update, %0d after it, %0d after the rollback",
             fresh.status[8], updated.status[8], rolled.status[8]);
    if (!rolled.status[2]) fail("the ROLLBACK at FAIL_LIMIT 1 did not quarantine the chain");
    if (rolled.status[8] != fresh.status[8])
      fail("BANK_SEL[0] is not back at its value before the update");
    if (rolled.status[12]) fail("PROVISIONAL[0] still set");
    if (words_changed(fresh, rolled, 0, k) != 0)
      fail("the set on air after the rollback is not the one before the update");
  endtask

  // OBSERVATION RESETS AND ENDED SEARCHES
  // orx_chain takes the owner's value at the end of the slot's first cycle,
  // so a slot whose owner differs from the last one starts the cycle before
  // orx_chain changes.
  localparam integer WATCH_SLOTS = 2;
  logic [2:0] watch_chain_prev = '0;
  int watch_count = 0;
  longint watch_start[WATCH_SLOTS];
  int watch_owner[WATCH_SLOTS];

  always @(posedge tb.clk_dp) begin
    if (!tb.rst_dp_n) begin
      watch_chain_prev <= '0;
    end else begin
      if (tb.orx_chain != watch_chain_prev && watch_count < WATCH_SLOTS) begin
        watch_start[watch_count] = cyc - 1;
        watch_owner[watch_count] = int'(tb.orx_chain);
        $fwrite(fd_events, "owner %0d chain %0d\n", cyc - 1, tb.orx_chain);
        watch_count++;
      end
      watch_chain_prev <= tb.orx_chain;
    end
  end

  task automatic pulse_obs_reset(int length);
    #333;
    tb.rst_obs_n = 1'b0;
    $fwrite(fd_events, "obs_reset %0d length %0d\n", cyc, length);
    repeat (length) @(posedge tb.clk_dp);
    #333;
    tb.rst_obs_n = 1'b1;
  endtask

  task automatic read_outcome(int c, output logic [31:0] word);
    apb_read(chain_addr(c, FUJ_RC_LAST_OUTCOME), word);
    $fwrite(fd_events, "outcome %0d chain %0d %08h\n", cyc, c, word);
  endtask

  task automatic expect_outcome_word(int c, logic [31:0] word, int outcome, string what);
    if (!word[8] || word[5:4] != 2'd0 || int'(word[3:0]) != outcome)
      fail($sformatf(
           "%s: LAST_OUTCOME of chain %0d reads %s, sub-band %0d, valid %0d, expected %s on L3",
           what,
           c,
           outcome_name[word[3:0]],
           word[5:4],
           word[8],
           outcome_name[outcome]
           ));
  endtask

  // Only L3 of chain 0 moved, by one update
  task automatic expect_one_update(snapshot_t snap_before);
    snapshot_t snap_after;
    wait_no_flip();
    snapshot("after", snap_after);
    if (snap_after.updates[0] != snap_before.updates[0] + 1)
      fail($sformatf(
           "UPDATE_CNT[0] %0d, one more than %0d expected",
           snap_after.updates[0],
           snap_before.updates[0]
           ));
    if (!snap_after.delay[0][15])
      fail($sformatf("DELAY[0] %08h is not valid", snap_after.delay[0]));
    if (snap_after.status[8] == snap_before.status[8]) fail("BANK_SEL[0] did not flip");
    if (snap_after.fail_cnt != snap_before.fail_cnt)
      fail($sformatf("FAIL_CNT %0d", snap_after.fail_cnt));

    // QUARANTINED, BANK_SEL and PROVISIONAL of U3, L5 and U5
    if ((snap_after.status & 32'h0000_ee04) != (snap_before.status & 32'h0000_ee04))
      fail($sformatf("STATUS %08h before, %08h after", snap_before.status, snap_after.status));
    for (int sb = 1; sb < 4; sb++)
      if (snap_after.delay[sb] != snap_before.delay[sb] || snap_after.res[sb] != snap_before.res[sb] ||
          snap_after.energy[sb] != snap_before.energy[sb] || snap_after.updates[sb] != snap_before.updates[sb] ||
          words_changed(
              snap_before, snap_after, sb, 0
          ) != 0 || words_changed(
              snap_before, snap_after, sb, 1
          ) != 0)
        fail($sformatf("sub-band %0d of chain 0 changed", sb));
  endtask

  // Strict frame {chain 1, chain 0}, both on L3 alone, with a 6-cycle
  // observation reset 1,000 cycles into chain 1's slot. With idle_reset the
  // same reset also falls in the second idle slot of the first frame.
  task automatic seq_obs_reset_next(bit idle_reset);
    snapshot_t snap_before;
    logic [31:0] word;
    longint a_start;
    longint due;
    slot_len = 33000;
    apb_write(16'(FUJ_RG_FRAME_TABLE), 32'h9);
    apb_write(16'(FUJ_RG_FRAME_TABLE) + 16'd4, 32'h8);
    apb_write(16'(FUJ_RG_FRAME_COMMIT), 32'h1);
    apb_write(chain_addr(1, FUJ_RC_CTRL), 32'h11);
    set_adapt(1'b1, 4'h1);
    snapshot("before", snap_before);
    if (idle_reset) begin
      while (cyc < FUJ_SLOT_LEN_DEF + FUJ_SLOT_LEN_DEF / 2) @(posedge tb.clk_dp);
      pulse_obs_reset(6);
    end

    // A: chain 1
    while (watch_count < 1 && cyc < 3 * FUJ_SLOT_LEN_DEF) @(posedge tb.clk_dp);
    if (watch_count < 1) $fatal(1, "no owned slot of chain 1");
    a_start = watch_start[0];
    if (watch_owner[0] != 1) fail($sformatf("first owned slot is chain %0d's", watch_owner[0]));
    while (cyc < a_start + 1000) @(posedge tb.clk_dp);
    expect_retune(a_start, slot_len, 1, $sformatf("slot of chain 1 from cycle %0d", a_start), due);
    if (due < 0) fail("no retune due in chain 1's slot before the reset, the case is not reached");
    pulse_obs_reset(6);
    while (cyc < a_start + 33000 + 300) @(posedge tb.clk_dp);
    read_outcome(1, word);
    expect_outcome_word(1, word, FUJ_OUT_ORX_LOST, "slot with the reset");

    // B: chain 0, then no more owned slots
    if (watch_count < 2) fail("orx_chain did not change to chain 0 after the slot with the reset");
    else if (watch_start[1] != a_start + 33000 || watch_owner[1] != 0)
      fail($sformatf(
           "second owned slot: chain %0d from cycle %0d, expected chain 0 from %0d",
           watch_owner[1],
           watch_start[1],
           a_start + 33000
           ));
    while (cyc < a_start + 33000 + 300) @(posedge tb.clk_dp);
    expect_retune(a_start + 33000, slot_len, 0, $sformatf(
                  "slot of chain 0 from cycle %0d", a_start + 33000), due);
    if (due < 0) fail("no retune due in chain 0's slot, the case is not reached");
    apb_write(chain_addr(1, FUJ_RC_CTRL), 32'h10);
    set_adapt(1'b0, 4'h1);
    while (cyc < a_start + 66000 + 300) @(posedge tb.clk_dp);
    read_outcome(0, word);
    expect_outcome_word(0, word, FUJ_OUT_UPDATE, "slot after the reset");

    expect_one_update(snap_before);
  endtask

  // Cycle in which the capture of a slot that retuned in cycle at stores its
  // last sample: the first settled output, then n_pre + D0 + 2,088 samples,
  // one every two cycles.
  task automatic read_capture_end(longint at, output longint capture_end);
    logic [31:0] settle;
    logic [31:0] nominal;
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_ORX_SETTLE), settle);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NOM_DELAY), nominal);
    capture_end = at + 2 * longint'(settle) + 14 + 2 * (40 + longint'(nominal) + 2088);
  endtask

  // The first L3 slot after reset ends during its alignment search, either
  // by an RTAP commit or by an observation reset, about 2,000 cycles after
  // the capture has stored its last sample. No delay may be stored.
  task automatic seq_search_end(bit obs_reset);
    slot_t s;
    snapshot_t snap_before;
    longint at;
    longint capture_end;
    logic [31:0] tap;
    logic [15:0] tap_addr;
    set_adapt(1'b1, 4'h1);
    snapshot("before", snap_before);
    if (snap_before.delay[0][15]) fail("DELAY[0] valid before the first slot");
    wait_own_retune(at);
    set_adapt(1'b0, 4'h1);
    read_capture_end(at, capture_end);
    while (cyc < capture_end + 2000) @(posedge tb.clk_dp);
    if (obs_reset) begin
      pulse_obs_reset(6);
    end else begin
      tap_addr = chain_addr(ADAPT_CHAIN, FUJ_RC_RTAP + 12'(4 * 5));
      apb_read(tap_addr, tap);
      apb_write(tap_addr, {16'd0, tap[15:0] + 16'd1});
      apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
      $fwrite(fd_events, "rtap_commit %0d capture_end %0d tap %04h\n", cyc, capture_end,
              tap[15:0] + 16'd1);
    end
    next_own_slot(s, 4);
    expect_outcome(s, obs_reset ? FUJ_OUT_ORX_LOST : FUJ_OUT_RECONFIG);
    if (s.subband != 0) fail($sformatf("slot of sub-band %0d, L3 expected", s.subband));
    expect_nothing_stored(snap_before, obs_reset ? FUJ_OUT_ORX_LOST : FUJ_OUT_RECONFIG);
  endtask

  // Work-conserving frame {chain 0, chain 1} of 33,000-cycle slots with
  // chain 1 never ready, so chain 0 also takes the slots of chain 1's entry.
  // A 6-cycle observation reset 1,000 cycles into chain 0's first slot ends
  // it with ORX_LOST. The next slot, of chain 1's entry, must go to chain 0,
  // retune and update as if there had been no reset.
  task automatic seq_wc_obs_reset();
    snapshot_t snap_before;
    logic [31:0] word;
    longint a_start;
    longint b_start;
    longint due;
    slot_len = 33000;
    obs_slot_len = 33000;
    apb_write(16'(FUJ_RG_MODE), 32'h1);
    apb_write(16'(FUJ_RG_FRAME_TABLE), 32'h8);
    apb_write(16'(FUJ_RG_FRAME_TABLE) + 16'd4, 32'h9);
    apb_write(16'(FUJ_RG_FRAME_COMMIT), 32'h1);
    set_adapt(1'b1, 4'h1);
    snapshot("before", snap_before);
    if (slot_origin < 0) $fatal(1, "bench: no slot origin after the reset");
    a_start = slot_start(FRAME_SLOTS);
    b_start = slot_start(FRAME_SLOTS + 1);
    if (cyc > a_start - 1000) $fatal(1, "bench: setup ran into the first owned slot");

    // A: chain 0's own entry, reset in the capture
    wait_cycle_start(a_start + 1000);
    expect_retune(a_start, 33000, ADAPT_CHAIN, "slot with the reset", due);
    if (due < 0) fail("no retune due in the slot with the reset");
    pulse_obs_reset(6);
    wait_cycle_start(b_start + 300);
    read_outcome(0, word);
    expect_outcome_word(0, word, FUJ_OUT_ORX_LOST, "slot with the reset");

    // B: chain 1's entry, taken by chain 0
    expect_retune(b_start, 33000, ADAPT_CHAIN, "slot after the reset", due);
    if (due < 0) fail("no retune due in the slot after the reset");
    set_adapt(1'b0, 4'h1);
    wait_cycle_start(b_start + 1000);
    apb_read(16'(FUJ_RG_SCHED_STATUS), word);
    $fwrite(fd_events, "sched_status %0d %08h\n", cyc, word);
    if (word[12:8] != 5'd1 || !word[19] || word[18:16] != 3'(ADAPT_CHAIN))
      fail($sformatf(
           "SCHED_STATUS %08h in the slot after the reset, expected slot 1 owned by chain %0d",
           word,
           ADAPT_CHAIN
           ));
    wait_cycle_start(b_start + 33000 + 300);
    read_outcome(0, word);
    expect_outcome_word(0, word, FUJ_OUT_UPDATE, "slot after the reset");
    expect_one_update(snap_before);
  endtask

  // What a slot that ended during its search left of L3: no delay, no
  // residual, no update or flip, and one more counted failure after OVERRUN.
  task automatic expect_nothing_stored(snapshot_t snap_before, int outcome);
    snapshot_t snap_after;
    snapshot("after", snap_after);
    if (snap_after.delay[0][15])
      fail($sformatf(
           "DELAY[0] reads %08h, a delay stored by a slot that ended %s",
           snap_after.delay[0],
           outcome_name[outcome]
           ));
    if (snap_after.res[0] != snap_before.res[0] || snap_after.energy[0] != snap_before.energy[0])
      fail($sformatf(
           "RES_POWER[0] %0d and REF_ENERGY[0] %0d, %0d and %0d before the slot",
           snap_after.res[0],
           snap_after.energy[0],
           snap_before.res[0],
           snap_before.energy[0]
           ));
    if (snap_after.updates[0] != snap_before.updates[0] || snap_after.status[8] != snap_before.status[8])
      fail("L3 was updated or flipped");
    if (snap_after.fail_cnt != snap_before.fail_cnt + ((outcome == FUJ_OUT_OVERRUN) ? 1 : 0))
      fail($sformatf(
           "FAIL_CNT %0d after %s, %0d before",
           snap_after.fail_cnt,
           outcome_name[outcome],
           snap_before.fail_cnt
           ));
  endtask

  // First cycle of the access phase of the last APB access
  longint apb_phase_cyc = -1;
  bit apb_enable_prev = 0;

  always @(posedge tb.clk_dp) begin
    if (tb.psel && tb.penable && !apb_enable_prev) apb_phase_cyc = cyc;
    apb_enable_prev <= tb.penable;
  end

  // The first L3 slot after reset, with LOW_SIGNAL forced by a MIN_ENERGY
  // above any reference energy, in a slot long enough for the whole search.
  task automatic seq_search_low_signal();
    slot_t s;
    snapshot_t snap_before;
    longint at;
    longint capture_end;
    logic [31:0] length;
    apb_read(16'(FUJ_RG_SLOT_LEN), length);
    slot_len = longint'(length[15:0]);
    obs_slot_len = slot_len;
    commit_setting(FUJ_RC_MIN_ENERGY, 32'hffff_ffff);
    set_adapt(1'b1, 4'h1);
    snapshot("before", snap_before);
    if (snap_before.delay[0][15]) fail("DELAY[0] valid before the first slot");
    wait_first_own_retune(at);
    set_adapt(1'b0, 4'h1);
    read_capture_end(at, capture_end);
    if (slot_start(FRAME_SLOTS) + slot_len - 8 < capture_end + 11500 + 1000)
      $fatal(1, "bench: slot too short for the whole search");
    next_own_slot(s, 4);
    expect_outcome(s, FUJ_OUT_LOW_SIGNAL);
    if (s.subband != 0) fail($sformatf("slot of sub-band %0d, L3 expected", s.subband));
    expect_nothing_stored(snap_before, FUJ_OUT_LOW_SIGNAL);
  endtask

  // A guard point leaves a slot only 8 cycles, so an OVERRUN can meet a
  // search that would still store only when the store falls in those cycles.
  // The first L3 slot after reset therefore measures the cycle in which its
  // search stores the delay, by reading DELAY[0] back to back, and a
  // reconfiguration of the pair (NCO3_FREQ changed and written back) then
  // clears the delay and the banks. The next slot repeats the first with the
  // same retune cycle and a SLOT_LEN that puts its guard point 2 cycles
  // before the earliest store cycle and its last cycle no earlier than the
  // latest. It must end with OVERRUN and store nothing.
  // Frames of one slot, 40,960 cycles until the second slot.
  task automatic seq_search_overrun();
    snapshot_t snap_before;
    logic [31:0] word;
    logic [31:0] freq;
    longint first;
    longint second;
    longint at;
    longint retune_offset;
    longint capture_end;
    longint before_store;
    longint after_store;
    longint length;
    if (slot_origin < 0) $fatal(1, "bench: no slot origin after the reset");
    first  = slot_start(FRAME_SLOTS);
    second = first + FUJ_SLOT_LEN_DEF;
    set_adapt(1'b1, 4'h1);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_DELAY), word);
    if (word[15]) fail("DELAY[0] valid before the first slot");

    // store cycle of the first slot
    wait_own_retune(at);
    retune_offset = retune_cyc[$] - first;
    if (retune_offset < 0 || retune_offset > 256)
      $fatal(1, "bench: first retune in cycle %0d, outside the first owned slot", retune_cyc[$]);
    read_capture_end(at, capture_end);
    while (cyc < capture_end + 9500) @(posedge tb.clk_dp);
    before_store = -1;
    after_store  = -1;
    while (cyc < capture_end + 13000) begin
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_DELAY), word);
      if (word[15]) begin
        after_store = apb_phase_cyc;
        break;
      end
      before_store = apb_phase_cyc;
    end
    if (after_store < 0 || before_store < 0)
      $fatal(
          1,
          "bench: the first slot stored no delay from %0d cycles after its capture, so the case is not reached",
          9500
      );
    $display(
        "first slot: retune in slot cycle %0d, DELAY[0] invalid in slot cycle %0d, valid in %0d, capture end about %0d",
        retune_offset, before_store - first, after_store - first, capture_end - first);
    if (after_store - capture_end > 11500 + 50)
      fail($sformatf(
           "the search stored its delay %0d cycles after the capture end, limit 11,500",
           after_store - capture_end
           ));
    if (after_store - before_store > 6)
      $fatal(1, "bench: DELAY[0] read %0d cycles apart", after_store - before_store);

    // the store of a read in cycle A came at the end of cycle A - 1 or earlier
    length = before_store - first + 6;
    if (length < FUJ_SLOT_LEN_MIN || length > FUJ_SLOT_LEN_MAX)
      $fatal(1, "bench: slot length %0d outside the register range", length);
    apb_write(16'(FUJ_RG_SLOT_LEN), 32'(length));
    apb_write(16'(FUJ_RG_FRAME_COMMIT), 32'd1);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), freq);
    commit_setting(FUJ_RC_NCO3_FREQ, freq + 32'h0001_0000);
    commit_setting(FUJ_RC_NCO3_FREQ, freq);
    $fwrite(fd_events, "overrun_case %0d first %0d store %0d %0d length %0d\n", cyc, first,
            before_store, after_store, length);
    wait_cycle_start(second + 100);
    read_outcome(0, word);
    expect_outcome_word(0, word, FUJ_OUT_RECONFIG, "first slot, reconfigured after its store");
    snapshot("before", snap_before);
    if (snap_before.delay[0][15] || !bank_zero(snap_before, 0, 0) || !bank_zero(snap_before, 0, 1))
      fail("the reconfiguration left a delay or a bank of L3");

    // the second slot ends at its guard point
    if (retune_cyc[$] - second != retune_offset)
      $fatal(
          1,
          "bench: second retune in slot cycle %0d, the first in %0d",
          retune_cyc[$] - second,
          retune_offset
      );
    set_adapt(1'b0, 4'h1);
    $display("second slot: %0d cycles, guard point in slot cycle %0d", length, length - 8);
    wait_cycle_start(second + length + 100);
    read_outcome(0, word);
    expect_outcome_word(0, word, FUJ_OUT_OVERRUN, "slot ended at its guard point");
    expect_nothing_stored(snap_before, FUJ_OUT_OVERRUN);
  endtask

  // The first L3 slot after reset ends with ORX_LOST during its correlation,
  // 15,500 cycles after the capture end, which is after the longest search
  // (11,500) and before the shortest search and correlation (10,240 and
  // 11,670) have ended.
  // The residual and reference energy are stored only when the correlation
  // ends, so both must stay zero.
  task automatic seq_corr_orx_lost();
    slot_t s;
    snapshot_t snap_before;
    snapshot_t snap_after;
    longint at;
    longint capture_end;
    set_adapt(1'b1, 4'h1);
    snapshot("before", snap_before);
    wait_own_retune(at);
    set_adapt(1'b0, 4'h1);
    read_capture_end(at, capture_end);
    while (cyc < capture_end + 15500) @(posedge tb.clk_dp);
    pulse_obs_reset(6);
    next_own_slot(s, 4);
    expect_outcome(s, FUJ_OUT_ORX_LOST);
    if (s.subband != 0) fail($sformatf("slot of sub-band %0d, L3 expected", s.subband));
    snapshot("after", snap_after);
    if (snap_after.res[0] != snap_before.res[0] || snap_after.energy[0] != snap_before.energy[0])
      fail($sformatf(
           "RES_POWER[0] %0d and REF_ENERGY[0] %0d after a slot that ended ORX_LOST in its correlation, %0d and %0d before",
           snap_after.res[0],
           snap_after.energy[0],
           snap_before.res[0],
           snap_before.energy[0]
           ));
    if (snap_after.updates[0] != snap_before.updates[0] || snap_after.status[8] != snap_before.status[8])
      fail("L3 was updated or flipped");
    if (snap_after.status[12] != snap_before.status[12]) fail("PROVISIONAL[0] changed");
    if (!snap_after.delay[0][15])
      fail("DELAY[0] invalid, so the search had not ended at the reset");
    if (snap_after.fail_cnt != snap_before.fail_cnt)
      fail($sformatf("FAIL_CNT %0d", snap_after.fail_cnt));
  endtask

  // COMMIT AGAINST THE SLOT
  // The monitor takes the cycle t of each COMMIT access to the adapting chain
  // from the bus and then b0, the first even beat that the chain enters in a
  // cycle after t.
  longint commit_cyc = -1;
  longint b0_cyc = -1;
  longint b0_beat = -1;

  always @(posedge tb.clk_dp) begin
    if (tb.rst_dp_n && tb.psel && tb.penable && tb.pready && tb.pwrite &&
        tb.paddr == chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT) && tb.pwdata[0]) begin
      commit_cyc = cyc;
      b0_cyc = -1;
      b0_beat = -1;
    end else if (tb.rst_dp_n && commit_cyc >= 0 && b0_cyc < 0 &&
                 tb.s_axis_tready[ADAPT_CHAIN] && entered_q[ADAPT_CHAIN] % 2 == 0) begin
      b0_cyc  = cyc;
      b0_beat = entered_q[ADAPT_CHAIN];
      $fwrite(fd_events, "b0 %0d beat %0d commit %0d\n", b0_cyc, b0_beat, commit_cyc);
    end
  end

  // The hold and its release are set on falling edges, so that the stream
  // process acts on them at the next rising edge whatever the process order.
  // Set at the falling edge in cycle n, m_axis_tready changes in cycle n + 1.
  task automatic output_hold(bit hold);
    out_stall_left[ADAPT_CHAIN] = hold ? 1000000 : 0;
    $fwrite(fd_events, "hold %0d %0d entered %0d\n", cyc, hold, entered[ADAPT_CHAIN]);
  endtask

  // Waits until no beat has entered for 200 cycles and returns the count
  task automatic wait_input_stopped(output longint count);
    longint last;
    longint since;
    last  = entered[ADAPT_CHAIN];
    since = cyc;
    while (cyc < since + 200) begin
      @(negedge tb.clk_dp);
      if (entered[ADAPT_CHAIN] != last) begin
        last  = entered[ADAPT_CHAIN];
        since = cyc;
      end
    end
    count = last;
  endtask

  // Measures, in an idle slot, how many beats still enter after the output is
  // held (skid) and how many cycles after the release falling edge the first
  // beat enters (lag). Beats must then enter in 64 cycles in a row.
  task automatic measure_hold(output longint skid, output longint lag);
    longint held;
    longint stopped;
    longint release_at;
    longint first;
    @(negedge tb.clk_dp);
    output_hold(1'b1);
    held = entered[ADAPT_CHAIN];
    wait_input_stopped(stopped);
    skid = stopped - held;
    @(negedge tb.clk_dp);
    output_hold(1'b0);
    release_at = cyc;

    // at a falling edge entered counts the beats of the cycles before
    do @(negedge tb.clk_dp); while (entered[ADAPT_CHAIN] == stopped && cyc < release_at + 400);
    if (entered[ADAPT_CHAIN] == stopped) $fatal(1, "bench: no beat entered after the release");
    first = cyc - 1;
    lag   = first - release_at;
    while (cyc < first + 64) @(negedge tb.clk_dp);
    if (entered[ADAPT_CHAIN] != stopped + 64)
      $fatal(1, "bench: %0d beats in the 64 cycles after the release", entered[ADAPT_CHAIN] - stopped);
    $display("hold: %0d beats enter after the hold, the first beat enters %0d cycles after the release",
             skid, lag);
  endtask

  // Rising clk_obs edge at the start of future cycle n, from the last edge recorded
  function automatic bit obs_rise_at(longint n);
    longint r;
    r = cyc;
    while (obs_rise_ring[int'(r%RETUNE_RING)] != r) begin
      r--;
      if (r < cyc - 4) $fatal(1, "bench: clk_obs has no rising edge in the last 4 cycles");
    end
    return (n - r) % 2 == 0;
  endfunction

  // NORM_BOUND 1 committed while the owner's output is held across the start
  // of its first owned slot. The release is placed so that the first beat
  // enters in a cycle without a rising clk_obs edge, so t0 is the cycle
  // after. That beat is even and is b0 (on_edge 0, b0 between the clear
  // cycle and t0), or odd, so b0 enters in t0 (on_edge 1). The slot uses the
  // bound of its first cycle and ends with UPDATE, and the next slot of the
  // chain fails the new bound.
  // A retune in the first cycle of entry is avoided. m_axis has then put out
  // the two held beats with no beat entering, which moves the ORx model's
  // mixer origin one beat off the calibration of NORM_GAIN.
  task automatic seq_commit_bound(bit on_edge);
    slot_t s;
    longint first;
    longint second;
    longint skid;
    longint lag;
    longint stopped;
    longint entry;
    longint due;
    logic [31:0] status;
    if (slot_origin < 0) $fatal(1, "bench: no slot origin after the reset");
    first  = slot_start(FRAME_SLOTS);
    second = first + slot_len;
    check_retune_spacing = 0;
    set_adapt(1'b1, 4'h1);
    measure_hold(skid, lag);

    // hold with the next beat even, or odd for b0 in t0
    while (cyc < first - 3000) @(posedge tb.clk_dp);
    do @(negedge tb.clk_dp); while ((entered[ADAPT_CHAIN] + skid) % 2 != longint'(on_edge));
    output_hold(1'b1);
    wait_input_stopped(stopped);
    if (stopped % 2 != longint'(on_edge))
      fail($sformatf("placement missed: input held with beat %0d next", stopped));
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_NORM_BOUND), 32'd1);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    $fwrite(fd_events, "commit %0d offset %03h value %08h\n", cyc, FUJ_RC_NORM_BOUND, 32'd1);
    while (cyc < first - 100) @(posedge tb.clk_dp);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
    if (!status[0]) fail("COMMIT_PEND low while the output is held, the commit was applied");

    // release
    entry = first + 16 + lag;
    if (obs_rise_at(entry)) entry++;
    wait_cycle_start(entry - lag);
    @(negedge tb.clk_dp);
    output_hold(1'b0);
    $fwrite(fd_events, "release %0d slot %0d entry %0d\n", cyc, first, entry);

    // placement of b0 against the clear cycle and t0
    wait_cycle_start(first + 300);
    expect_retune(first, slot_len, ADAPT_CHAIN, "slot with the commit", due);
    $display("slot with the commit: clear cycle %0d, b0 beat %0d in slot cycle %0d, t0 in slot cycle %0d",
             first, b0_beat, b0_cyc - first, (due < 0) ? due : due - first);
    $fwrite(fd_events, "placement first %0d commit %0d b0 %0d beat %0d t0 %0d\n", first, commit_cyc,
            b0_cyc, b0_beat, due);
    if (commit_cyc < 0 || commit_cyc >= first || b0_cyc < 0 || due < 0)
      fail("placement missed: no commit before the slot, no b0 or no retune");
    else if (!on_edge && !(b0_cyc > first && b0_cyc < due))
      fail($sformatf("placement missed: b0 in slot cycle %0d, t0 in %0d, b0 must fall between",
                     b0_cyc - first, due - first));
    else if (on_edge && b0_cyc != due)
      fail($sformatf("placement missed: b0 in slot cycle %0d, t0 in %0d, b0 must fall in t0",
                     b0_cyc - first, due - first));

    next_own_slot(s, 4);
    expect_outcome(s, FUJ_OUT_UPDATE);
    if (s.subband != 0) fail($sformatf("slot of sub-band %0d, L3 expected", s.subband));
    while (cyc < second + 280) @(posedge tb.clk_dp);
    expect_retune(second, slot_len, ADAPT_CHAIN, "slot after the commit", due);
    if (due < 0) fail("no retune due in the slot after the commit");
    set_adapt(1'b0, 4'h1);
    next_own_slot(s, 4);
    expect_outcome(s, FUJ_OUT_NORM_FAIL);
  endtask

  // MIN_ENERGY 0xffffffff applied in the capture of the first L3 slot after
  // reset ends it with LOW_SIGNAL and nothing stored. The value is set back
  // to 0 after that slot's alignment has ended. In the next L3 slot the same
  // commit is applied in the correlation, after the alignment has ended, and
  // the slot must end with UPDATE.
  task automatic seq_commit_energy();
    slot_t s;
    snapshot_t snap_before;
    longint first;
    longint second;
    longint at;
    longint capture_end;
    longint due;
    if (slot_origin < 0) $fatal(1, "bench: no slot origin after the reset");
    first  = slot_start(FRAME_SLOTS);
    second = first + slot_len;
    set_adapt(1'b1, 4'h1);
    snapshot("before", snap_before);
    if (snap_before.delay[0][15]) fail("DELAY[0] valid before the first slot");

    // capture of the first slot
    wait_first_own_retune(at);
    read_capture_end(at, capture_end);
    while (cyc < at + 1000) @(posedge tb.clk_dp);
    commit_setting(FUJ_RC_MIN_ENERGY, 32'hffff_ffff);
    $display("first slot: MIN_ENERGY applied at beat %0d in slot cycle %0d, retune in %0d, capture end about %0d",
             b0_beat, b0_cyc - first, at - first, capture_end - first);
    if (b0_cyc <= at + 1 || b0_cyc >= capture_end)
      fail($sformatf("placement missed: MIN_ENERGY applied in slot cycle %0d, outside the capture",
                     b0_cyc - first));

    // set back once the alignment has ended
    while (cyc < capture_end + 12000) @(posedge tb.clk_dp);
    commit_setting(FUJ_RC_MIN_ENERGY, 32'h0);
    next_own_slot(s, 4);
    expect_outcome(s, FUJ_OUT_LOW_SIGNAL);
    if (s.subband != 0) fail($sformatf("slot of sub-band %0d, L3 expected", s.subband));
    expect_nothing_stored(snap_before, FUJ_OUT_LOW_SIGNAL);

    // correlation of the second slot
    while (cyc < second + 280) @(posedge tb.clk_dp);
    expect_retune(second, slot_len, ADAPT_CHAIN, "second slot", due);
    if (due < 0) $fatal(1, "bench: no retune due in the second slot");
    set_adapt(1'b0, 4'h1);
    read_capture_end(due, capture_end);
    while (cyc < capture_end + 12000) @(posedge tb.clk_dp);
    commit_setting(FUJ_RC_MIN_ENERGY, 32'hffff_ffff);
    $display("second slot: MIN_ENERGY applied at beat %0d in slot cycle %0d, capture end about %0d",
             b0_beat, b0_cyc - second, capture_end - second);
    if (b0_cyc <= capture_end + 11500 || b0_cyc >= capture_end + 10240 + 11670)
      fail($sformatf("placement missed: MIN_ENERGY applied in slot cycle %0d, outside the correlation",
                     b0_cyc - second));
    next_own_slot(s, 4);
    if (s.valid && s.outcome == int'(FUJ_OUT_LOW_SIGNAL))
      fail("MIN_ENERGY applied in the correlation ended the slot with LOW_SIGNAL");
    else expect_outcome(s, FUJ_OUT_UPDATE);
  endtask

  // INITIAL SEQUENCE
  initial begin
    int tmp;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("DIR=%s", out_dir));
    void'($value$plusargs("SETUP=%s", setup_file));
    void'($value$plusargs("CARRIER=%s", carrier_file));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("UPDATES=%d", updates_wanted));
    void'($value$plusargs("MEASURE_FROM=%d", measure_from));
    void'($value$plusargs("MEASURE_EVERY=%d", measure_every));
    void'($value$plusargs("GAP_AT=%d", gap_at));
    void'($value$plusargs("RECORD=%d", record_streams));
    void'($value$plusargs("SUBBANDS=%h", one_subband));
    void'($value$plusargs("STALL_LEN=%d", stall_len));
    void'($value$plusargs("CLIP_SCALE=%f", clip_scale));
    if ($value$plusargs("WATCHDOG=%d", tmp)) watchdog = tmp;
    fd_slots  = $fopen($sformatf("%s/slots.txt", out_dir), "w");
    fd_events = $fopen($sformatf("%s/events.txt", out_dir), "w");
    fd_in     = $fopen($sformatf("%s/input.txt", out_dir), "w");
    fd_orx    = $fopen($sformatf("%s/orx.txt", out_dir), "w");
    if (fd_slots == 0 || fd_events == 0 || fd_in == 0 || fd_orx == 0)
      $fatal(1, "cannot open the logs in %s", out_dir);
    load_carrier();
    reset_both();
    run_setup();

    case (test_name)
      "loop": seq_loop(4'hf);
      "loop3": seq_loop(4'h3);
      "stable": seq_loop(4'hf);
      "slot": seq_slot(2);
      "op3": seq_op3();
      "idle": seq_gap(1'b0);
      "stall": seq_gap(1'b1);
      "op2": seq_op2(4);
      "delay": seq_delay();
      "reset_obs": seq_reset_obs();
      "reset_dp": seq_reset_dp();
      "r21_norm": seq_r21_norm();
      "r21_overrun": seq_r21_overrun();
      "r25": seq_r25();
      "r47": seq_r47();
      "r411": seq_r411();
      "r23": seq_r23(2);
      "op4": seq_op4(updates_wanted, 8);
      "settle": seq_settle(3);
      "r512": seq_r512();
      "slot_parity": seq_slot_parity(updates_wanted);
      "r57": seq_r57();
      "r45": seq_r45();
      "ref_start": seq_slot(1);
      "obs_restart": seq_obs_restart(1'b0);
      "obs_restart_late": seq_obs_restart(1'b1);
      "regs_hw": seq_regs_hw();
      "fr5": seq_fr5();
      "r58": seq_r58();
      "r44": seq_r44();
      "obs_reset_next": seq_obs_reset_next(1'b0);
      "obs_reset_idle": seq_obs_reset_next(1'b1);
      "search_reconfig": seq_search_end(1'b0);
      "search_orx_lost": seq_search_end(1'b1);
      "search_overrun": seq_search_overrun();
      "search_low_signal": seq_search_low_signal();
      "wc_obs_reset": seq_wc_obs_reset();
      "corr_orx_lost": seq_corr_orx_lost();
      "commit_clear": seq_commit_bound(1'b0);
      "commit_t0": seq_commit_bound(1'b1);
      "min_energy": seq_commit_energy();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (orx_contract_errors != 0) fail($sformatf("%0d ORx contract errors", orx_contract_errors));
    if (orx_starved != 0)
      $display("note: %0d ORx samples needed PA output not yet made", orx_starved);
    $display("cycles %0d, retunes %0d, ORx samples accepted %0d, idle beats %0d, stall cycles %0d",
             cyc, retunes, orx_accepted, idle_beats_sent, stall_cycles_sent);
    $fclose(fd_slots);
    $fclose(fd_events);
    $fclose(fd_in);
    $fclose(fd_orx);
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
