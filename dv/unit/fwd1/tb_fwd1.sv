`timescale 1ns / 1ps

// Random traffic through the basis generator and both extractors, traced for check_fwd1.py.
module tb_fwd1;
  localparam int MAX_BEATS = 8192;
  localparam int BG_LAT = 6;

  // DUT SIGNALS
  logic         clk;
  logic         rst_n;
  logic         adv;
  logic [ 63:0] beat;
  logic [ 63:0] b1;
  logic [ 63:0] b2;
  logic [ 63:0] b3;
  logic         xt_even;
  logic [  1:0] xt_restart;
  logic [ 31:0] xt_freq    [2];
  logic [255:0] tap_l      [2];
  logic [255:0] tap_u      [2];
  logic [ 23:0] ph         [2];
  logic [ 95:0] y          [2];
  logic         upper      [2];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  fuj_basis_gen u_bg (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .bg_beat_i(beat),
      .bg_b1_o  (b1),
      .bg_b2_o  (b2),
      .bg_b3_o  (b3)
  );

  fuj_sb_extract #(
      .PAIR(0)
  ) u_xt3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .adv         (adv),
      .xt_even_i   (xt_even),
      .xt_restart_i(xt_restart[0]),
      .xt_load_i(1'b0),
      .xt_load_phase_i(32'd0),
      .xt_phase_o(),
      .xt_b1_i     (b1),
      .xt_b2_i     (b2),
      .xt_b3_i     (b3),
      .xt_freq_i   (xt_freq[0]),
      .xt_tap_l_i  (tap_l[0]),
      .xt_tap_u_i  (tap_u[0]),
      .xt_ph_o     (ph[0]),
      .xt_y_o      (y[0]),
      .xt_y_upper_o(upper[0])
  );

  fuj_sb_extract #(
      .PAIR(1)
  ) u_xt5 (
      .clk         (clk),
      .rst_n       (rst_n),
      .adv         (adv),
      .xt_even_i   (xt_even),
      .xt_restart_i(xt_restart[1]),
      .xt_load_i(1'b0),
      .xt_load_phase_i(32'd0),
      .xt_phase_o(),
      .xt_b1_i     (b1),
      .xt_b2_i     (b2),
      .xt_b3_i     (b3),
      .xt_freq_i   (xt_freq[1]),
      .xt_tap_l_i  (tap_l[1]),
      .xt_tap_u_i  (tap_u[1]),
      .xt_ph_o     (ph[1]),
      .xt_y_o      (y[1]),
      .xt_y_upper_o(upper[1])
  );

  // RANDOM SOURCE
  // xorshift64*, so a seed gives the same trace on every simulator build
  longint unsigned rng_state;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned rng_below(int unsigned n);
    longint unsigned r;
    r = rng_next();
    return int'((r >> 32) % longint'(n));
  endfunction

  // STIMULUS
  // Chain-level control per beat, as fwd_path would see it at its input.
  bit          seg_restart   [2][MAX_BEATS];
  logic [31:0] seg_freq      [2][MAX_BEATS];
  int          seg_len;
  int          seg_stall_pct;
  int          stall_burst;

  function automatic logic [15:0] draw_component(int unsigned cls);
    case (cls)
      0: return 16'(rng_below(65536));
      1: begin
        case (rng_below(
            6
        ))
          0: return 16'h8000;
          1: return 16'h7fff;
          2: return 16'h8001;
          3: return 16'h0000;
          4: return 16'h0001;
          default: return 16'hffff;
        endcase
      end
      2: return 16'(int'(rng_below(4096)) - 2048);
      3: return 16'(int'(rng_below(24000)) - 12000);
      default: begin
        int mag;
        mag = 20000 + int'(rng_below(12768));
        return rng_below(2) == 1 ? 16'(-mag) : 16'(mag);
      end
    endcase
  endfunction

  function automatic logic [63:0] draw_beat();
    logic [63:0] v;
    int unsigned cls;
    cls = rng_below(100);
    // a few beats at the -32768 corner on both components saturate u
    if (cls < 3) return 64'h8000_8000_8000_8000;
    for (int i = 0; i < 4; i++) begin
      int unsigned c;
      c = rng_below(100);
      v[16*i+:16] = draw_component(c < 30 ? 0 : c < 45 ? 1 : c < 65 ? 2 : c < 85 ? 3 : 4);
    end
    return v;
  endfunction

  function automatic logic [255:0] draw_taps();
    logic [255:0] t;
    int unsigned style;
    style = rng_below(3);
    for (int i = 0; i < 16; i++) begin
      if (style == 0) t[16*i+:16] = 16'(rng_below(65536));
      else if (style == 1) t[16*i+:16] = 16'(int'(rng_below(8192)) - 4096);
      else begin
        case (rng_below(
            5
        ))
          0: t[16*i+:16] = 16'h8000;
          1: t[16*i+:16] = 16'h7fff;
          2: t[16*i+:16] = 16'h0000;
          3: t[16*i+:16] = 16'(int'(rng_below(2048)) - 1024);
          default: t[16*i+:16] = 16'(rng_below(65536));
        endcase
      end
    end
    return t;
  endfunction

  function automatic logic [31:0] draw_freq();
    case (rng_below(
        8
    ))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h0010_0000;
      3: return 32'hffff_ffff;
      4: return 32'(rng_below(1 << 24));
      default: return 32'(rng_next());
    endcase
  endfunction

  task automatic new_segment(int fd);
    seg_len = 300 + int'(rng_below(4000));
    case (rng_below(
        4
    ))
      0: seg_stall_pct = 0;
      1: seg_stall_pct = 10;
      2: seg_stall_pct = 30;
      default: seg_stall_pct = 60;
    endcase
    stall_burst = 0;
    for (int p = 0; p < 2; p++) begin
      tap_l[p] = draw_taps();
      tap_u[p] = draw_taps();
      for (int b = 0; b < MAX_BEATS; b++) begin
        if (b == 0) begin
          seg_restart[p][b] = rng_below(2) == 1;
          seg_freq[p][b] = draw_freq();
        end else begin
          seg_restart[p][b] = (b % 2 == 0) && rng_below(48) == 0;
          seg_freq[p][b] = (seg_restart[p][b] && rng_below(10) < 6) ? draw_freq() :
              seg_freq[p][b-1];
        end
      end
    end
    $fdisplay(fd, "T %h %h %h %h", tap_l[0], tap_u[0], tap_l[1], tap_u[1]);
  endtask

  function automatic logic draw_adv();
    if (stall_burst > 0) begin
      stall_burst--;
      return 1'b0;
    end
    if (rng_below(400) == 0) begin
      stall_burst = 4 + int'(rng_below(60));
      return 1'b0;
    end
    return rng_below(100) >= seg_stall_pct;
  endfunction

  // Extractor control of the beat that leaves the basis generator, BG_LAT
  // beats behind the one entering it. Reset-time beats alternate in parity.
  task automatic drive_extractor(int count);
    int b;
    b = count - BG_LAT;
    xt_even = (count % 2) == 0;
    for (int p = 0; p < 2; p++) begin
      xt_restart[p] = b >= 0 ? seg_restart[p][b] : 1'b0;
      xt_freq[p] = seg_freq[p][b>=0?b : 0];
    end
  endtask

  // MAIN LOOP
  initial begin
    string trace;
    int fd;
    int cycles;
    int seed;
    int count;
    int reset_left;
    int seg_left;

    rst_n = 1'b0;
    adv   = 1'b0;
    beat  = '0;
    if (!$value$plusargs("trace=%s", trace)) $fatal(1, "tb_fwd1: +trace=<file> missing");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    fd = $fopen(trace, "w");
    if (fd == 0) $fatal(1, "tb_fwd1: cannot open %s", trace);

    new_segment(fd);
    reset_left = 3;
    seg_left = seg_len;
    count = 0;
    drive_extractor(count);

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
      end else if (seg_left == 0) begin
        // reset in mid-traffic, then a new segment with new settings
        new_segment(fd);
        seg_left = seg_len;
        rst_n = 1'b0;
        reset_left = int'(rng_below(3));
      end else begin
        rst_n = 1'b1;
        seg_left--;
      end
      if (!rst_n) count = 0;
      adv  = rst_n ? draw_adv() : 1'(rng_below(2));
      beat = draw_beat();
      drive_extractor(count);
      #0.5;
      $fdisplay(fd, "C %0d %0d %h %0d %h %0d %h %h %h %h %h %h %0d %h %h %0d", rst_n, adv, beat,
                seg_restart[0][count], seg_freq[0][count], seg_restart[1][count],
                seg_freq[1][count], b1, b2, b3, ph[0], y[0], upper[0], ph[1], y[1], upper[1]);
      if (rst_n && adv) count++;
      if (count >= MAX_BEATS) $fatal(1, "tb_fwd1: segment longer than %0d beats", MAX_BEATS);
    end
    $fdisplay(fd, "E");
    $fclose(fd);
    $finish;
  end
endmodule
