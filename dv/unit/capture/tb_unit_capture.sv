`timescale 1ns / 10ps

module tb_unit_capture;

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam int N_CHAIN = 2;
  localparam int LAT_PHASE = 6;  // entry to the extractor input, adv cycles
  localparam int WAIT_LIMIT = 40000;  // cycles any one phase may take
  localparam int SB_TAP_W = FUJ_XTAPS * FUJ_TAP_W;

  // slot kinds
  localparam int K_NORMAL = 0;
  localparam int K_GAP_IDLE = 1;  // one idle beat of the owner inside the window
  localparam int K_GAP_STALL = 2;  // an output stall of the owner inside the window
  localparam int K_GAP_LATE = 3;  // a gap after the window, which must not count
  localparam int K_ABORT_CAP = 4;  // slot_clear during the capture
  localparam int K_ABORT_FEED = 5;  // slot_clear during the feed
  localparam int K_NO_CAPTURE = 6;  // replay asked for after a gap
  localparam int K_RESET = 7;  // datapath reset during the feed

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned rng_state;
  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd32() % unsigned'(hi - lo + 1));
  endfunction

  // Roughly Gaussian component, about 0.2 of full scale, with rare peaks
  function automatic logic [15:0] rnd_comp(bit peak);
    int v;
    v = 0;
    for (int i = 0; i < 4; i++) v += int'(rnd32() % 4096) - 2048;
    v = peak ? v * 8 : v * 2;
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return 16'(v);
  endfunction

  // CHAIN STIMULUS
  logic [N_CHAIN*64-1:0] cp_beat;
  logic [N_CHAIN-1:0] cp_valid;
  logic [N_CHAIN-1:0] cp_even;
  logic [N_CHAIN-1:0] cp_adv;
  logic [N_CHAIN-1:0] cp_stall;
  wire [N_CHAIN*FUJ_NPAIR*32-1:0] cp_phase;
  logic [N_CHAIN-1:0] protect;  // owner inside a capture: no background gaps
  logic [N_CHAIN-1:0] inject_idle;
  logic [N_CHAIN-1:0] inject_stall;
  int unsigned beat_cnt[N_CHAIN];
  int idle_left[N_CHAIN];
  int stall_left[N_CHAIN];
  int stall_len[N_CHAIN];

  always @(negedge clk) begin
    for (int c = 0; c < N_CHAIN; c++) begin
      if (!rst_n) begin
        idle_left[c]  = 0;
        stall_left[c] = 0;
      end else begin
        if (idle_left[c] > 0) idle_left[c]--;
        if (stall_left[c] > 0) stall_left[c]--;
        if (inject_idle[c]) idle_left[c] = 1;
        if (inject_stall[c]) begin
          stall_len[c]  = rnd_range(1, 6);
          stall_left[c] = stall_len[c];
        end
        if (!protect[c] && idle_left[c] == 0 && stall_left[c] == 0) begin
          if (rnd32() % 400 == 0) idle_left[c] = rnd_range(1, 30);
          else if (rnd32() % 600 == 0) begin
            stall_len[c]  = rnd_range(1, 12);
            stall_left[c] = stall_len[c];
          end
        end
      end
      cp_stall[c] = rst_n && stall_left[c] > 0;
      // adv falls once the two-entry output buffer has filled
      cp_adv[c]   = rst_n && !(stall_left[c] > 0 && stall_len[c] - stall_left[c] >= 2);
      cp_valid[c] = cp_adv[c] && idle_left[c] == 0;
      cp_even[c]  = beat_cnt[c][0] == 1'b0;
      if (cp_valid[c]) begin
        bit peak;
        peak = rnd32() % 50 == 0;
        cp_beat[c*64+:64] = {rnd_comp(peak), rnd_comp(peak), rnd_comp(peak), rnd_comp(peak)};
      end else begin
        cp_beat[c*64+:64] = 64'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    for (int c = 0; c < N_CHAIN; c++) begin
      if (!rst_n) beat_cnt[c] <= 0;
      else if (cp_adv[c]) beat_cnt[c] <= beat_cnt[c] + 1;
    end
  end

  // SETTINGS
  logic [FUJ_FC_W-1:0] fc[N_CHAIN];
  logic [FUJ_AC_W-1:0] ac[N_CHAIN];
  logic [31:0] freq[N_CHAIN][FUJ_NPAIR];

  // FORWARD PATH OF CHAIN 0
  wire [63:0] fp_out;
  wire fp_sat;

  fuj_fwd_path #(
      .FIFTH_EN(1)
  ) u_fwd0 (
      .clk(clk),
      .rst_n(rst_n),
      .adv(cp_adv[0]),
      .fp_beat_i(cp_beat[63:0]),
      .fp_even_i(cp_even[0]),
      .fp_restart_i(2'b00),
      .fp_bank_sel_i(4'b0000),
      .fp_cfg_i(fc[0]),
      .fp_bank0_i({(FUJ_NSB * FUJ_BANK_W) {1'b0}}),
      .fp_bank1_i({(FUJ_NSB * FUJ_BANK_W) {1'b0}}),
      .fp_beat_o(fp_out),
      .fp_sat_o(fp_sat)
  );

  wire [31:0] fwd0_phase[FUJ_NPAIR];

  assign fwd0_phase[0] = u_fwd0.g_pair[0].u_extract.u_nco.nc_phase0;
  assign fwd0_phase[1] = u_fwd0.g_pair[1].u_extract.u_nco.nc_phase0;

  // PHASE MODEL
  // The chains give the phase of the beat on cp_beat. The pipe model of
  // chain 0 is checked against its forward path's NCO, which shows a beat's
  // phase six adv cycles after the beat.
  logic [31:0] ph_pipe[N_CHAIN][FUJ_NPAIR][LAT_PHASE];

  always @(posedge clk or negedge rst_n) begin
    for (int c = 0; c < N_CHAIN; c++) begin
      for (int p = 0; p < FUJ_NPAIR; p++) begin
        if (!rst_n) begin
          for (int k = 0; k < LAT_PHASE; k++) ph_pipe[c][p][k] <= 32'd0;
        end else if (cp_adv[c]) begin
          ph_pipe[c][p][0] <= 32'(2 * beat_cnt[c] * freq[c][p]);
          for (int k = 1; k < LAT_PHASE; k++) ph_pipe[c][p][k] <= ph_pipe[c][p][k-1];
        end
      end
    end
  end

  for (genvar gc = 0; gc < N_CHAIN; gc++) begin : g_phase
    for (genvar gp = 0; gp < FUJ_NPAIR; gp++) begin : g_pair
      assign cp_phase[(2*gc+gp)*32+:32] = 32'(2 * beat_cnt[gc] * freq[gc][gp]);
    end
  end

  int errors = 0;
  int phase_checked = 0;

  // The model pipe holds the phase of the beat that entered six adv cycles
  // ago, which the forward path shows once that beat has had six edges.
  always @(posedge clk) begin
    if (rst_n && beat_cnt[0] > LAT_PHASE + 1) begin
      for (int p = 0; p < FUJ_NPAIR; p++) begin
        if (fwd0_phase[p] !== ph_pipe[0][p][LAT_PHASE-1]) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR phase model of chain 0 pair %0d: %08x, forward path %08x",
                p,
                ph_pipe[0][p][LAT_PHASE-1],
                fwd0_phase[p]
            );
        end
        phase_checked++;
      end
    end
  end

  // OBSERVATION SAMPLES
  logic obs_valid;
  logic [31:0] obs_data;
  bit obs_phase;
  bit obs_late;
  bit obs_force_40;  // delay the 40th sample after the start onto the 41st
  int obs_since_start;


  always @(negedge clk) begin
    obs_valid = 1'b0;
    obs_data  = 32'd0;
    if (rst_n) begin
      obs_phase = !obs_phase;
      if (obs_late) begin
        // a delayed sample arrives right before the next one
        obs_valid = 1'b1;
        obs_late  = 1'b0;
      end else if (obs_phase) begin
        if ((obs_force_40 && obs_since_start == 39) || rnd32() % 48 == 0) obs_late = 1'b1;
        else obs_valid = 1'b1;
      end
      if (obs_valid) obs_data = rnd32();
    end
  end

  // OWNER AND PHASES
  logic slot_clear;
  logic [2:0] own_chain;
  logic [1:0] own_sb;
  logic cp_start;
  wire cp_done;
  wire [3:0] cp_outcome;
  wire obs_active;
  wire cp_half;
  logic rg_start;
  logic [11:0] rg_delay;
  logic [11:0] rg_warm;
  logic [11:0] rg_len;
  wire rg_done;
  wire [3:0] rg_outcome;
  wire ca_valid;
  wire ca_ready;
  wire [95:0] ca_phi;
  wire [31:0] ca_err;
  wire ca_last;
  wire ca_done;
  wire [3:0] ca_outcome;
  wire [95:0] acc_rd_data;

  fuj_capture #(
      .N_CHAIN(N_CHAIN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .slot_clear(slot_clear),
      .cp_chain_i(own_chain),
      .cp_sb_i(own_sb),
      .cp_fc_i(fc[own_chain[0]]),
      .cp_ac_i(ac[own_chain[0]]),
      .cp_beat_i(cp_beat),
      .cp_valid_i(cp_valid),
      .cp_even_i(cp_even),
      .cp_adv_i(cp_adv),
      .cp_stall_i(cp_stall),
      .cp_phase_i(cp_phase),
      .cp_obs_valid_i(obs_valid),
      .cp_obs_data_i(obs_data),
      .cp_start(cp_start),
      .cp_done(cp_done),
      .cp_outcome(cp_outcome),
      .cp_obs_active_o(obs_active),
      .cp_ref_end_o(),
      .cp_half_o(cp_half),
      .rg_start(rg_start),
      .rg_delay_i(rg_delay),
      .rg_warm_i(rg_warm),
      .rg_len_i(rg_len),
      .rg_done(rg_done),
      .rg_outcome(rg_outcome),
      .ca_valid(ca_valid),
      .ca_ready(ca_ready),
      .ca_phi(ca_phi),
      .ca_err(ca_err),
      .ca_last(ca_last)
  );

  fuj_corr_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .slot_clear(slot_clear),
      .ca_start(rg_start),
      .ca_pair(own_sb[1]),
      .ca_valid(ca_valid),
      .ca_ready(ca_ready),
      .ca_phi(ca_phi),
      .ca_err(ca_err),
      .ca_last(ca_last),
      .ca_done(ca_done),
      .ca_outcome(ca_outcome),
      .acc_rd_idx(7'd0),
      .acc_rd_data(acc_rd_data)
  );

  always @(posedge clk) begin
    if (cp_start) obs_since_start <= 0;
    else if (obs_valid) obs_since_start <= obs_since_start + 1;
  end

  // TRACE
  int fd;
  longint unsigned cycle = 0;
  int unsigned fwd_adv_cnt = 0;  // adv edges of chain 0 since reset
  logic log_fwd;
  logic [1:0] log_sb;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (fd != 0) begin
      for (int c = 0; c < N_CHAIN; c++)
      $fwrite(
          fd,
          "C %0d %0d %0d %0d %0d %016x\n",
          cycle,
          c,
          cp_adv[c],
          cp_valid[c],
          cp_stall[c],
          cp_beat[c*64+:64]
      );
      if (!rst_n) $fwrite(fd, "Z %0d\n", cycle);
    end
    if (fd != 0 && rst_n) begin
      if (obs_valid) $fwrite(fd, "O %0d %08x\n", cycle, obs_data);
      if (slot_clear) $fwrite(fd, "K %0d\n", cycle);
      if (cp_start)
        $fwrite(
            fd,
            "S %0d %0d %0d %0d\n",
            cycle,
            own_chain,
            own_sb,
            ac[own_chain[0]][FUJ_AC_NOM_DELAY+:11]
        );
      if (cp_done) $fwrite(fd, "D %0d %0d %08x %0d\n", cycle, cp_outcome, dut.cp_phase_q, cp_half);
      if (rg_start) $fwrite(fd, "R %0d %0d %0d %0d\n", cycle, rg_delay, rg_warm, rg_len);
      if (rg_done) $fwrite(fd, "F %0d %0d\n", cycle, rg_outcome);
      if (ca_done) $fwrite(fd, "E %0d %0d\n", cycle, ca_outcome);
      if (ca_valid && ca_ready)
        $fwrite(fd, "A %0d %024x %08x %0d\n", cycle, ca_phi, ca_err, ca_last);
      if (dut.u_regen.rg_push)
        $fwrite(
            fd,
            "Y %0d %0d %0d %024x\n",
            cycle,
            dut.u_regen.rg_indexed,
            dut.u_regen.rg_index,
            dut.u_regen.xt_y
        );
      if (log_fwd && cp_adv[0]) begin
        if (log_sb[1])
          $fwrite(
              fd,
              "X %0d %0d %0d %024x\n",
              cycle,
              fwd_adv_cnt,
              u_fwd0.g_pair[1].u_extract.xt_y_upper_o,
              u_fwd0.g_pair[1].u_extract.xt_y_o
          );
        else
          $fwrite(
              fd,
              "X %0d %0d %0d %024x\n",
              cycle,
              fwd_adv_cnt,
              u_fwd0.g_pair[0].u_extract.xt_y_upper_o,
              u_fwd0.g_pair[0].u_extract.xt_y_o
          );
      end
    end
    if (!rst_n) fwd_adv_cnt <= 0;
    else if (cp_adv[0]) fwd_adv_cnt <= fwd_adv_cnt + 1;
  end

  // SEQUENCER
  task automatic tick(int n);
    repeat (n) @(negedge clk);
  endtask

  int cp_done_cnt = 0;
  int rg_done_cnt = 0;
  logic [3:0] rg_last_outcome;
  always @(posedge clk) begin
    if (cp_done) cp_done_cnt <= cp_done_cnt + 1;
    if (rg_done) begin
      rg_done_cnt <= rg_done_cnt + 1;
      rg_last_outcome <= rg_outcome;
    end
  end

  task automatic wait_cp_done(int count0);
    int n;
    n = 0;
    while (cp_done_cnt == count0) begin
      tick(1);
      n++;
      if (n > WAIT_LIMIT) $fatal(1, "watchdog: no capture done after %0d cycles", n);
    end
  endtask

  task automatic wait_rg_done(int count0);
    int n;
    n = 0;
    while (rg_done_cnt == count0) begin
      tick(1);
      n++;
      if (n > WAIT_LIMIT) $fatal(1, "watchdog: no replay done after %0d cycles", n);
    end
  endtask

  task automatic pulse_clear();
    slot_clear = 1'b1;
    tick(1);
    slot_clear = 1'b0;
  endtask

  task automatic randomize_settings(int c);
    for (int p = 0; p < FUJ_NPAIR; p++) begin
      freq[c][p] = rnd32();
      fc[c][FUJ_FC_NCO3+p*32+:32] = freq[c][p];
    end
    for (int s = 0; s < FUJ_NSB; s++)
      for (int i = 0; i < FUJ_XTAPS; i++)
        fc[c][FUJ_FC_XTAP+(FUJ_XTAPS*s+i)*16+:16] = 16'(rnd_range(-6000, 6000));
    for (int p = 0; p < FUJ_NPAIR; p++)
      for (int i = 0; i < FUJ_RTAPS; i++)
        ac[c][FUJ_AC_RTAP+(FUJ_RTAPS*p+i)*16+:16] = 16'(rnd_range(-3000, 3000));
  endtask

  int slots;
  int seed;
  string trace;
  int n_update = 0;

  bit start_now;

  task automatic run_slot(int k, int kind, int chain, int sb, int delay);
    int cp_before;
    int rg_before;
    own_chain = 3'(chain);
    own_sb = 2'(sb);
    ac[chain][FUJ_AC_NOM_DELAY+:11] = 11'(delay);
    if (!start_now) begin
      tick(rnd_range(40, 3000));
      pulse_clear();
      tick(rnd_range(0, 3));
    end
    protect[chain] = 1'b1;
    log_fwd = chain == 0;
    log_sb = 2'(sb);
    if (!start_now) tick(rnd_range(0, 40));
    start_now = 1'b0;
    cp_before = cp_done_cnt;
    obs_force_40 = kind == K_NORMAL && rnd32() % 2 == 0;
    cp_start = 1'b1;
    tick(1);
    cp_start = 1'b0;
    case (kind)
      K_GAP_IDLE, K_GAP_STALL, K_NO_CAPTURE: begin
        tick(kind == K_NO_CAPTURE ? rnd_range(0, 3000) : rnd_range(0, 4200));
        if (kind == K_GAP_STALL) inject_stall[chain] = 1'b1;
        else inject_idle[chain] = 1'b1;
        tick(1);
        inject_stall[chain] = 1'b0;
        inject_idle[chain]  = 1'b0;
      end
      K_ABORT_CAP: begin
        tick(rnd_range(1, 6000));
        if (cp_done_cnt == cp_before) begin
          pulse_clear();
          protect[chain] = 1'b0;
          log_fwd = 1'b0;
          return;
        end
      end
      default: ;
    endcase
    wait_cp_done(cp_before);
    if (kind == K_GAP_LATE) begin
      inject_idle[chain] = 1'b1;
      tick(1);
      inject_idle[chain] = 1'b0;
    end
    tick(40);
    protect[chain] = 1'b0;
    log_fwd = 1'b0;
    if (cp_outcome != FUJ_OUT_UPDATE && kind != K_NO_CAPTURE) return;
    tick(rnd_range(0, 20));
    rg_before = rg_done_cnt;
    rg_delay  = 12'(delay);

    // Replay windows of the alignment passes and of the correlation
    case (rnd_range(
        0, 3
    ))
      0: begin
        rg_warm = 12'd8;
        rg_len  = 12'd1039;
      end
      1: begin
        rg_warm = 12'd8;
        rg_len  = 12'd1024;
      end
      default: begin
        rg_warm = 12'd103;
        rg_len  = 12'd1945;
      end
    endcase
    rg_start = 1'b1;
    tick(1);
    rg_start = 1'b0;
    if (kind == K_ABORT_FEED) begin
      tick(rnd_range(1, 12000));
      if (rg_done_cnt == rg_before) begin
        pulse_clear();
        tick(50);
        return;
      end
    end
    if (kind == K_RESET) begin
      tick(rnd_range(1, 12000));
      rst_n = 1'b0;
      tick(rnd_range(1, 5));
      // the next slot starts in the first cycle after the reset
      rst_n = 1'b1;
      start_now = 1'b1;
      return;
    end
    wait_rg_done(rg_before);
    if (rg_last_outcome == FUJ_OUT_UPDATE) n_update++;
  endtask

  initial begin
    int kinds[$];
    logic signed [15:0] tap_value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 16;
    if (!$value$plusargs("trace=%s", trace)) trace = "capture_trace.txt";
    rng_state = 32'h2545_f491 ^ (seed * 32'h9e37_79b9);
    fd = $fopen(trace, "w");
    if (fd == 0) $fatal(1, "cannot open %s", trace);
    slot_clear = 1'b0;
    cp_start = 1'b0;
    rg_start = 1'b0;
    rg_delay = 12'd0;
    rg_warm = 12'd103;
    rg_len = 12'd1945;
    own_chain = 3'd0;
    own_sb = 2'd0;
    protect = '0;
    inject_idle = '0;
    inject_stall = '0;
    log_fwd = 1'b0;
    log_sb = 2'd0;
    obs_force_40 = 1'b0;
    start_now = 1'b0;
    for (int c = 0; c < N_CHAIN; c++) begin
      fc[c] = '0;
      ac[c] = '0;
      randomize_settings(c);
    end
    $fwrite(fd, "P");
    for (int c = 0; c < N_CHAIN; c++) $fwrite(fd, " %0d %0d", freq[c][0], freq[c][1]);
    $fwrite(fd, "\n");
    for (int c = 0; c < N_CHAIN; c++) begin
      for (int s = 0; s < FUJ_NSB; s++) begin
        $fwrite(fd, "T %0d %0d", c, s);
        for (int i = 0; i < FUJ_XTAPS; i++) begin
          tap_value = fc[c][FUJ_FC_XTAP+(FUJ_XTAPS*s+i)*16+:16];
          $fwrite(fd, " %0d", tap_value);
        end
        $fwrite(fd, "\n");
      end
      for (int p = 0; p < FUJ_NPAIR; p++) begin
        $fwrite(fd, "H %0d %0d", c, p);
        for (int i = 0; i < FUJ_RTAPS; i++) begin
          tap_value = ac[c][FUJ_AC_RTAP+(FUJ_RTAPS*p+i)*16+:16];
          $fwrite(fd, " %0d", tap_value);
        end
        $fwrite(fd, "\n");
      end
    end
    tick(3);
    rst_n = 1'b1;
    tick(200);

    // Fixed opening: both delay extremes on chain 0, then chain 1, then faults
    kinds = '{
        K_NORMAL,
        K_NORMAL,
        K_NORMAL,
        K_GAP_IDLE,
        K_GAP_STALL,
        K_NORMAL,
        K_GAP_LATE,
        K_NO_CAPTURE,
        K_ABORT_CAP,
        K_ABORT_FEED
    };
    for (int k = 0; k < slots; k++) begin
      int kind;
      int chain;
      int sb;
      int delay;
      kind = k < kinds.size() ? kinds[k] : (k == slots - 2 ? K_RESET :
          (rnd32() % 4 == 0 ? rnd_range(K_GAP_IDLE, K_ABORT_FEED) : K_NORMAL));
      chain = k < 3 ? (k == 2 ? 1 : 0) : rnd_range(0, 1);
      sb = rnd_range(0, 3);
      delay = k == 0 ? 0 : (k == 1 || k == 2) ? 1950 : (rnd32() % 3 == 0 ? 1950 * (rnd32() % 2)
          : rnd_range(0, 1950));
      $display("slot %0d: kind %0d chain %0d sub-band %0d delay %0d", k, kind, chain, sb, delay);
      run_slot(k, kind, chain, sb, delay);
    end
    tick(100);
    $fwrite(fd, "END %0d\n", cycle);
    $fclose(fd);
    $display(
        "tb_unit_capture seed %0d: %0d slots, %0d feeds completed, %0d phase checks, %0d errors",
        seed, slots, n_update, phase_checked, errors);
    if (errors != 0) $fatal(1, "tb_unit_capture FAILED with %0d errors", errors);
    $finish;
  end

endmodule
