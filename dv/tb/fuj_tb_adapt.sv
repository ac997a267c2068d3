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
  localparam integer HALF_DP = 1085;  // ps, 460.8 MHz rounded to whole picoseconds
  localparam integer HALF_OBS = 2 * HALF_DP;
  localparam integer CARRIER_MAX = 65536;
  localparam integer APB_HANG = 2000;
  localparam integer POLL_EVERY = 256;
  localparam integer MEASURE_BEATS = 8192;  // 16,384 samples for the Welch estimate
  localparam integer ADAPT_CHAIN = 0;

  // CLOCKS
  // One process makes both clocks, so with no offset every rising clk_obs
  // edge falls in the same time step as a rising clk_dp edge. The offset
  // delays clk_obs by whole picoseconds.
  logic clk_dp = 1'b0;
  logic clk_obs = 1'b0;
  int   clk_offset = 0;

  initial begin
    longint t_dp;
    longint t_obs;
    longint t_next;
    void'($value$plusargs("CLK_OFFSET=%d", clk_offset));
    if (clk_offset < 0 || clk_offset >= 2 * HALF_OBS)
      $fatal(1, "CLK_OFFSET outside 0 .. %0d", 2 * HALF_OBS - 1);
    t_dp  = HALF_DP;
    t_obs = HALF_DP + clk_offset;
    forever begin
      t_next = (t_dp < t_obs) ? t_dp : t_obs;
      #(t_next - $time);
      if (t_dp == t_next) begin
        clk_dp = ~clk_dp;
        t_dp += HALF_DP;
      end
      if (t_obs == t_next) begin
        clk_obs = ~clk_obs;
        t_obs += HALF_OBS;
      end
    end
  end

  // DUT PORTS
  logic                  rst_dp_n = 1'b1;
  logic                  rst_obs_n = 1'b1;
  logic [   N_CHAIN-1:0] s_axis_tvalid = '0;
  wire  [   N_CHAIN-1:0] s_axis_tready;
  logic [N_CHAIN*64-1:0] s_axis_tdata = '0;
  wire  [   N_CHAIN-1:0] m_axis_tvalid;
  logic [   N_CHAIN-1:0] m_axis_tready = '0;
  wire  [N_CHAIN*64-1:0] m_axis_tdata;
  wire                   s_axis_orx_tvalid;
  wire                   s_axis_orx_tready;
  wire  [          31:0] s_axis_orx_tdata;
  wire  [           4:0] s_axis_orx_tuser;
  wire                   orx_retune;
  wire  [           2:0] orx_chain;
  wire  [          15:0] orx_tune;
  wire  [          15:0] orx_settle;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          15:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  wire  [          31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire  [   N_CHAIN-1:0] irq;

  fuj_dpd_top #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FARROW_EN)
  ) u_dut (
      .clk_dp(clk_dp),
      .rst_dp_n(rst_dp_n),
      .clk_obs(clk_obs),
      .rst_obs_n(rst_obs_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .s_axis_orx_tvalid(s_axis_orx_tvalid),
      .s_axis_orx_tready(s_axis_orx_tready),
      .s_axis_orx_tdata(s_axis_orx_tdata),
      .s_axis_orx_tuser(s_axis_orx_tuser),
      .orx_retune(orx_retune),
      .orx_chain(orx_chain),
      .orx_tune(orx_tune),
      .orx_settle(orx_settle),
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
      .irq(irq)
  );

  // TEST SETTINGS
  string test_name = "loop";
  string out_dir = ".";
  string setup_file = "";
  string carrier_file = "dv/tests/cases/carrier_100m.hex";
  int unsigned seed = 1;
  longint watchdog = 2000000;
  int updates_wanted = 16;
  int gap_at = 1500;  // cycles from the retune to the injected gap
  int record_streams = 0;
  int orx_on_grid = 0;
  logic [3:0] one_subband = 4'h1;  // sub-band of the single-sub-band sequences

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

  always @(posedge clk_dp) begin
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

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      for (int c = 0; c < N_CHAIN; c++) begin
        entered[c] = 0;
        entered_q[c] <= 0;
        out_q[c].delete();
        out_head[c] <= -1;
      end
      s_axis_tvalid <= '0;
      m_axis_tready <= '0;
    end else begin
      for (int c = 0; c < N_CHAIN; c++) begin
        if (m_axis_tvalid[c] && m_axis_tready[c]) begin
          if (out_q[c].size() == 0)
            fail($sformatf("chain %0d put out a beat that never entered", c));
          else void'(out_q[c].pop_front());
        end
        if (s_axis_tready[c]) begin
          if (s_axis_tvalid[c]) begin
            out_q[c].push_back(entered[c]);
            if (record_streams != 0 && c == ADAPT_CHAIN && (cyc < 20000 || cyc < record_until))
              $fwrite(fd_in, "%0d %0d %016h\n", cyc, entered[c], s_axis_tdata[64*c+:64]);
            data_pos[c]++;
          end
          entered[c]++;
        end
        out_head[c]  <= (out_q[c].size() != 0) ? out_q[c][0] : -1;
        entered_q[c] <= entered[c];

        // next offer, held until it enters
        if (s_axis_tready[c] || !s_axis_tvalid[c]) begin
          if (in_idle_req[c] && s_axis_tvalid[c]) begin
            s_axis_tvalid[c] <= 1'b0;
            in_idle_req[c] = 0;
            idle_beats_sent++;
          end else begin
            s_axis_tvalid[c] <= 1'b1;
            s_axis_tdata[64*c+:64] <= carrier_beat(c, data_pos[c]);
          end
        end
        if (out_stall_left[c] > 0) begin
          m_axis_tready[c] <= 1'b0;
          out_stall_left[c]--;
          stall_cycles_sent++;
        end else begin
          m_axis_tready[c] <= 1'b1;
        end
      end
    end
  end

  // PA MODELS
  for (genvar c = 0; c < N_CHAIN; c++) begin : g_pa
    assign pa_valid[c] = m_axis_tvalid[c] && m_axis_tready[c];
    assign pa_beat[64*c+:64] = 64'(out_head[c]);
    assign pa_data[64*c+:64] = m_axis_tdata[64*c+:64];

    fuj_pa_model u_pa (
        .clk(clk_dp),
        .in_valid(pa_valid[c]),
        .in_beat(pa_beat[64*c+:64]),
        .in_data(pa_data[64*c+:64]),
        .out_valid(pa_out_valid[c]),
        .out_beat(pa_out_beat[64*c+:64]),
        .out_data(pa_out_data[64*c+:64])
    );
  end

  // PA OUTPUT RECORDING
  int fd_pa = 0;
  longint pa_record_left = 0;
  longint pa_record_last = -1;
  longint pa_record_gaps = 0;

  always @(posedge clk_dp) begin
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

  // The PA model registers its beat once, so its output trails pa_data by a
  // cycle. The recorder writes the PA input of the same beat beside it.
  logic [64*N_CHAIN-1:0] pa_data_d;
  always @(posedge clk_dp) pa_data_d <= pa_data;

  task automatic record_pa(string name);
    fd_pa = $fopen($sformatf("%s/%s", out_dir, name), "w");
    if (fd_pa == 0) $fatal(1, "cannot open %s/%s", out_dir, name);
    pa_record_last = -1;
    pa_record_gaps = 0;
    pa_record_left = MEASURE_BEATS;
    while (pa_record_left > 0) @(posedge clk_dp);
    @(posedge clk_dp);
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
      .clk_dp(clk_dp),
      .clk_obs(clk_obs),
      .rst_obs_n(rst_obs_n),
      .pa_valid(pa_out_valid),
      .pa_beat(pa_out_beat),
      .pa_data(pa_out_data),
      .orx_retune(orx_retune),
      .orx_chain(orx_chain),
      .orx_tune(orx_tune),
      .orx_settle(orx_settle),
      .s_axis_orx_tvalid(s_axis_orx_tvalid),
      .s_axis_orx_tready(s_axis_orx_tready),
      .s_axis_orx_tdata(s_axis_orx_tdata),
      .s_axis_orx_tuser(s_axis_orx_tuser),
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
  longint orx_accepted = 0;

  always @(posedge clk_obs) begin
    if (s_axis_orx_tvalid && s_axis_orx_tready) begin
      if (record_streams != 0 && cyc < record_until)
        $fwrite(
            fd_orx,
            "%0d %0d %0d %0d %08h %02h\n",
            cyc,
            orx_accepted,
            orx_out_tune,
            orx_out_index,
            s_axis_orx_tdata,
            s_axis_orx_tuser
        );
      orx_accepted++;
    end
  end

  // RETUNE MONITOR
  // The beat that enters in the first cycle of the pulse fixes the latched
  // NCO phase. The ORx model reports its own mixer origin n_a on the tuning
  // edge, and the loop phase in NORM_GAIN assumes n_r - n_a = 2 L + 1.
  bit retune_prev = 0;
  longint retune_cyc[$];
  longint retune_beat[$];
  int retunes = 0;
  int tune_checked = 0;

  always @(posedge clk_dp) begin
    if (rst_dp_n && orx_retune && !retune_prev) begin
      if (!s_axis_tready[orx_chain])
        fail("orx_retune rose in a cycle in which the owner enters no beat");
      if (retune_cyc.size() != 0) begin
        longint spacing;
        spacing = (cyc - retune_cyc[$]) % slot_len;
        if (spacing > 8 && spacing < slot_len - 8)
          fail($sformatf(
               "retune %0d cycles after a slot boundary, the slot length is %0d", spacing, slot_len
               ));
      end
      retune_cyc.push_back(cyc);
      retune_beat.push_back(entered_q[orx_chain]);
      $fwrite(fd_events, "retune %0d chain %0d beat %0d tune %04h settle %0d fine %0d\n", cyc,
              orx_chain, entered_q[orx_chain], orx_tune, orx_settle,
              (orx_on_grid != 0) ? int'((2 * entered_q[orx_chain] + 3) % 4) : orx_fine);
      retunes++;
      if (orx_chain == 3'(ADAPT_CHAIN)) record_until = cyc + 24000;

      // the ORx on the chain's sub-band grid, so that the loop delay is a whole sub-band sample
      if (orx_on_grid != 0) orx_fine <= int'((2 * entered_q[orx_chain] + 3) % 4);
    end
    retune_prev <= orx_retune;
    if (!rst_dp_n && (orx_retune || orx_chain != 0 || orx_tune != 0 || orx_settle != 0))
      fail($sformatf(
           "ORx outputs not low in a datapath reset: retune %0d chain %0d tune %04h settle %0d",
           orx_retune,
           orx_chain,
           orx_tune,
           orx_settle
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

  // APB MASTER
  longint apb_start_cyc;
  int apb_wait_states;

  task automatic apb_access(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    int edges;
    apb_start_cyc = cyc;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'd0;
    @(posedge clk_dp);
    penable <= 1'b1;
    edges = 0;
    do begin
      @(posedge clk_dp);
      edges++;
      if (edges > APB_HANG) $fatal(1, "APB access to %04h has no pready", addr);
    end while (pready !== 1'b1);
    rdata = prdata;
    err = pslverr;
    apb_wait_states = edges - 1;
    $fwrite(fd_events, "apb %s %0d %04h %08h %0d %0d\n", write ? "W" : "R", cyc, addr,
            write ? wdata : rdata, err, apb_wait_states);
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk_dp);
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
  task automatic next_slot(output slot_t s);
    logic [31:0] status;
    logic [31:0] word;
    int index;
    longint spacing;
    bit own;
    own = 0;
    forever begin
      repeat (POLL_EVERY) @(posedge clk_dp);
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
    if (own && s.valid && s.outcome == int'(FUJ_OUT_OVERRUN)) begin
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
  // The resets fall after time 0, so the asynchronous reset acts on the random initial state.
  task automatic reset_both();
    #100;
    rst_dp_n  = 1'b0;
    rst_obs_n = 1'b0;
    repeat (8) @(posedge clk_dp);
    @(negedge clk_dp);
    rst_dp_n  = 1'b1;
    rst_obs_n = 1'b1;
    repeat (64) @(posedge clk_dp);
  endtask

  task automatic set_bypass(bit bypass);
    logic [31:0] status;
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_FWD_CTRL), {31'd0, bypass});
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_COMMIT), 32'd1);
    $fwrite(fd_events, "commit %0d bypass %0d\n", cyc, bypass);
    do apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status); while (status[0]);

    // the correction is unspecified for 32 beats around the boundary
    repeat (LAT + 64) @(posedge clk_dp);
  endtask

  task automatic set_adapt(bit enable, logic [3:0] subbands);
    apb_write(chain_addr(ADAPT_CHAIN, FUJ_RC_CTRL), {24'd0, subbands, 3'd0, enable});
    $fwrite(fd_events, "ctrl %0d adapt %0d subbands %1h\n", cyc, enable, subbands);
  endtask

  // Word 12 holds the bank's shift where the build has one; a pslverr there reads as no shift.
  task automatic read_bank(int subband, int bank, output logic [31:0] words[13]);
    bit err;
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
    for (int sb = 0; sb < 4; sb++) begin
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
    logic [31:0] banks[4][2][12];
    logic [31:0] delay[4];
    longint res[4];
    longint energy[4];
    logic [31:0] updates[4];
    logic [31:0] fail_cnt;
    logic [31:0] status;
  } snapshot_t;

  task automatic snapshot(string tag, output snapshot_t snap);
    logic [31:0] words[13];
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), snap.status);
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_FAIL_CNT), snap.fail_cnt);
    $fwrite(fd_events, "status %s %0d %08h fail %0d\n", tag, cyc, snap.status, snap.fail_cnt);
    for (int sb = 0; sb < 4; sb++) begin
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_DELAY + 12'(4 * sb)), snap.delay[sb]);
      read48(chain_addr(ADAPT_CHAIN, FUJ_RC_RES_POWER + 12'(8 * sb)), snap.res[sb]);
      read48(chain_addr(ADAPT_CHAIN, FUJ_RC_REF_ENERGY + 12'(8 * sb)), snap.energy[sb]);
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_UPDATE_CNT + 12'(4 * sb)), snap.updates[sb]);
      $fwrite(fd_events, "subband %s %0d %0d delay %08h res %0d energy %0d updates %0d\n", tag,
              cyc, sb, snap.delay[sb], snap.res[sb], snap.energy[sb], snap.updates[sb]);
      for (int k = 0; k < 2; k++) begin
        read_bank(sb, k, words);
        $fwrite(fd_events, "bank %s %0d %0d %0d", tag, cyc, sb, k);
        for (int i = 0; i < 12; i++) begin
          snap.banks[sb][k][i] = words[i];
          $fwrite(fd_events, " %08h", words[i]);
        end
        $fwrite(fd_events, " %08h", words[12]);
        $fwrite(fd_events, "\n");
      end
    end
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
      for (int i = 0; i < 12; i++) if (a.banks[sb][k][i] != b.banks[sb][k][i]) n++;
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
    while (retunes == start_count) @(posedge clk_dp);
    at = cyc;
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
    bit enabled;
    bit want;
    set_bypass(1'b1);
    record_pa("pa_bypass.txt");
    set_bypass(1'b0);
    set_adapt(1'b1, subbands);
    enabled = 1;
    slot_count = 0;
    own_count = 0;

    // ADAPT_EN is cleared during the slot that can make the last update and set again when
    // that slot fails, so no update beyond the wanted number is made.
    while (updates_seen < updates_wanted && own_count < 2 * updates_wanted + 8) begin
      logic [31:0] status;
      next_slot(s);
      slot_count++;
      if (s.own) own_count++;
      if (updates_seen >= updates_wanted) break;

      // a quarantined chain owns no more slots
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_STATUS), status);
      if (status[2]) begin
        fail($sformatf("chain quarantined after %0d updates in %0d slots", updates_seen, own_count));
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
    wait_retune(at);
    while (orx_chain != 3'(ADAPT_CHAIN)) wait_retune(at);
    set_adapt(1'b0, 4'hf);
    while (cyc < at + gap_at) @(posedge clk_dp);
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
    while (cyc < at + 1500) @(posedge clk_dp);
    #333;
    rst_obs_n = 1'b0;
    $fwrite(fd_events, "obs_reset %0d\n", cyc);
    repeat (100) @(posedge clk_dp);
    #333;
    rst_obs_n = 1'b1;

    // the observation side leaves reset on the second clk_obs edge
    repeat (2) @(posedge clk_obs);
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
    while (cyc < at + 1500) @(posedge clk_dp);
    #333;
    rst_dp_n = 1'b0;
    $fwrite(fd_events, "dp_reset %0d\n", cyc);
    repeat (50) @(posedge clk_dp);
    #333;
    rst_dp_n = 1'b1;

    // the synchronized reset is released on the second edge, so the access starts in the cycle after
    repeat (2) @(posedge clk_dp);
    first_cycle_read("datapath");
    if (orx_retune || orx_chain != 0 || orx_tune != 0 || orx_settle != 0)
      fail("ORx control outputs not low after the datapath reset");
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_CTRL), word);
    if (word != 0) fail($sformatf("CTRL %08h after the datapath reset", word));
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_NCO3_FREQ), word);
    if (word != 0) fail($sformatf("NCO3_FREQ %08h after the datapath reset", word));
    apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_LAST_OUTCOME), word);
    if (word != 0) fail($sformatf("LAST_OUTCOME %08h after the datapath reset", word));
    apb_read(16'(FUJ_RG_FRAME_LEN), word);
    if (word != FRAME_SLOTS) fail($sformatf("FRAME_LEN %0d after the datapath reset", word));
    for (int sb = 0; sb < 4; sb++) begin
      read48(chain_addr(ADAPT_CHAIN, FUJ_RC_RES_POWER + 12'(8 * sb)), wide);
      if (wide != 0) fail($sformatf("RES_POWER[%0d] %0d after the datapath reset", sb, wide));
      apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_UPDATE_CNT + 12'(4 * sb)), word);
      if (word != 0) fail($sformatf("UPDATE_CNT[%0d] %0d after the datapath reset", sb, word));
      for (int k = 0; k < 2; k++)
      for (int i = 0; i < 12; i++) begin
        apb_read(chain_addr(ADAPT_CHAIN, FUJ_RC_COEF + 12'(128 * sb + 64 * k + 4 * i)), word);
        if (word != 0)
          fail($sformatf("COEF[%0d][%0d][%0d] %08h after the datapath reset", sb, k, i, word));
      end
    end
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
    void'($value$plusargs("GAP_AT=%d", gap_at));
    void'($value$plusargs("RECORD=%d", record_streams));
    void'($value$plusargs("SUBBANDS=%h", one_subband));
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
      "slot": seq_slot(2);
      "op3": seq_op3();
      "idle": seq_gap(1'b0);
      "stall": seq_gap(1'b1);
      "op2": seq_op2(4);
      "delay": seq_delay();
      "reset_obs": seq_reset_obs();
      "reset_dp": seq_reset_dp();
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
