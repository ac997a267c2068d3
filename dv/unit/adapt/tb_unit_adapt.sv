// Smoke test of the closed adaptation loop at the top level, two chains and two frame slots.
`timescale 1ps / 1ps

module tb_unit_adapt;
  parameter int N_CHAIN = 2;
  parameter int FRAME_SLOTS = 2;
  parameter int FIFTH_EN = 1;
  parameter int CFR_EN = 0;

  localparam int T_DP = 2170;  // clk_dp period, ps
  localparam int SLOT_LEN = 40960;
  localparam int SETTLE = 40;  // clk_obs cycles
  localparam int ORX_DELAY = 3;  // sub-band samples added by the ORx model
  // about the loop delay, which the CFR latency leaves unchanged
  localparam int NOM_DELAY = ORX_DELAY + 33;
  localparam int ALIGN_Q = 4;
  localparam logic [31:0] NCO3 = 32'h0b00_0000;
  localparam logic [31:0] NCO5 = 32'h1700_0000;
  localparam int N_SLOTS = 8;  // slots checked after the frame commit
  localparam longint WATCHDOG = 64'd600_000;

  // budget of the slot, from the slot anatomy
  localparam int CAP_MAX = 8192;
  localparam int CORR_NOMINAL = 12010;  // 1,945 samples of 6 cycles and the replay start
  localparam int SOLVE_MAX = 2500;
  localparam int ALIGN_MAX = 11500;
  localparam int RETUNE_MAX = 256;
  localparam int CAP_PHASE_MAX = 16384;
  localparam int SLOT_BUDGET = 40960;
  localparam int NSB_BUILT = (FIFTH_EN != 0) ? 4 : 2;

  // outcome codes of the outcome table
  localparam bit [3:0] O_UPDATE = 4'd0;
  localparam bit [3:0] O_IDLE = 4'd1;
  localparam bit [3:0] O_ROLLBACK = 4'd13;

  // CLOCKS
  // clk_obs rises on every second clk_dp edge.
  logic clk_dp = 1'b0;
  logic clk_obs = 1'b0;
  bit obs_phase = 1'b0;
  longint cyc = 0;
  bit edge_is_obs;  // the current clk_dp cycle started on a clk_obs edge

  // The resets fall before the first clock edge, so every flop with an
  // asynchronous reset is cleared before the checkers sample it.
  initial begin
    #(T_DP);
    forever begin
      clk_dp  = 1'b1;
      clk_obs = !obs_phase;
      #(T_DP / 2);
      clk_dp = 1'b0;
      #(T_DP - T_DP / 2);
      obs_phase = !obs_phase;
    end
  end

  always @(posedge clk_dp) begin
    cyc <= cyc + 1;
    edge_is_obs <= clk_obs;
    if (cyc > WATCHDOG) $fatal(1, "tb_unit_adapt: watchdog at cycle %0d", cyc);
  end

  // DUT
  logic rst_dp_n = 1'b1;
  logic rst_obs_n = 1'b1;

  initial begin
    #1;
    rst_dp_n  = 1'b0;
    rst_obs_n = 1'b0;
  end
  logic [N_CHAIN-1:0] s_axis_tvalid = '0;
  wire [N_CHAIN-1:0] s_axis_tready;
  logic [N_CHAIN*64-1:0] s_axis_tdata = '0;
  wire [N_CHAIN-1:0] m_axis_tvalid;
  wire [N_CHAIN*64-1:0] m_axis_tdata;
  wire s_axis_orx_tvalid;
  wire s_axis_orx_tready;
  wire [31:0] s_axis_orx_tdata;
  wire [4:0] s_axis_orx_tuser;
  wire orx_retune;
  wire [2:0] orx_chain;
  wire [15:0] orx_tune;
  wire [15:0] orx_settle;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hf;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [N_CHAIN-1:0] irq;

  fuj_dpd_top #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FIFTH_EN)
  ) dut (
      .clk_dp(clk_dp),
      .rst_dp_n(rst_dp_n),
      .clk_obs(clk_obs),
      .rst_obs_n(rst_obs_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready({N_CHAIN{1'b1}}),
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
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  int errors = 0;
  longint t_commit = 0;
  bit commit_open = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cyc, msg);
  endfunction

  // RANDOM SOURCE
  longint unsigned rng = 64'h9e37_79b9_7f4a_7c15;

  function automatic logic [31:0] rnd32();
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    return 32'((rng * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic logic [15:0] rnd_comp(int amp);
    int v;
    v = int'(rnd32() % (2 * amp + 1)) - amp;
    return 16'(v);
  endfunction

  // CHAIN TRAFFIC
  // Both chains run full-rate valid beats with no backpressure, so every
  // owned slot can capture.
  bit traffic = 1'b0;

  always @(posedge clk_dp) begin
    for (int c = 0; c < N_CHAIN; c++) begin
      if (!traffic) begin
        s_axis_tvalid[c] <= 1'b0;
      end else if (!s_axis_tvalid[c] || s_axis_tready[c]) begin
        s_axis_tvalid[c] <= 1'b1;
        s_axis_tdata[c*64+:64] <= {rnd_comp(6000), rnd_comp(6000), rnd_comp(6000), rnd_comp(6000)};
      end
    end
  end

  // PA AND ORX MODELS
  // The ORx observes the PA output of the tuned chain, so its sub-band
  // carries the chain's own distortion and the alignment finds a peak.
  longint entered[N_CHAIN];
  longint out_head[N_CHAIN];
  longint out_q[N_CHAIN][$];
  logic [N_CHAIN-1:0] pa_in_valid;
  logic [64*N_CHAIN-1:0] pa_in_beat;
  logic [N_CHAIN-1:0] pa_out_valid;
  logic [64*N_CHAIN-1:0] pa_out_beat;
  logic [64*N_CHAIN-1:0] pa_out_data;
  int orx_tune_count;
  longint orx_tune_sample;
  int orx_tune_subband;
  longint orx_out_index;
  int orx_out_tune;
  int orx_contract_errors;
  longint orx_starved;

  initial begin
    for (int c = 0; c < N_CHAIN; c++) begin
      entered[c]  = 0;
      out_head[c] = -1;
    end
  end

  always @(posedge clk_dp) begin
    for (int c = 0; c < N_CHAIN; c++) begin
      if (!dut.rst_dp_sync_n) begin
        entered[c] = 0;
        out_q[c].delete();
      end else begin
        if (m_axis_tvalid[c]) begin
          if (out_q[c].size() == 0) fail($sformatf("chain %0d put out a beat that never entered", c));
          else void'(out_q[c].pop_front());
        end
        if (s_axis_tready[c]) begin
          if (s_axis_tvalid[c]) out_q[c].push_back(entered[c]);
          entered[c]++;
        end
      end
      out_head[c] <= (out_q[c].size() != 0) ? out_q[c][0] : -1;
    end
  end

  for (genvar c = 0; c < N_CHAIN; c++) begin : g_pa
    assign pa_in_valid[c] = m_axis_tvalid[c];
    assign pa_in_beat[64*c+:64] = 64'(out_head[c]);

    fuj_pa_model u_pa (
        .clk(clk_dp),
        .in_valid(pa_in_valid[c]),
        .in_beat(pa_in_beat[64*c+:64]),
        .in_data(m_axis_tdata[64*c+:64]),
        .out_valid(pa_out_valid[c]),
        .out_beat(pa_out_beat[64*c+:64]),
        .out_data(pa_out_data[64*c+:64])
    );
  end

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
      .cfg_delay(ORX_DELAY),
      .cfg_fine_delay(1),
      .cfg_gain_third(1.0),
      .cfg_gain_fifth(8.0),
      .cfg_noise_dbfs(-80.0),
      .cfg_seed(7),
      .cmd_scale(1.0),
      .cmd_stop(1'b0),
      .cmd_wrong_tag(1'b0),
      .cmd_extra_delay(0),
      .tune_count(orx_tune_count),
      .tune_sample(orx_tune_sample),
      .tune_subband(orx_tune_subband),
      .out_index(orx_out_index),
      .out_tune(orx_out_tune),
      .contract_errors(orx_contract_errors),
      .starved(orx_starved)
  );

  // APB
  // An access is driven after a rising edge and sampled at the next one, so
  // the cycle that ends with pready high is the cycle in which it completes.
  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    @(posedge clk_dp);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= addr;
    pwdata <= data;
    pstrb <= 4'hf;
    @(posedge clk_dp);
    penable <= 1'b1;
    do @(posedge clk_dp); while (pready !== 1'b1);
    if (pslverr) fail($sformatf("pslverr on write of %04x", addr));
    if (addr == chain_reg(0, 'h004)) begin
      t_commit = cyc;
      commit_open = 1'b1;
    end
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    @(posedge clk_dp);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    @(posedge clk_dp);
    penable <= 1'b1;
    do @(posedge clk_dp); while (pready !== 1'b1);
    data = prdata;
    if (pslverr) fail($sformatf("pslverr on read of %04x", addr));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  function automatic logic [15:0] chain_reg(int c, int offset);
    return 16'(32'h1000 * (c + 1) + offset);
  endfunction

  // sub-band in bits 15:14 and the pair frequency in bits 13:0, as the ORx model reads it
  function automatic logic [31:0] tune_code(int s);
    logic [31:0] freq;
    freq = (s >= 2) ? NCO5 : NCO3;
    return 32'({2'(s), freq[29:16]});
  endfunction

  // ORX CONTROLS IN RESET
  int orx_reset_checked = 0;

  always @(negedge clk_dp) begin
    if (!dut.rst_dp_sync_n) begin
      orx_reset_checked++;
      if (orx_retune || orx_chain != '0 || orx_tune != '0 || orx_settle != '0)
        fail("ORx controls not low in datapath reset");
    end
  end

  // RETUNE PULSE AND PHASE
  // Sampled on the falling edge, when the cycle's value is settled. The
  // phase index given to the front must be that of sample 0 of the owner's
  // beat entering in the first cycle of the pulse, counted from the
  // boundary beat b0 at which the commit of the frequency words applied.
  int retune_len = 0;
  int retunes = 0;
  longint beats0 = 0;  // beats entered into chain 0
  longint b0 = -1;
  int theta_checked = 0;

  always @(negedge clk_dp) begin
    if (dut.rst_dp_sync_n) begin
      if (commit_open && cyc > t_commit && s_axis_tready[0] && beats0 % 2 == 0) begin
        b0 = beats0;
        commit_open = 1'b0;
      end
      if (orx_retune) begin
        if (retune_len == 0) begin
          logic [31:0] freq;
          logic [31:0] phase;
          freq  = orx_tune[1] ? NCO5 : NCO3;
          phase = 32'(2 * (beats0 - b0) * longint'(freq));
          if (b0 < 0 || !s_axis_tready[0]) fail("retune without a beat or before the commit");
          else if (dut.u_adapt.ow_theta != phase[31:20])
            fail($sformatf(
                 "theta %03x at the retune, expected %03x", dut.u_adapt.ow_theta, phase[31:20]));
          else theta_checked++;
          retunes++;
          if (!edge_is_obs) fail("orx_retune does not start on a clk_obs edge");
          if (orx_chain != 3'd0)
            fail($sformatf("retune for chain %0d, which never adapts", orx_chain));
        end
        retune_len++;
      end else if (retune_len != 0) begin
        if (retune_len != 2) fail($sformatf("orx_retune high for %0d cycles", retune_len));
        retune_len = 0;
      end
      if (s_axis_tready[0]) beats0++;
    end
  end

  // SLOTS AND PHASES
  // The slot and phase strobes are taken from the top's scheduler wires,
  // because the ports show no slot boundary.
  longint slot_start_cyc = -1;
  int slots_seen = 0;
  bit owner_valid_prev = 1'b0;
  logic [2:0] owner_chain_prev = '0;
  bit ended_owned = 1'b0;  // owner of the slot that ended last
  logic [2:0] ended_chain = '0;
  longint t_retune = 0, t_cap = 0, t_cap_go = 0, t_al = 0, t_ca = 0, t_sv = 0;
  int n_cap = 0, n_al = 0, n_al_pass = 0, n_ca = 0, n_sv = 0, n_writes = 0;
  int worst_retune = 0, worst_settle = 0, worst_cap = 0, worst_cap_phase = 0;
  int worst_al = 0, worst_ca = 0, worst_sv = 0, worst_total = 0;
  int solve_cycles = -1;
  bit retune_prev = 1'b0;

  function automatic void keep_max(inout int worst, input int n);
    if (n > worst) worst = n;
  endfunction

  always @(negedge clk_dp) begin
    if (dut.rst_dp_sync_n) begin
      if (dut.sc_slot_clear) begin
        if (slot_start_cyc >= 0 && cyc - slot_start_cyc != SLOT_LEN)
          fail($sformatf("slot of %0d cycles", cyc - slot_start_cyc));
        slot_start_cyc = cyc;
        slots_seen++;
        ended_owned = owner_valid_prev;
        ended_chain = owner_chain_prev;
      end
      owner_valid_prev = dut.sc_owner_valid;
      owner_chain_prev = dut.sc_owner_chain;
      if (dut.sc_owner_valid && dut.sc_owner_chain != 3'd0)
        fail($sformatf("chain %0d owns a slot with ADAPT_EN clear", dut.sc_owner_chain));

      if (orx_retune && !retune_prev) begin
        t_retune = cyc;
        keep_max(worst_retune, int'(cyc - slot_start_cyc));
        if (cyc - slot_start_cyc > RETUNE_MAX)
          fail($sformatf("retune %0d cycles after the slot start", cyc - slot_start_cyc));
      end
      retune_prev = orx_retune;
      if (dut.sc_cap_start) t_cap = cyc;
      if (dut.u_adapt.cw_go) begin
        t_cap_go = cyc;
        keep_max(worst_settle, int'(cyc - t_cap));
      end
      if (dut.u_adapt.cp_done) begin
        int n;
        n = int'(cyc - t_cap_go);
        $display("PHASE %0d capture %0d cycles after the settle and tag wait of %0d", cyc, n,
                 t_cap_go - t_cap);
        if (n > CAP_MAX) fail($sformatf("capture took %0d cycles", n));
        keep_max(worst_cap, n);
      end
      if (dut.sc_cap_done) begin
        n_cap++;
        if (cyc - t_cap > CAP_PHASE_MAX)
          fail($sformatf("capture phase took %0d cycles", cyc - t_cap));
        keep_max(worst_cap_phase, int'(cyc - t_cap));
        $display("PHASE %0d capture phase done, outcome %0d, %0d cycles from its start", cyc,
                 dut.sc_cap_outcome, cyc - t_cap);
      end
      if (dut.sc_al_start) t_al = cyc;
      if (dut.sc_al_done) begin
        int n;
        n = int'(cyc - t_al);
        n_al++;
        $display("PHASE %0d alignment %0d cycles, outcome %0d, energy %0d", cyc, n,
                 dut.sc_al_outcome, dut.sc_al_energy);
        if (dut.sc_al_energy == 0) fail("alignment reference energy is zero");
        if (dut.sc_al_outcome != O_UPDATE)
          fail($sformatf("alignment ended with outcome %0d on a correlated ORx", dut.sc_al_outcome));
        else n_al_pass++;
        if (n > ALIGN_MAX) fail($sformatf("alignment took %0d cycles", n));
        keep_max(worst_al, n);
      end
      if (dut.sc_ca_start) t_ca = cyc;
      if (dut.sc_ca_done) begin
        int n;
        n = int'(cyc - t_ca);
        n_ca++;
        $display("PHASE %0d correlation %0d cycles, residual %0d, energy %0d", cyc, n,
                 dut.sc_ca_res, dut.sc_ca_energy);
        if (n < CORR_NOMINAL - 200 || n > CORR_NOMINAL + 200)
          fail($sformatf("correlation took %0d cycles", n));
        keep_max(worst_ca, n);
      end
      if (dut.sc_sv_start) t_sv = cyc;
      if (dut.sc_sv_done) begin
        int n;
        int total;
        n = int'(cyc - t_sv);
        total = int'(cyc - slot_start_cyc);
        n_sv++;
        $display("PHASE %0d solve %0d cycles, outcome %0d, slot start to solve done %0d", cyc, n,
                 dut.sc_sv_outcome, total);
        if (n > SOLVE_MAX) fail($sformatf("solve took %0d cycles", n));
        if (solve_cycles >= 0 && n != solve_cycles)
          fail($sformatf("solve took %0d cycles, earlier %0d", n, solve_cycles));
        solve_cycles = n;
        if (total >= SLOT_BUDGET) fail($sformatf("slot work took %0d cycles", total));
        keep_max(worst_sv, n);
        keep_max(worst_total, total);
      end

      // solver writes on the bus
      if (dut.coef_wr_valid) begin
        n_writes++;
        if (!dut.sc_owner_valid || dut.coef_wr_chain != dut.sc_owner_chain)
          fail($sformatf("bus write for chain %0d outside its slot", dut.coef_wr_chain));
      end
      if (dut.sv_wr_valid && !dut.coef_wr_valid) fail("a solver write was dropped at the top");
    end
  end

  // BANK CHECKS
  logic [31:0] bank_before[N_CHAIN][4][2][12];

  task automatic read_banks(output logic [31:0] banks[N_CHAIN][4][2][12]);
    for (int c = 0; c < N_CHAIN; c++)
      for (int s = 0; s < 2; s++)
        for (int k = 0; k < 2; k++)
          for (int i = 0; i < 12; i++)
            apb_read(chain_reg(c, 'h400 + 128 * s + 64 * k + 4 * i), banks[c][s][k][i]);
  endtask

  // MAIN
  logic [31:0] rd;
  logic [31:0] banks_now[N_CHAIN][4][2][12];
  logic [3:0] sel_before;
  int n_update = 0;
  int sb_prev = -1;
  int sb_changes = 0;

  initial begin
    #(T_DP * 6);
    rst_obs_n = 1'b1;
    rst_dp_n  = 1'b1;
    repeat (5) @(posedge clk_dp);
    traffic = 1'b1;
    repeat (20) @(posedge clk_dp);

    // chain settings
    for (int c = 0; c < N_CHAIN; c++) begin
      apb_write(chain_reg(c, 'h044), NCO3);
      if (FIFTH_EN != 0) apb_write(chain_reg(c, 'h048), NCO5);
      apb_write(chain_reg(c, 'h04c), SETTLE);
      apb_write(chain_reg(c, 'h050), NOM_DELAY);
      apb_write(chain_reg(c, 'h064), ALIGN_Q);
      apb_write(chain_reg(c, 'h05c), 32'hffff_ffff);  // NORM_BOUND
      apb_write(chain_reg(c, 'h054), 32'h4000);  // LAMBDA 2^-6, keeps the noise fit well posed
      for (int s = 0; s < NSB_BUILT; s++) begin
        apb_write(chain_reg(c, 'h080 + 4 * s), tune_code(s));
        // A white input leaves its own linear part in every sub-band, so the
        // gain is kept low to keep the fitted set inside the Q2.14 range.
        apb_write(chain_reg(c, 'h090 + 4 * s), 32'h0000_0400);  // NORM_GAIN 1/16
        for (int i = 13; i < 16; i++) apb_write(chain_reg(c, 'h100 + 64 * s + 4 * i), 32'h1800);
        for (int i = 13; i < 16; i++) apb_write(chain_reg(c, 'h200 + 64 * s + 4 * i), 32'h1800);
      end
      for (int p = 0; p < NSB_BUILT / 2; p++)
      for (int i = 44; i < 48; i++) apb_write(chain_reg(c, 'h600 + 192 * p + 4 * i), 32'h1000);
      apb_write(chain_reg(c, 'h004), 32'h1);  // COMMIT
    end
    apb_write(chain_reg(0, 'h000), 32'h31);  // ADAPT_EN, L3 and U3
    apb_write(chain_reg(1, 'h000), 32'h30);  // sub-bands enabled, adaptation off

    // frame: chain 0, then chain 1, in strict mode
    for (int i = 0; i < FRAME_SLOTS; i++) apb_write(16'(32'h100 + 4 * i), 32'h8 | (i % 2));
    apb_write(16'h00c, FRAME_SLOTS);
    apb_write(16'h010, SLOT_LEN);
    apb_write(16'h008, 32'h0);
    repeat (200) @(posedge clk_dp);
    read_banks(bank_before);
    apb_write(16'h014, 32'h1);  // FRAME_COMMIT

    // The frame applies at the next frame boundary, after the first idle frame.
    apb_read(chain_reg(0, 'h008), rd);
    sel_before = rd[11:8];
    do begin
      repeat (1000) @(posedge clk_dp);
      apb_read(16'h018, rd);
    end while (rd[0]);
    $display("frame applied at cycle %0d", cyc);

    // one check per slot, after the slot has ended
    for (int n = 0; n < N_SLOTS; n++) begin
      int slot_no;
      slot_no = slots_seen;
      while (slots_seen == slot_no) @(posedge clk_dp);
      repeat (300) @(posedge clk_dp);

      apb_read(chain_reg(0, 'h02c), rd);
      if (ended_owned) begin
        if (ended_chain != 3'd0) fail($sformatf("slot owned by chain %0d", ended_chain));
        $display("SLOT %0d chain 0 LAST_OUTCOME %03x: outcome %0d, sub-band %0d", slot_no, rd[8:0],
                 rd[3:0], rd[5:4]);
        if (!rd[8]) fail("LAST_OUTCOME not valid after an owned slot");
        if (int'(rd[5:4]) == sb_prev) fail("LAST_OUTCOME names the same sub-band twice running");
        if (sb_prev >= 0) sb_changes++;
        sb_prev = int'(rd[5:4]);
        if (rd[3:0] == O_UPDATE) begin
          n_update++;
          apb_read(chain_reg(0, 'h008), rd);
          if (rd[11:8] != (sel_before ^ (4'b1 << sb_prev)))
            fail($sformatf(
                 "BANK_SEL %x after an update of sub-band %0d, %x before",
                 rd[11:8],
                 sb_prev,
                 sel_before
                 ));
          sel_before = rd[11:8];
        end else if (rd[3:0] == O_ROLLBACK) begin
          apb_read(chain_reg(0, 'h008), rd);
          sel_before = rd[11:8];
        end
      end else begin
        apb_read(chain_reg(1, 'h02c), rd);
        $display("SLOT %0d chain 1 LAST_OUTCOME %03x", slot_no, rd[8:0]);
      end
      apb_read(16'h018, rd);
      if (rd[19] && rd[18:16] != 3'd0) fail($sformatf("SCHED_STATUS owner %0d", rd[18:16]));
    end

    // chain 1 banks untouched, chain 0 written only in the inactive bank
    read_banks(banks_now);
    for (int s = 0; s < 2; s++)
    for (int k = 0; k < 2; k++)
    for (int i = 0; i < 12; i++) begin
      if (banks_now[1][s][k][i] !== bank_before[1][s][k][i])
        fail($sformatf("chain 1 COEF[%0d][%0d][%0d] changed", s, k, i));
    end
    if (n_update > 0) begin
      int nonzero = 0;
      for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
      for (int i = 0; i < 12; i++) if (banks_now[0][s][k][i] != 0) nonzero++;
      if (nonzero == 0) fail("updates reported, but chain 0's banks are all zero");
    end

    // delays stored by the alignment, inside the window around NOM_DELAY
    for (int s = 0; s < 2; s++) begin
      int di;
      apb_read(chain_reg(0, 'h0f0 + 4 * s), rd);
      di = int'($signed(rd[11:0]));
      $display("DELAY[%0d] %04x: valid %0d, integer %0d, eighths %0d, NOM_DELAY %0d", s, rd[15:0],
               rd[15], di, rd[14:12], NOM_DELAY);
      if (!rd[15]) fail($sformatf("no delay stored for sub-band %0d", s));
      else if (di < NOM_DELAY - 33 || di > NOM_DELAY + 32)
        fail($sformatf("stored delay %0d outside the window around %0d", di, NOM_DELAY));
    end

    if (retunes < N_SLOTS / 2) fail($sformatf("%0d retunes in %0d slots", retunes, N_SLOTS));
    if (orx_contract_errors != 0) fail($sformatf("%0d ORx contract errors", orx_contract_errors));
    if (n_al_pass == 0) fail("no alignment passed, so the later phases went unmeasured");
    if (n_sv == 0) fail("no slot reached the solve phase");
    if (n_update == 0 || n_writes == 0) fail("no update, so the bank writes went unchecked");
    if (theta_checked == 0) fail("no retune phase index checked");
    if (orx_reset_checked == 0) fail("no cycle of datapath reset checked");
    $display("tb_unit_adapt: %0d retune phase indexes checked", theta_checked);
    if (sb_changes == 0) fail("LAST_OUTCOME was never seen to change sub-band");
    $display(
        "tb_unit_adapt: %0d slots, %0d retunes, phases done %0d capture %0d align %0d corr %0d solve",
        slots_seen, retunes, n_cap, n_al, n_ca, n_sv);
    $display("tb_unit_adapt: %0d updates, %0d bus writes", n_update, n_writes);
    $display("SLOT PHASES, largest cycles: retune wait %0d, settle and tag wait %0d, capture %0d",
             worst_retune, worst_settle, worst_cap);
    $display("SLOT PHASES, largest cycles: capture phase %0d, alignment %0d, correlation %0d",
             worst_cap_phase, worst_al, worst_ca);
    $display("SLOT PHASES, largest cycles: solve %0d, slot start to solve done %0d of %0d",
             worst_sv, worst_total, SLOT_BUDGET);
    if (errors != 0) $fatal(1, "tb_unit_adapt: %0d errors", errors);
    $display("PASS");
    $finish;
  end
endmodule
