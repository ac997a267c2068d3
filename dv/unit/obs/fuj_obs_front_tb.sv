// Unit testbench of the observation front and its FIFO, logging every transfer for the model check.
`timescale 1ns / 1ps
module fuj_obs_front_tb;
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam int SEQ_W = 32;
  localparam int ENTRY_W = 37;
  localparam int SLOTS_DEF = 24;
  localparam int SLOT_CYCLES = 900;
  localparam int WATCHDOG = 200_000;  // clk_dp cycles for the whole run

  // CLOCKS AND RESET PINS
  real  obs_half_ns;
  logic clk_dp = 1'b0;
  logic clk_obs = 1'b0;
  logic rst_dp_pin_n = 1'b1;
  logic rst_obs_pin_n = 1'b1;
  logic rst_dp_n;
  logic rst_obs_n;

  always #1.085 clk_dp = ~clk_dp;

  initial begin
    int period_ps;
    if (!$value$plusargs("obs_period_ps=%d", period_ps)) period_ps = 4340;
    obs_half_ns = period_ps / 2000.0;
    // the observation clock starts at an unrelated phase unless it is the 2:1 case
    if (period_ps != 4340) #0.777;
    forever #(obs_half_ns) clk_obs = ~clk_obs;
  end

  fuj_rst_sync u_rst_dp (
      .clk    (clk_dp),
      .rst_n_i(rst_dp_pin_n),
      .rst_n_o(rst_dp_n)
  );

  fuj_rst_sync u_rst_obs (
      .clk    (clk_obs),
      .rst_n_i(rst_obs_pin_n),
      .rst_n_o(rst_obs_n)
  );

  // DUTS
  // A bare FIFO carries sequence numbers, and the observation front carries
  // random samples. Both see the same clocks and resets.
  logic               sq_wr_valid = 1'b0;
  logic               sq_wr_ready;
  logic [ENTRY_W-1:0] sq_wr_data;
  logic               sq_rd_valid;
  logic [ENTRY_W-1:0] sq_rd_data;
  logic               sq_peer_down;

  fuj_async_fifo #(
      .DATA_W(ENTRY_W),
      .ADDR_W(4)
  ) u_fifo_seq (
      .clk_wr        (clk_obs),
      .rst_wr_n      (rst_obs_n),
      .clk_rd        (clk_dp),
      .rst_rd_n      (rst_dp_n),
      .af_wr_valid_i (sq_wr_valid),
      .af_wr_ready_o (sq_wr_ready),
      .af_wr_data_i  (sq_wr_data),
      .af_rd_valid_o (sq_rd_valid),
      .af_rd_data_o  (sq_rd_data),
      .af_peer_down_o(sq_peer_down)
  );

  logic                orx_valid = 1'b0;
  logic                orx_ready;
  logic [        31:0] orx_data = '0;
  logic [         4:0] orx_tag = '0;
  logic                slot_clear = 1'b0;
  logic                retune = 1'b0;
  logic [        11:0] theta = '0;
  logic [         2:0] chain = '0;
  logic [         1:0] sb = '0;
  logic [FUJ_AC_W-1:0] ac = '0;
  logic                capture = 1'b0;
  logic                of_valid;
  logic [        31:0] of_data;
  logic [         4:0] of_tag;
  logic                of_clip;
  logic                tag_seen;
  logic                tag_changed;
  logic                clip_over;
  logic                stalled;
  logic                orx_lost;

  fuj_obs_front dut (
      .clk_obs          (clk_obs),
      .rst_obs_n        (rst_obs_n),
      .s_axis_orx_tvalid(orx_valid),
      .s_axis_orx_tready(orx_ready),
      .s_axis_orx_tdata (orx_data),
      .s_axis_orx_tuser (orx_tag),
      .clk_dp           (clk_dp),
      .rst_dp_n         (rst_dp_n),
      .of_slot_clear_i  (slot_clear),
      .of_retune_i      (retune),
      .of_theta_i       (theta),
      .of_chain_i       (chain),
      .of_sb_i          (sb),
      .of_ac_i          (ac),
      .of_capture_i     (capture),
      .of_valid_o       (of_valid),
      .of_data_o        (of_data),
      .of_tag_o         (of_tag),
      .of_clip_o        (of_clip),
      .of_tag_seen_o    (tag_seen),
      .of_tag_changed_o (tag_changed),
      .of_clip_over_o   (clip_over),
      .of_stalled_o     (stalled),
      .of_orx_lost_o    (orx_lost)
  );

  // RANDOM SOURCE
  // One seeded generator of our own keeps the run independent of the
  // simulator's randomize().
  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return rng_state[63:32];
  endfunction

  function automatic int unsigned rnd_below(int unsigned n);
    return rnd32() % n;
  endfunction

  // LOG
  // Transfers and resets carry their time in ps, because a reset pin can
  // fall in the same time step as an edge of the other clock.
  int log_fd;

  function automatic longint now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction
  longint unsigned dp_cycle = 0;
  int errors = 0;

  // SCHEDULER SIDE, driven on the falling edge of clk_dp
  int n_slots;
  bit stop_orx = 1'b0;  // the ORx model stops for a stall test
  bit orx_done = 1'b0;
  bit [4:0] orx_target_tag = '0;
  int bad_req = 0;  // wrong-tag samples asked of the ORx model
  int bad_sent = 0;

  task automatic dp_cycles(int n);
    repeat (n) @(negedge clk_dp);
  endtask

  task automatic random_settings();
    for (int s = 0; s < FUJ_NSB; s++) begin
      logic [15:0] gi;
      logic [15:0] gq;
      case (rnd_below(
          6
      ))
        0: begin
          gi = 16'h8000;
          gq = 16'h8000;
        end
        1: begin
          gi = 16'h7fff;
          gq = 16'h8000;
        end
        2: begin
          gi = 16'(rnd32());
          gq = 16'(rnd32());
        end
        default: begin
          gi = 16'(int'(rnd_below(32768)) - 16384);
          gq = 16'(int'(rnd_below(32768)) - 16384);
        end
      endcase
      ac[FUJ_AC_NORM_GAIN+32*s+:32] = {gq, gi};
    end
    for (int i = 0; i < 2 * FUJ_RTAPS; i++) begin
      logic [15:0] h;
      case (rnd_below(
          8
      ))
        0: h = 16'h8000;
        1: h = 16'h7fff;
        2: h = 16'(rnd32());
        default: h = 16'(int'(rnd_below(8192)) - 4096);
      endcase
      ac[FUJ_AC_RTAP+16*i+:16] = h;
    end
    case (rnd_below(
        4
    ))
      0: ac[FUJ_AC_CLIP_LEVEL+:16] = 16'h7fff;
      1: ac[FUJ_AC_CLIP_LEVEL+:16] = 16'h8000;
      2: ac[FUJ_AC_CLIP_LEVEL+:16] = 16'(rnd32());
      default: ac[FUJ_AC_CLIP_LEVEL+:16] = 16'(24000 + rnd_below(9000));
    endcase
    ac[FUJ_AC_CLIP_LIMIT+:13] = 13'(rnd_below(40));
    // unrelated fields carry noise so that a wrong field offset shows
    for (int b = 0; b < FUJ_AC_CLIP_LIMIT; b++) ac[b] = rnd32() [0];
    for (int b = FUJ_AC_FAIL_LIMIT; b < FUJ_AC_CLIP_LEVEL; b++) ac[b] = rnd32() [0];
    for (int b = FUJ_AC_ORX_TUNE; b < FUJ_AC_NORM_GAIN; b++) ac[b] = rnd32() [0];
  endtask

  task automatic do_retune();
    theta = 12'(rnd32());
    chain = 3'(rnd32());
    sb = 2'(rnd32());
    random_settings();
    retune = 1'b1;
    @(negedge clk_dp);
    retune = 1'b0;
  endtask

  task automatic do_clear();
    slot_clear = 1'b1;
    @(negedge clk_dp);
    slot_clear = 1'b0;
  endtask

  // one slot: clear, retune, settle, capture with optional faults
  task automatic run_slot(int idx);
    int settle;
    int cap_len;
    do_clear();
    dp_cycles(2 + rnd_below(12));
    do_retune();
    orx_target_tag = {sb, chain};
    settle = 20 + rnd_below(60);
    dp_cycles(settle);
    capture = 1'b1;
    cap_len = 200 + rnd_below(300);
    for (int c = 0; c < cap_len; c++) begin
      if (c == 60 && idx % 5 == 2) bad_req = bad_req + 1 + rnd_below(3);
      if (c == 90 && idx % 7 == 3) stop_orx = 1'b1;
      if (c == 90 + 40 + (idx % 3) * 10) stop_orx = 1'b0;
      @(negedge clk_dp);
    end
    capture  = 1'b0;
    stop_orx = 1'b0;
    dp_cycles(SLOT_CYCLES - cap_len - settle);
  endtask

  // reset of one domain in mid-traffic
  task automatic pulse_reset(bit dp_side);
    int len;
    len = 1 + rnd_below(6);
    // The pins fall between clock edges, so that a write on the same edge
    // does not race the reset in the bench's own bookkeeping.
    if (dp_side) begin
      #0.3;
      rst_dp_pin_n = 1'b0;
      dp_cycles(len);
      rst_dp_pin_n = 1'b1;
      // first cycle out of reset: a retune
      wait (rst_dp_n === 1'b1);
      @(negedge clk_dp);
      do_retune();
      orx_target_tag = {sb, chain};
    end else begin
      @(negedge clk_obs);
      #0.3;
      rst_obs_pin_n = 1'b0;
      repeat (len) @(negedge clk_obs);
      rst_obs_pin_n = 1'b1;
    end
  endtask

  // ORX MODEL AND SEQUENCE SOURCE, driven on the falling edge of clk_obs
  // tvalid is held with its data until taken, and is offered in the first
  // cycle after every reset.
  int unsigned sq_count = 0;
  int unsigned sq_rd_exp = 0;
  int unsigned sq_reads = 0;
  int unsigned orx_count = 0;
  int unsigned full_cycles = 0;  // ORx writes held back by a full FIFO
  logic wr_open_q = 1'b0;

  function automatic logic [15:0] rnd_comp();
    case (rnd_below(
        10
    ))
      0: return 16'h8000;
      1: return 16'h7fff;
      2: return 16'h8001;
      3: return 16'(int'(rnd_below(16384)) - 8192);
      default: return 16'(rnd32());
    endcase
  endfunction

  always @(posedge clk_obs) begin
    if (!orx_done) begin
      if (!orx_valid || orx_ready) begin
        orx_valid <= (!stop_orx && rnd_below(8) != 0) || !rst_obs_n || !rst_dp_n;
        orx_data  <= {rnd_comp(), rnd_comp()};
        if (bad_sent < bad_req) begin
          orx_tag  <= orx_target_tag ^ 5'(1 + rnd_below(31));
          bad_sent <= bad_sent + 1;
        end else orx_tag <= orx_target_tag;
      end
      if (!sq_wr_valid || sq_wr_ready) begin
        sq_wr_valid <= rnd_below(5) != 0 || !rst_obs_n || !rst_dp_n;
        sq_wr_data  <= {5'(rnd32()), sq_count + 32'(sq_wr_valid && sq_wr_ready)};
      end
    end else begin
      if (orx_ready) orx_valid <= 1'b0;
      if (sq_wr_ready) sq_wr_valid <= 1'b0;
    end
    // tready follows the open state by one cycle, so only later cycles count
    if (orx_valid && !orx_ready && dut.u_fifo.af_wr_open && wr_open_q)
      full_cycles <= full_cycles + 1;
    wr_open_q <= dut.u_fifo.af_wr_open;
    if (orx_valid && orx_ready) begin
      $fdisplay(log_fd, "W %0d %x %x %0d", orx_count, orx_tag, orx_data, now_ps());
      orx_count <= orx_count + 1;
    end
    if (sq_wr_valid && sq_wr_ready) begin
      if (sq_wr_data[SEQ_W-1:0] != sq_count) begin
        $display("ERROR: tb: sequence source out of step");
        errors++;
      end
      sq_count <= sq_count + 1;
    end
  end

  // Writes after a reset continue the count, so the first read after a
  // reset must be the first write after it.
  always @(negedge rst_dp_pin_n) begin
    sq_rd_exp = sq_count;
    $fdisplay(log_fd, "X %0d dp %0d %0d", orx_count, dp_cycle, now_ps());
  end

  always @(negedge rst_obs_pin_n) begin
    sq_rd_exp = sq_count;
    $fdisplay(log_fd, "X %0d obs %0d %0d", orx_count, dp_cycle, now_ps());
  end

  // MONITOR
  logic [4:0] status_q = '1;
  logic rst_dp_q = 1'b1;

  always @(posedge clk_dp) begin
    logic [4:0] status;
    if (retune) $fdisplay(log_fd, "S %0d %0d %0d %0d %x", dp_cycle, theta, sb, chain, ac);
    if (slot_clear) $fdisplay(log_fd, "C %0d", dp_cycle);
    if (rst_dp_n !== rst_dp_q) $fdisplay(log_fd, "D %0d %0d", dp_cycle, rst_dp_n);
    rst_dp_q <= rst_dp_n;
    if (dut.u_fifo.af_rd_valid_o)
      $fdisplay(log_fd, "P %0d %x %0d", dp_cycle, dut.u_fifo.af_rd_data_o, now_ps());
    if (of_valid)
      $fdisplay(log_fd, "O %0d %x %x %0d %0d", dp_cycle, of_data, of_tag, of_clip, capture);
    status = {orx_lost, stalled, clip_over, tag_changed, tag_seen};
    if (status !== status_q) $fdisplay(log_fd, "T %0d %b", dp_cycle, status);
    status_q <= status;
    if (sq_rd_valid) begin
      if (sq_rd_data[SEQ_W-1:0] != sq_rd_exp) begin
        $display("ERROR: tb: sequence FIFO read %0d, expected %0d", sq_rd_data[SEQ_W-1:0],
                 sq_rd_exp);
        errors++;
      end
      sq_rd_exp = sq_rd_data[SEQ_W-1:0] + 1;
      sq_reads++;
    end
    if (orx_ready !== 1'b0 && (rst_obs_n !== 1'b1 || rst_dp_n !== 1'b1)) begin
      $display("ERROR: tb: tready high while a domain is in reset");
      errors++;
    end
    dp_cycle <= dp_cycle + 1;
    if (dp_cycle > 64'(WATCHDOG)) begin
      $display("FAIL: cycle watchdog");
      $fatal(1);
    end
  end

  // MAIN
  initial begin
    string log_name;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", n_slots)) n_slots = SLOTS_DEF;
    if (!$value$plusargs("log=%s", log_name)) log_name = "obs.log";
    rng_state = 64'(seed) * 64'h9e37_79b9_7f4a_7c15 + 1;
    log_fd = $fopen(log_name, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_name);

    // both in reset from random state, asserted before the first edge and
    // released apart
    // Assertions wait until every flop has seen a reset level at a clock
    // edge, because an asynchronous reset that is low from time 0 has no edge.
    $assertoff;
    #0.1;
    rst_dp_pin_n  = 1'b0;
    rst_obs_pin_n = 1'b0;
    dp_cycles(5);
    $asserton;
    rst_dp_pin_n = 1'b1;
    $fdisplay(log_fd, "R %0d dp 1", dp_cycle);
    dp_cycles(7);
    rst_obs_pin_n = 1'b1;
    $fdisplay(log_fd, "R %0d obs 1", dp_cycle);
    dp_cycles(20);

    for (int i = 0; i < n_slots; i++) begin
      fork
        run_slot(i);
        begin
          // a reset of each domain alone lands in mid-slot in a few slots
          if (i % 6 == 4) begin
            dp_cycles(120 + rnd_below(300));
            pulse_reset(1'b0);
          end else if (i % 6 == 1 && i > 1) begin
            dp_cycles(120 + rnd_below(300));
            pulse_reset(1'b1);
          end
        end
      join
    end

    // drain both FIFOs and the filter
    orx_done = 1'b1;
    dp_cycles(200);
    if (sq_reads == 0 || sq_rd_exp != sq_count) begin
      $display("ERROR: tb: sequence FIFO drained at %0d of %0d writes", sq_rd_exp, sq_count);
      errors++;
    end
    if ($test$plusargs("expect_full") && full_cycles == 0) begin
      $display("ERROR: tb: the FIFO never filled");
      errors++;
    end
    $fdisplay(log_fd, "E %0d %0d", dp_cycle, errors);
    $fclose(log_fd);
    $display("tb: %0d ORx samples, %0d held back by a full FIFO, %0d sequence writes,", orx_count,
             full_cycles, sq_count, " %0d sequence reads, %0d errors", sq_reads, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $finish;
  end
endmodule
