`timescale 1ns / 1ps
module tb_farrow #(
    parameter int FARROW_EN = 1
);

  localparam int QUIET = 40;  // cycles watched for output after an abort
  localparam int WATCHDOG = 20000;  // cycles for one stream
  localparam int BP_OPEN = 0;
  localparam int BP_RANDOM = 1;
  localparam int BP_ACC = 2;
  localparam int SPACING = 6;  // accumulator cycles per sample

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic slot_clear = 1'b0;
  logic [2:0] fa_mu_i = '0;
  logic fa_valid_i = 1'b0;
  logic fa_ready_o;
  logic [95:0] fa_phi_i = '0;
  logic [31:0] fa_err_i = '0;
  logic fa_last_i = 1'b0;
  logic fa_valid_o;
  logic fa_ready_i = 1'b0;
  logic [95:0] fa_phi_o;
  logic [31:0] fa_err_o;
  logic fa_last_o;

  always #1.085 clk = ~clk;

  // Reset falls before the first clock edge, so the asynchronous reset acts
  // on an edge as in the device and the reset checks hold from time zero.
  initial #0.3 rst_n = 1'b0;

  fuj_farrow #(
      .FARROW_EN(FARROW_EN)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_clear(slot_clear),
      .fa_mu_i   (fa_mu_i),
      .fa_valid_i(fa_valid_i),
      .fa_ready_o(fa_ready_o),
      .fa_phi_i  (fa_phi_i),
      .fa_err_i  (fa_err_i),
      .fa_last_i (fa_last_i),
      .fa_valid_o(fa_valid_o),
      .fa_ready_i(fa_ready_i),
      .fa_phi_o  (fa_phi_o),
      .fa_err_o  (fa_err_o),
      .fa_last_o (fa_last_o)
  );

  // MONITOR
  int   out;
  int   sid = -1;
  int   backpressure = BP_OPEN;
  logic took_in_q = 1'b0;
  logic took_out_q = 1'b0;
  int   nout_q = 0;  // outputs of the current stream
  int   since_out_q = SPACING;

  always_ff @(posedge clk) begin
    took_in_q  <= fa_valid_i && fa_ready_o;
    took_out_q <= fa_valid_o && fa_ready_i;
    if (fa_valid_o && fa_ready_i) begin
      $fwrite(out, "%0d %0d %08h %024h %0d\n", sid, nout_q, fa_err_o, fa_phi_o, fa_last_o);
      nout_q <= nout_q + 1;
      since_out_q <= 1;
    end else if (since_out_q < SPACING) begin
      since_out_q <= since_out_q + 1;
    end
  end

  // SINK
  always @(negedge clk) begin
    case (backpressure)
      BP_RANDOM: fa_ready_i <= $urandom_range(1) == 1;
      BP_ACC: fa_ready_i <= nout_q < 3 || since_out_q >= SPACING - 1;
      default: fa_ready_i <= 1'b1;
    endcase
  end

  // SOURCE
  int fd;
  int seed;
  int failures = 0;
  bit start_now = 1'b0;
  string cases_path;
  string results_path;
  string word;

  task automatic do_stream();
    int f, n, abort_at, gap_pct, mode, wait_cycles;
    int v[8];
    logic [95:0] phi[$];
    logic [31:0] err[$];
    void'($fscanf(fd, "%d %d %d %d %d %d", sid, f, n, abort_at, gap_pct, mode));
    for (int j = 0; j < n; j++) begin
      void'($fscanf(fd, "%d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]));
      phi.push_back({16'(v[5]), 16'(v[4]), 16'(v[3]), 16'(v[2]), 16'(v[1]), 16'(v[0])});
      err.push_back({16'(v[7]), 16'(v[6])});
    end

    if (!start_now) @(negedge clk);
    fa_mu_i = 3'(f);
    backpressure = mode;
    nout_q = 0;
    // After a reset the next stream is offered in the first cycle out of reset.
    if (!start_now) repeat (2) @(negedge clk);
    start_now = 1'b0;

    for (int j = 0; j < n; j++) begin
      if (abort_at != 0 && j == (abort_at < 0 ? -abort_at : abort_at)) break;
      if (gap_pct != 0 && $urandom_range(99) < gap_pct)
        repeat ($urandom_range(4, 1)) @(negedge clk);
      fa_valid_i = 1'b1;
      fa_phi_i   = phi[j];
      fa_err_i   = err[j];
      fa_last_i  = j == n - 1;
      do @(negedge clk); while (!took_in_q);
      fa_valid_i = 1'b0;
      fa_last_i  = 1'b0;
    end

    if (abort_at < 0) begin
      rst_n = 1'b0;
      wait_cycles = nout_q;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      start_now = 1'b1;
      if (nout_q != wait_cycles) begin
        $display("FAIL stream %0d: output during the reset", sid);
        failures++;
      end
    end else if (abort_at != 0) begin
      slot_clear = 1'b1;
      @(negedge clk);
      slot_clear  = 1'b0;
      wait_cycles = nout_q;
      repeat (QUIET) @(negedge clk);
      if (nout_q != wait_cycles) begin
        $display("FAIL stream %0d: output after the slot clear", sid);
        failures++;
      end
    end else begin
      wait_cycles = 0;
      while (nout_q != n) begin
        @(negedge clk);
        if (++wait_cycles > WATCHDOG) begin
          $display("FAIL stream %0d: watchdog, %0d of %0d outputs", sid, nout_q, n);
          $finish(1);
        end
      end
      repeat (QUIET) @(negedge clk);
      if (nout_q != n) begin
        $display("FAIL stream %0d: %0d outputs for %0d inputs", sid, nout_q, n);
        failures++;
      end
    end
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
      if (word != "STREAM") $fatal(1, "unknown case word %s", word);
      do_stream();
    end

    $fclose(out);
    if (failures != 0) begin
      $display("FAIL %0d bench checks failed", failures);
      $finish(1);
    end
    $display("bench done");
    $finish;
  end
endmodule
