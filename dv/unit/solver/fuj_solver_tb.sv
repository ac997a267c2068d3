// Unit testbench of the solver, accumulator read port played from a case file.
`timescale 1ns / 1ps
module fuj_solver_tb;

  localparam integer NACC = 92;
  localparam integer NWORD = 13;  // twelve mantissas and the shift
  localparam integer WATCHDOG = 5000;  // cycles from start to done
  localparam integer ABORT_QUIET = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slot_clear = 1'b0;
  logic sv_start = 1'b0;
  logic [2:0] sv_chain = 3'd0;
  logic [1:0] sv_sb = 2'd0;
  logic [15:0] sv_lambda = 16'd0;
  logic [15:0] sv_mu = 16'd0;
  logic [31:0] sv_norm_bound = 32'd0;
  logic [387:0] sv_c_old = '0;
  logic sv_done;
  logic [3:0] sv_outcome;
  logic [6:0] acc_rd_idx;
  logic [95:0] acc_rd_data;
  logic coef_wr_valid;
  logic [2:0] coef_wr_chain;
  logic [1:0] coef_wr_sb;
  logic [3:0] coef_wr_idx;
  logic [31:0] coef_wr_data;

  always #1.085 clk = ~clk;

  fuj_solver dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_clear   (slot_clear),
      .sv_start     (sv_start),
      .sv_chain     (sv_chain),
      .sv_sb        (sv_sb),
      .sv_lambda    (sv_lambda),
      .sv_mu        (sv_mu),
      .sv_norm_bound(sv_norm_bound),
      .sv_c_old     (sv_c_old),
      .sv_done      (sv_done),
      .sv_outcome   (sv_outcome),
      .acc_rd_idx   (acc_rd_idx),
      .acc_rd_data  (acc_rd_data),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_chain(coef_wr_chain),
      .coef_wr_sb   (coef_wr_sb),
      .coef_wr_idx  (coef_wr_idx),
      .coef_wr_data (coef_wr_data)
  );

  // ACCUMULATOR READ PORT
  logic [95:0] acc_mem[NACC];

  always_ff @(posedge clk) acc_rd_data <= (acc_rd_idx < NACC) ? acc_mem[acc_rd_idx] : 96'hx;

  // WRITE MONITOR
  int nwrites;
  int stray_writes;
  logic in_window;
  logic [31:0] words[NWORD];
  logic [NWORD-1:0] seen;
  int bad_owner;
  int double_writes;

  always_ff @(posedge clk) begin
    if (rst_n && coef_wr_valid) begin
      if (!in_window) stray_writes <= stray_writes + 1;
      nwrites <= nwrites + 1;
      words[coef_wr_idx] <= coef_wr_data;
      if (seen[coef_wr_idx]) double_writes <= double_writes + 1;
      seen[coef_wr_idx] <= 1'b1;
      if (coef_wr_chain != sv_chain || coef_wr_sb != sv_sb) bad_owner <= bad_owner + 1;
    end
  end

  // SOLUTION BEFORE THE UPDATE
  // The last values written to the vector entries of the store are delta
  // before scaling, with R and p exponents differing by sv_doff_q.
  logic [73:0] delta_q[12];

  always_ff @(posedge clk) begin
    if (rst_n && dut.st_we && dut.st_widx >= 7'd78 && dut.st_widx < 7'd90)
      delta_q[dut.st_widx-7'd78] <= dut.st_wdata;
  end

  // TRACE
  bit trace;
  logic [4:0] seq_state_q;

  always_ff @(posedge clk) begin
    if (trace && dut.st_we)
      $display(
          "%0t st[%0d] <= e %0d im %08x re %08x",
          $time,
          dut.st_widx,
          $signed(
              dut.st_wdata[73:64]
          ),
          dut.st_wdata[63:32],
          dut.st_wdata[31:0]
      );
    if (trace && dut.rs_valid)
      $display("%0t rsq[%0d] <= e %0d m %08x", $time, dut.rs_idx, $signed(dut.rs_e), dut.rs_m);
    if (trace && dut.pp_cn_we)
      $display("%0t cnew[%0d] <= %08x", $time, dut.pp_cn_idx, dut.pp_cn_data);
    if (trace && dut.pp_fail) $display("%0t fail", $time);
    if (trace && dut.u_seq.sq_state_q != seq_state_q)
      $display("%0t state %0d", $time, dut.u_seq.sq_state_q);
    seq_state_q <= dut.u_seq.sq_state_q;
  end

  // CASES
  int fin;
  int fout;
  int ncases;
  int id;
  int abort_at;
  int chain_in;
  int sb_in;
  int cycles;
  int first_cycles;
  int latency_mismatch;
  int rc;
  int k;
  logic [31:0] word;
  logic [95:0] entry;
  string cases_path;
  string results_path;

  task automatic run_case();
    seen = '0;
    nwrites = 0;
    double_writes = 0;
    bad_owner = 0;
    for (int w = 0; w < NWORD; w++) words[w] = 32'hx;
    repeat (3) @(posedge clk);
    in_window <= 1'b1;
    sv_start  <= 1'b1;
    @(posedge clk);
    sv_start <= 1'b0;
    cycles = 1;
    if (abort_at != 0) begin
      // a positive count ends the solve with slot_clear, a negative one with a reset
      repeat ((abort_at > 0 ? abort_at : -abort_at) - 1) @(posedge clk);
      if (abort_at > 0) begin
        slot_clear <= 1'b1;
        @(posedge clk);
        slot_clear <= 1'b0;
      end else begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
      in_window <= 1'b0;
      for (int c = 0; c < ABORT_QUIET; c++) begin
        @(posedge clk);
        if (sv_done) begin
          $display("ERROR case %0d: done after slot_clear", id);
          $fatal(1);
        end
      end
      $fwrite(fout, "ABORT %0d writes %0d stray %0d\n", id, nwrites, stray_writes);
      return;
    end
    while (!sv_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("ERROR case %0d: watchdog, no done after %0d cycles", id, WATCHDOG);
        $fatal(1);
      end
    end
    in_window <= 1'b0;
    if (first_cycles < 0) first_cycles = cycles;
    else if (cycles != first_cycles) latency_mismatch++;
    @(posedge clk);
    $fwrite(fout, "RES %0d %0d %0d %0d %0d %0d %0d", id, sv_outcome, cycles, nwrites,
            double_writes, bad_owner, stray_writes);
    for (int w = 0; w < NWORD; w++) $fwrite(fout, " %08x", words[w]);
    $fwrite(fout, "\n");
    $fwrite(fout, "DELTA %0d %0d", id, $signed(dut.sv_doff_q));
    for (int w = 0; w < 12; w++) $fwrite(fout, " %019x", delta_q[w]);
    $fwrite(fout, "\n");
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
    trace = $test$plusargs("trace");
    stray_writes = 0;
    in_window = 1'b0;
    first_cycles = -1;
    latency_mismatch = 0;
    for (int a = 0; a < NACC; a++) acc_mem[a] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    rc = $fscanf(fin, "%d", ncases);
    for (int n = 0; n < ncases; n++) begin
      rc = $fscanf(
          fin,
          "%d %h %h %h %d %d %d",
          id,
          sv_lambda,
          sv_mu,
          sv_norm_bound,
          abort_at,
          chain_in,
          sb_in
      );
      if (rc != 7) begin
        $display("ERROR case file header %0d", n);
        $fatal(1);
      end
      sv_chain = chain_in[2:0];
      sv_sb = sb_in[1:0];
      for (k = 0; k < NWORD; k++) begin
        rc = $fscanf(fin, "%h", word);
        if (rc != 1) begin
          $display("ERROR case file c_old word %0d of case %0d", k, n);
          $fatal(1);
        end
        if (k < 12) sv_c_old[32*k+:32] = word;
        else sv_c_old[384+:4] = word[3:0];
      end
      for (k = 0; k < 90; k++) begin
        rc = $fscanf(fin, "%h", entry);
        if (rc != 1) begin
          $display("ERROR case file entry %0d of case %0d", k, n);
          $fatal(1);
        end
        acc_mem[k] = entry;
      end
      run_case();
    end
    $fwrite(fout, "LATENCY %0d MISMATCH %0d STRAY %0d\n", first_cycles, latency_mismatch,
            stray_writes);
    $fclose(fout);
    $display("solver tb: %0d cases, latency %0d cycles, %0d mismatches", ncases, first_cycles,
             latency_mismatch);
    $finish;
  end

endmodule
