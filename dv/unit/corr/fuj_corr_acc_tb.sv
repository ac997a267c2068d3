// Unit testbench of the correlation accumulator, sample streams played from a case file.
`timescale 1ns / 1ps
module fuj_corr_acc_tb;

  localparam int NACC = 92;
  localparam int READY_WAIT = 16;  // cycles a valid sample may wait for ready
  localparam int DONE_WAIT = 32;  // cycles from the last sample to done
  localparam int QUIET = 40;  // cycles watched for a stray done after an abort
  localparam int MODE_RUN = 0;
  localparam int MODE_CLEAR = 1;
  localparam int MODE_RESTART = 2;
  localparam int MODE_RESET = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slot_clear = 1'b0;
  logic ca_start = 1'b0;
  logic ca_pair = 1'b0;
  logic ca_valid = 1'b0;
  logic ca_ready;
  logic [95:0] ca_phi = '0;
  logic [31:0] ca_err = '0;
  logic ca_last = 1'b0;
  logic ca_done;
  logic [3:0] ca_outcome;
  logic [6:0] acc_rd_idx = '0;
  logic [95:0] acc_rd_data;

  always #1.085 clk = ~clk;

  fuj_corr_acc dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_clear (slot_clear),
      .ca_start   (ca_start),
      .ca_pair    (ca_pair),
      .ca_valid   (ca_valid),
      .ca_ready   (ca_ready),
      .ca_phi     (ca_phi),
      .ca_err     (ca_err),
      .ca_last    (ca_last),
      .ca_done    (ca_done),
      .ca_outcome (ca_outcome),
      .acc_rd_idx (acc_rd_idx),
      .acc_rd_data(acc_rd_data)
  );

  // MONITOR
  // Stimulus changes on the falling edge, and the handshake is sampled on the
  // rising edge like any flop.
  logic took_q;
  int cycle_q;  // cycles since the last start, the start cycle being 0
  int done_at_q;
  int ndone_q;
  logic [3:0] outcome_q;

  always_ff @(posedge clk) begin
    took_q <= ca_valid && ca_ready;
    if (ca_start) cycle_q <= 1;
    else cycle_q <= cycle_q + 1;
    if (ca_start) ndone_q <= 0;
    else if (ca_done) begin
      ndone_q   <= ndone_q + 1;
      done_at_q <= cycle_q;
      outcome_q <= ca_outcome;
    end
  end

  // CASES
  int fin;
  int fout;
  int rc;
  int ncases;
  int id;
  int pair_in;
  int nsamples;
  int mode;
  int abort_at;
  int pre_clear;
  int gap;
  int waited;
  int ntaken;
  logic [95:0] phi_in;
  logic [31:0] err_in;
  string cases_path;
  string results_path;

  task automatic pulse_clear();
    slot_clear = 1'b1;
    @(negedge clk);
    slot_clear = 1'b0;
  endtask

  task automatic pulse_start(input logic pair);
    ca_start = 1'b1;
    ca_pair  = pair;
    @(negedge clk);
    ca_start = 1'b0;
    ca_pair  = 1'b0;
  endtask

  task automatic dump(input int case_id);
    $fwrite(fout, "DUMP %0d", case_id);
    for (int n = 0; n <= NACC; n++) begin
      if (n > 0) $fwrite(fout, " %024x", acc_rd_data);
      if (n < NACC) acc_rd_idx = n[6:0];
      @(negedge clk);
    end
    $fwrite(fout, "\n");
  endtask

  task automatic send_sample(input int gap_cycles, input logic [95:0] phi, input logic [31:0] err,
                             input logic last);
    repeat (gap_cycles) @(negedge clk);
    ca_valid = 1'b1;
    ca_phi   = phi;
    ca_err   = err;
    ca_last  = last;
    waited   = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > READY_WAIT) begin
        $display("ERROR case %0d: sample %0d not taken within %0d cycles", id, ntaken, READY_WAIT);
        $fatal(1);
      end
    end while (!took_q);
    ca_valid = 1'b0;
    ca_last  = 1'b0;
    ntaken++;
  endtask

  task automatic run_case();
    if (pre_clear != 0) pulse_clear();
    pulse_start(pair_in[0]);
    ca_valid = 1'b0;
    ntaken   = 0;
    for (int s = 0; s < nsamples; s++) begin
      rc = $fscanf(fin, "%d %h %h", gap, phi_in, err_in);
      if (rc != 3) begin
        $display("ERROR case %0d: sample line %0d", id, s);
        $fatal(1);
      end
      if (mode == MODE_RUN || s < abort_at) send_sample(gap, phi_in, err_in, s == nsamples - 1);
    end

    if (mode == MODE_RUN) begin
      waited = 0;
      while (ndone_q == 0) begin
        @(negedge clk);
        waited++;
        if (waited > DONE_WAIT) begin
          $display("ERROR case %0d: watchdog, no done %0d cycles after the last sample", id,
                   DONE_WAIT);
          $fatal(1);
        end
      end
      repeat (QUIET) @(negedge clk);
      $fwrite(fout, "RES %0d %0d %0d %0d %0d\n", id, done_at_q, ndone_q, outcome_q, ntaken);
      dump(id);
      return;
    end

    // Abort with the next sample offered, so that the abort meets a waiting
    // sample as well as products in flight.
    if (abort_at < nsamples) begin
      ca_valid = 1'b1;
      ca_phi   = phi_in;
      ca_err   = err_in;
    end
    repeat (gap) @(negedge clk);
    if (mode == MODE_CLEAR) begin
      pulse_clear();
    end else if (mode == MODE_RESET) begin
      rst_n = 1'b0;
      ca_valid = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      // MODE_RESTART: the next case's start ends this stream and withdraws
      // the offered sample.
      $fwrite(fout, "ABORT %0d %0d\n", id, ndone_q);
      return;
    end
    ca_valid = 1'b0;
    repeat (QUIET) @(negedge clk);
    $fwrite(fout, "ABORT %0d %0d\n", id, ndone_q);
    dump(id);
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", cases_path)) cases_path = "cases.txt";
    if (!$value$plusargs("results=%s", results_path)) results_path = "results.txt";
    fin = $fopen(cases_path, "r");
    if (fin == 0) begin
      $display("ERROR cannot open %s", cases_path);
      $fatal(1);
    end
    fout = $fopen(results_path, "w");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    $fwrite(fout, "RESET\n");
    dump(-1);
    rc = $fscanf(fin, "%d", ncases);
    for (int n = 0; n < ncases; n++) begin
      rc = $fscanf(fin, "%d %d %d %d %d %d", id, pair_in, nsamples, mode, abort_at, pre_clear);
      if (rc != 6) begin
        $display("ERROR case file header %0d", n);
        $fatal(1);
      end
      run_case();
    end
    $fwrite(fout, "END %0d\n", ncases);
    $fclose(fout);
    $display("corr_acc tb: %0d cases played", ncases);
    $finish;
  end

endmodule
