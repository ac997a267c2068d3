`timescale 1ns / 1ps
module tb_align #(
    parameter int FARROW_EN = 1
);

  localparam int N_CHAIN = 2;
  localparam int NENTRY = N_CHAIN * 4;
  localparam int N_REF = 1039;
  localparam int OBS_DEPTH = 4096;
  localparam int WATCHDOG = 40000;  // cycles from start to done
  localparam int QUIET = 400;  // cycles watched for a stray done after an abort

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic slot_clear = 1'b0;
  logic al_start = 1'b0;
  logic [2:0] al_chain = '0;
  logic [1:0] al_sb = '0;
  logic [10:0] al_nom_delay = '0;
  logic [4:0] al_q = '0;
  logic al_bank_zero = 1'b0;
  logic al_half = 1'b0;
  logic al_done;
  logic [3:0] al_outcome;
  logic [47:0] al_energy;
  logic [11:0] al_delay_int;
  logic [2:0] al_delay_frac;
  logic al_rp_start;
  logic [11:0] al_rp_delay;
  logic [11:0] al_rp_len;
  logic rp_valid = 1'b0;
  logic rp_ready;
  logic [95:0] rp_phi = '0;
  logic [31:0] rp_err = '0;
  logic rp_last = 1'b0;
  logic rp_done = 1'b0;
  logic [N_CHAIN*2-1:0] al_reconfig_i = '0;
  logic al_live = 1'b1;
  logic [NENTRY*16-1:0] al_delay_o;

  always #1.085 clk = ~clk;

  // Reset falls before the first clock edge, so the asynchronous reset acts
  // on an edge as in the device and the reset checks hold from time zero.
  initial #0.3 rst_n = 1'b0;

  fuj_align #(
      .N_CHAIN  (N_CHAIN),
      .FARROW_EN(FARROW_EN)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_clear   (slot_clear),
      .al_start     (al_start),
      .al_chain     (al_chain),
      .al_sb        (al_sb),
      .al_nom_delay (al_nom_delay),
      .al_q         (al_q),
      .al_bank_zero (al_bank_zero),
      .al_half      (al_half),
      .al_done      (al_done),
      .al_outcome   (al_outcome),
      .al_energy    (al_energy),
      .al_delay_int (al_delay_int),
      .al_delay_frac(al_delay_frac),
      .al_rp_start  (al_rp_start),
      .al_rp_delay  (al_rp_delay),
      .al_rp_len    (al_rp_len),
      .rp_valid     (rp_valid),
      .rp_ready     (rp_ready),
      .rp_phi       (rp_phi),
      .rp_err       (rp_err),
      .rp_last      (rp_last),
      .rp_done      (rp_done),
      .al_reconfig_i(al_reconfig_i),
      .al_live_i    (al_live),
      .al_delay_o   (al_delay_o)
  );

  // CASE DATA
  logic [95:0] ref_mem[N_REF];
  logic [31:0] obs_mem[OBS_DEPTH];
  int n_obs;
  int n_pre;
  int latency;
  int gap_pct;
  int seed;
  bit replay_abort = 1'b0;
  bit start_now = 1'b0;
  bit replay_fault = 1'b0;

  // MONITOR
  // Stimulus changes on the falling edge, and the handshakes are sampled on
  // the rising edge like any flop.
  logic took_q = 1'b0;
  int cycle_q = 0;  // cycles since the last start, the start cycle being 0
  int ndone_q = 0;
  int done_at_q;
  logic [3:0] outcome_q;
  logic [47:0] energy_q;
  logic [11:0] di_q;
  logic [2:0] frac_q;
  int replays_q = 0;

  always_ff @(posedge clk) begin
    took_q  <= rp_valid && rp_ready;
    cycle_q <= al_start ? 1 : cycle_q + 1;
    if (al_rp_start) replays_q <= replays_q + 1;
    if (al_done) begin
      ndone_q   <= ndone_q + 1;
      done_at_q <= cycle_q;
      outcome_q <= al_outcome;
      energy_q  <= al_energy;
      di_q      <= al_delay_int;
      frac_q    <= al_delay_frac;
    end
  end

  // REPLAY MODEL
  // The error of sample j is the capture word at n_pre + delay + j. A sample
  // leaves at most every second cycle, after a start latency and random gaps.
  task automatic run_replay(int delay, int len);
    int j = 0;
    repeat (latency) begin
      @(negedge clk);
      if (replay_abort) return;
    end
    while (j < len) begin
      if (gap_pct != 0 && $urandom_range(99) < gap_pct) begin
        repeat ($urandom_range(6, 1)) @(negedge clk);
        if (replay_abort) return;
      end
      if (n_pre + delay + j < 0 || n_pre + delay + j >= n_obs) begin
        $display("FAIL replay reads capture word %0d outside 0..%0d", n_pre + delay + j, n_obs - 1);
        replay_fault = 1'b1;
      end
      rp_valid = 1'b1;
      rp_phi   = ref_mem[j];
      rp_err   = obs_mem[(n_pre+delay+j)&(OBS_DEPTH-1)];
      rp_last  = j == len - 1;
      do begin
        @(negedge clk);
        if (replay_abort) begin
          rp_valid = 1'b0;
          rp_last  = 1'b0;
          return;
        end
      end while (!took_q);
      rp_valid = 1'b0;
      rp_last  = 1'b0;
      j++;
      @(negedge clk);
      if (replay_abort) return;
    end
    rp_done = 1'b1;
    @(negedge clk);
    rp_done = 1'b0;
  endtask

  initial begin : replay
    forever begin
      @(negedge clk);
      if (al_rp_start && !replay_abort) run_replay(int'($signed(al_rp_delay)), int'(al_rp_len));
    end
  end

  // SEQUENCE
  int fd;
  int out;
  int failures = 0;
  string cases_path;
  string results_path;
  string word;

  task automatic write_delays();
    for (int e = 0; e < NENTRY; e++) $fwrite(out, " %04h", al_delay_o[e*16+:16]);
    $fwrite(out, "\n");
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic do_search();
    int sid, chain, sb, d0, q, bank_zero, abort_at, reconfig_at, half, ended_at, start_done;
    bit done;
    int v[6];
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        sid,
        chain,
        sb,
        d0,
        q,
        bank_zero,
        n_pre,
        n_obs,
        latency,
        gap_pct,
        abort_at,
        reconfig_at,
        half,
        ended_at
    ));
    for (int i = 0; i < N_REF; i++) begin
      void'($fscanf(fd, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]));
      ref_mem[i] = {16'(v[5]), 16'(v[4]), 16'(v[3]), 16'(v[2]), 16'(v[1]), 16'(v[0])};
    end
    for (int i = 0; i < n_obs; i++) begin
      void'($fscanf(fd, "%d %d", v[0], v[1]));
      obs_mem[i] = {16'(v[1]), 16'(v[0])};
    end

    // After a reset the next search starts in the first cycle out of reset.
    if (!start_now) @(negedge clk);
    start_now = 1'b0;
    replay_abort = 1'b0;
    al_chain = 3'(chain);
    al_sb = 2'(sb);
    al_nom_delay = 11'(d0);
    al_q = 5'(q);
    al_bank_zero = bank_zero[0];
    al_half = half[0];
    al_live = 1'b1;
    al_start = 1'b1;
    @(negedge clk);
    al_start = 1'b0;
    start_done = ndone_q;
    done = 0;
    while (1) begin
      if (ndone_q != start_done) begin
        done = 1;
        break;
      end
      if (abort_at != 0 && cycle_q >= (abort_at < 0 ? -abort_at : abort_at)) break;
      al_reconfig_i = '0;
      if (reconfig_at != 0 && cycle_q == reconfig_at) al_reconfig_i[chain*2+sb/2] = 1'b1;

      // The store cycle is the one in which the search sits in its select
      // state, which the bench reads from the design only to place the end.
      if (ended_at > 0) al_live = cycle_q < ended_at;
      else if (ended_at < 0) al_live = dut.al_state_q != 3'd4;
      if (cycle_q > WATCHDOG) begin
        $display("FAIL search %0d: watchdog, no done after %0d cycles", sid, WATCHDOG);
        $finish(1);
      end
      @(negedge clk);
    end

    if (!done && abort_at < 0) begin
      rst_n = 1'b0;
      replay_abort = 1'b1;
      repeat (3) @(negedge clk);
      if (ndone_q != start_done) begin
        $display("FAIL search %0d: done during the reset", sid);
        failures++;
      end
      rst_n = 1'b1;
      start_now = 1'b1;
    end else if (!done) begin
      slot_clear   = 1'b1;
      replay_abort = 1'b1;
      @(negedge clk);
      slot_clear = 1'b0;
      repeat (QUIET) @(negedge clk);
      if (ndone_q != start_done) begin
        $display("FAIL search %0d: done after the slot clear", sid);
        failures++;
      end
    end else begin
      repeat (2) @(negedge clk);
      if (ndone_q != start_done + 1) begin
        $display("FAIL search %0d: %0d done pulses", sid, ndone_q - start_done);
        failures++;
      end
    end

    al_live = 1'b1;
    $fwrite(out, "SEARCH %0d %0d %0d %0d %0d %0d %0d", sid, done, outcome_q, energy_q, di_q,
            frac_q, done ? done_at_q : 0);
    write_delays();
    $display("search %0d: done %0d outcome %0d delay %0d + %0d/8, %0d cycles", sid, done,
             outcome_q, $signed(di_q), frac_q, done ? done_at_q : 0);
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", cases_path)) $fatal(1, "no +cases");
    if (!$value$plusargs("results=%s", results_path)) $fatal(1, "no +results");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd  = $fopen(cases_path, "r");
    out = $fopen(results_path, "w");
    if (fd == 0 || out == 0) $fatal(1, "cannot open the case or result file");

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    while (1) begin
      if ($fscanf(fd, "%s", word) != 1) $fatal(1, "case file ends without END");
      if (word == "END") break;
      if (word == "RESET") begin
        do_reset();
        $fwrite(out, "RESET");
        write_delays();
      end else if (word == "RECONFIG") begin
        int chain, pair;
        void'($fscanf(fd, "%d %d", chain, pair));
        al_reconfig_i[chain*2+pair] = 1'b1;
        @(negedge clk);
        al_reconfig_i = '0;
        @(negedge clk);
        $fwrite(out, "RECONFIG %0d %0d", chain, pair);
        write_delays();
      end else if (word == "SEARCH") begin
        do_search();
      end else begin
        $fatal(1, "unknown case word %s", word);
      end
    end

    $fclose(out);
    if (replay_fault) failures++;
    if (failures != 0) begin
      $display("FAIL %0d bench checks failed", failures);
      $finish(1);
    end
    $display("bench done, %0d replays", replays_q);
    $finish;
  end
endmodule
