`timescale 1ns / 1ps

// Random beats through both CFR stages, traced for check_cfr.py.
module tb_cfr;
  localparam int NSTAGE = 2;
  localparam int NTAPS = 29;
  localparam int LAT = 36;
  localparam int BURST = 32;  // beats with a peak each, all allocators busy
  localparam int WATCHDOG = 4000;  // cycles without an output beat while one is due
  localparam real FS_MHZ = 921.6;
  localparam real PI = 3.14159265358979;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic adv;
  logic [63:0] beat_in;
  logic valid_in;
  logic live;
  logic [1:0] ctrl;
  logic [31:0] thresh;
  logic [NSTAGE*NTAPS*32-1:0] pulse;
  logic [63:0] beat_out;
  logic valid_out;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  fuj_cfr u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cf_adv_i   (adv),
      .cf_beat_i  (beat_in),
      .cf_valid_i (valid_in),
      .cf_live_i  (live),
      .cf_ctrl_i  (ctrl),
      .cf_thresh_i(thresh),
      .cf_pulse_i (pulse),
      .cf_beat_o  (beat_out),
      .cf_valid_o (valid_out)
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

  function automatic real rng_real();
    return real'(rng_below(1 << 30)) / real'(1 << 30);
  endfunction

  function automatic logic [15:0] clip16(real v);
    real r;
    r = (v >= 0.0) ? $floor(v + 0.5) : -$floor(-v + 0.5);
    if (r > 32767.0) return 16'h7fff;
    if (r < -32768.0) return 16'h8000;
    return 16'(int'(r));
  endfunction

  // SETTINGS
  // Pulse styles: 0 carrier-shaped windowed sinc, 1 random words, 2 a
  // single centre tap, 3 extreme words including -32768.
  function automatic logic [NTAPS*32-1:0] draw_pulse(output int style);
    logic [NTAPS*32-1:0] p;
    real bw;
    real offset;
    real scale;
    int c;
    c = int'(rng_below(100));
    style = c < 60 ? 0 : c < 78 ? 1 : c < 88 ? 2 : 3;
    p = '0;
    case (style)
      0: begin
        // 100 MHz carrier at a random offset, Hann-windowed sinc scaled so
        // that the centre tap is close to one
        bw = 100.0 / FS_MHZ;
        offset = (rng_real() - 0.5) * 300.0 / FS_MHZ;
        scale = 32767.0 * (0.6 + 0.45 * rng_real());
        for (int k = 0; k < NTAPS; k++) begin
          real t;
          real s;
          real w;
          t = real'(k - 14);
          s = (k == 14) ? 1.0 : $sin(PI * bw * t) / (PI * bw * t);
          w = 0.5 + 0.5 * $cos(PI * t / 15.0);
          p[32*k+:16] = clip16(scale * s * w * $cos(2.0 * PI * offset * t));
          p[32*k+16+:16] = clip16(scale * s * w * $sin(2.0 * PI * offset * t));
        end
      end
      1: for (int k = 0; k < NTAPS; k++) p[32*k+:32] = 32'(rng_next());
      2: p[32*14+:32] = {16'(rng_below(65536)), 16'(16384 + rng_below(16384))};
      default:
      for (int k = 0; k < NTAPS; k++) begin
        case (rng_below(
            4
        ))
          0: p[32*k+:32] = 32'h8000_8000;
          1: p[32*k+:32] = 32'h7fff_8000;
          2: p[32*k+:32] = 32'h8000_7fff;
          default: p[32*k+:32] = 32'h7fff_7fff;
        endcase
      end
    endcase
    return p;
  endfunction

  function automatic logic [15:0] draw_thresh(real rms);
    int c;
    int level;
    c = int'(rng_below(100));
    if (c < 8) return 16'd0;
    if (c < 16) return 16'd32767;
    if (c < 30) return 16'(rng_below(32768));
    level = int'($floor(rms * (1.2 + 2.0 * rng_real())));
    return 16'(level > 32767 ? 32767 : level);
  endfunction

  // STIMULUS
  localparam int NTONE = 12;
  real tone_freq[NTONE];
  real tone_phase[NTONE];
  real sig_rms;
  int seg_len;
  int commit_at;
  int beat_count;
  int idle_pct;
  int stall_pct;
  int stall_burst;
  int lead_left;
  int burst_left;
  int burst_switch;
  bit burst_beat_drawn;
  int fullscale_pct;
  real burst_high;
  longint sample_n;

  task automatic new_segment(int fd, int seg);
    int  style  [NSTAGE];
    real centre;
    int  c;
    seg_len = 600 + int'(rng_below(5000));
    c = int'(rng_below(100));
    idle_pct = c < 40 ? 0 : c < 70 ? 5 : c < 90 ? 20 : 60;
    c = int'(rng_below(100));
    stall_pct = c < 30 ? 0 : c < 60 ? 10 : c < 85 ? 30 : 60;
    stall_burst = 0;
    // zero beats ahead of beat 0, as the chain's input register gives one
    lead_left = int'(rng_below(3));
    burst_left = 0;
    fullscale_pct = rng_below(4) == 0 ? 10 : 1;
    sample_n = 0;
    // carrier of 100 MHz bandwidth at a random centre
    centre = (rng_real() - 0.5) * 200.0;
    for (int k = 0; k < NTONE; k++) begin
      tone_freq[k]  = 2.0 * PI * (centre + (rng_real() - 0.5) * 100.0) / FS_MHZ;
      tone_phase[k] = 2.0 * PI * rng_real();
    end
    sig_rms = 1500.0 + 14000.0 * rng_real();
    // half of the segments change the settings once, in mid-traffic
    commit_at = rng_below(2) == 0 ? 200 + int'(rng_below(seg_len - 400)) : -1;
    beat_count = 0;
    draw_settings(style);
    $fdisplay(fd, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d", seg, ctrl, thresh[15:0], thresh[31:16],
              style[0], style[1], idle_pct, stall_pct, seg_len);
    log_pulses(fd);
  endtask

  task automatic draw_settings(output int style[NSTAGE]);
    int c;
    c = int'(rng_below(100));
    ctrl = c < 64 ? 2'b00 : c < 76 ? 2'b01 : c < 88 ? 2'b10 : 2'b11;
    for (int t = 0; t < NSTAGE; t++) begin
      thresh[16*t+:16] = draw_thresh(sig_rms);
      pulse[t*NTAPS*32+:NTAPS*32] = draw_pulse(style[t]);
    end
  endtask

  task automatic log_pulses(int fd);
    for (int t = 0; t < NSTAGE; t++)
      for (int k = 0; k < NTAPS; k++)
        $fdisplay(fd, "P %0d %0d %h", t, k, pulse[(t*NTAPS+k)*32+:32]);
  endtask

  // New settings take effect with the beat entered next, as a commit applies
  // them at a boundary beat.
  task automatic commit(int fd);
    int style[NSTAGE];
    draw_settings(style);
    $fdisplay(fd, "C %0d %0d %0d %0d %0d %0d", beat_count, ctrl, thresh[15:0], thresh[31:16],
              style[0], style[1]);
    log_pulses(fd);
  endtask

  function automatic logic [31:0] carrier_sample();
    real re;
    real im;
    re = 0.0;
    im = 0.0;
    for (int k = 0; k < NTONE; k++) begin
      re += $cos(tone_freq[k] * real'(sample_n) + tone_phase[k]);
      im += $sin(tone_freq[k] * real'(sample_n) + tone_phase[k]);
    end
    sample_n++;
    re = re * sig_rms / $sqrt(real'(NTONE));
    im = im * sig_rms / $sqrt(real'(NTONE));
    return {clip16(im), clip16(re)};
  endfunction

  function automatic logic [31:0] polar(real mag);
    real a;
    a = 2.0 * PI * rng_real();
    return {clip16(mag * $sin(a)), clip16(mag * $cos(a))};
  endfunction

  // A burst puts one peak in each of BURST beats: on sample 0 up to
  // burst_switch, then on sample 1, so peaks are two or three samples apart.
  function automatic logic [63:0] burst_beat();
    logic [31:0] high;
    logic [31:0] low;
    int sample;
    sample = (BURST - burst_left) < burst_switch ? 0 : 1;
    burst_left--;
    high = rng_below(6) == 0 ? 32'h8000_8000 : polar(burst_high * (0.9 + 0.1 * rng_real()));
    low  = polar(burst_high * 0.45 * rng_real());
    sample_n += 2;
    return sample == 0 ? {low, high} : {high, low};
  endfunction

  function automatic logic [63:0] draw_beat();
    logic [63:0] v;
    if (burst_left == 0 && rng_below(150) == 0) begin
      burst_left   = BURST;
      burst_switch = int'(rng_below(BURST + 1));
      burst_high   = 20000.0 + 26000.0 * rng_real();
    end
    burst_beat_drawn = burst_left > 0;
    if (burst_left > 0) return burst_beat();
    if (rng_below(100) < fullscale_pct) begin
      sample_n += 2;
      case (rng_below(
          4
      ))
        0: return 64'h8000_8000_8000_8000;
        1: return 64'h7fff_8000_8000_7fff;
        2: return {32'(rng_next()), 32'h8000_8000};
        default: return 64'(rng_next());
      endcase
    end
    v[31:0]  = carrier_sample();
    v[63:32] = carrier_sample();
    return v;
  endfunction

  function automatic logic draw_adv();
    if (stall_burst > 0) begin
      stall_burst--;
      return 1'b0;
    end
    if (rng_below(500) == 0) begin
      stall_burst = 4 + int'(rng_below(60));
      return 1'b0;
    end
    return rng_below(100) >= stall_pct;
  endfunction

  // MAIN LOOP
  initial begin
    string trace;
    int fd;
    int cycles;
    int seed;
    int seg;
    int seg_left;
    int reset_left;
    int due;
    int quiet;

    rst_n = 1'b0;
    adv = 1'b0;
    beat_in = '0;
    valid_in = 1'b0;
    live = 1'b0;
    if (!$value$plusargs("trace=%s", trace)) $fatal(1, "tb_cfr: +trace=<file> missing");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    fd = $fopen(trace, "w");
    if (fd == 0) $fatal(1, "tb_cfr: cannot open %s", trace);

    seg = 0;
    new_segment(fd, seg);
    seg_left = seg_len;
    reset_left = 3;
    due = 0;
    quiet = 0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
      end else if (seg_left == 0) begin
        // reset in mid-traffic, then new settings
        seg++;
        new_segment(fd, seg);
        seg_left = seg_len;
        rst_n = 1'b0;
        reset_left = int'(rng_below(3));
      end else rst_n = 1'b1;
      if (!rst_n) begin
        due   = 0;
        quiet = 0;
      end
      adv  = rst_n ? draw_adv() : 1'(rng_below(2));
      live = 1'b1;
      if (rst_n && adv && lead_left > 0) begin
        lead_left--;
        live = 1'b0;
        valid_in = 1'b0;
        beat_in = '0;
      end else if (rst_n && adv) begin
        seg_left--;
        if (beat_count == commit_at) commit(fd);
        beat_count++;
        beat_in  = draw_beat();
        valid_in = burst_beat_drawn || rng_below(100) >= idle_pct;
        if (!valid_in) beat_in = '0;
      end else begin
        valid_in = 1'(rng_below(2));
        beat_in  = 64'(rng_next());
      end
      #0.5;
      if (rst_n && adv && live) begin
        $fdisplay(fd, "B %0d %h %0d %h %h", valid_in, beat_in, valid_out, beat_out,
                  u_dut.cf_beat_mid);
        due += int'(valid_in) - int'(valid_out);
      end

      // A beat that went in must come out within the watchdog.
      if (due > 0 && !(rst_n && adv && valid_out)) quiet++;
      else quiet = 0;
      if (quiet > WATCHDOG) $fatal(1, "tb_cfr: no output beat for %0d cycles", WATCHDOG);
    end
    $fdisplay(fd, "E");
    $fclose(fd);
    $finish;
  end
endmodule
