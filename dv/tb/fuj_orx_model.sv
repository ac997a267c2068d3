// Behavioural observation receiver shared by every chain.
//
// Tune code: orx_tune[15:14] is the sub-band S (0 L3, 1 U3, 2 L5, 3 U5) and
// orx_tune[13:0] the distance of its centre from the carrier in units of
// 921.6 MHz / 65536. The mixer runs at minus that distance for an upper
// sub-band and at plus it for a lower one, so a pair NCO word F with
// F[15:0] = 0 is matched exactly by the code F[29:16].
//
// Mixer phase and sample grid: the ORx tunes on the clk_obs edge E0 that
// samples orx_retune high. n_a is the newest PA output sample it holds at E0,
// and its mixer phase is zero for n_a. Sample j, made at the j-th clk_obs
// edge after E0, filters the mixed PA output with its newest input at
// n_a + 4 (j - cfg_delay - cmd_extra_delay) - cfg_fine_delay. With the
// output always ready, the chain's beat b_r that enters in the first pulse
// cycle leaves L cycles later, the PA model registers it once and this model
// sees it one edge after that, so n_a = 2 b_r - (2 L + 1). The ORx therefore
// leads the chain's NCO by the angle w (2 L + 1), w = 2 pi F / 2^32, and the
// calibrated NORM_GAIN[S] holds e^(+j w (2 L + 1)) for U3 and U5 and
// e^(-j w (2 L + 1)) for L3 and L5 over the PA and ORx gain.
module fuj_orx_model #(
    parameter integer N_CHAIN = 8,
    parameter integer HIST = 16384,  // PA samples kept per chain, a power of two
    parameter integer MAX_TAPS = 128,
    parameter integer QUEUE = 64
) (
    input logic clk_dp,
    input logic clk_obs,
    input logic rst_obs_n,

    // PA OUTPUTS
    input logic [   N_CHAIN-1:0] pa_valid,
    input logic [64*N_CHAIN-1:0] pa_beat,
    input logic [64*N_CHAIN-1:0] pa_data,

    // CONTROL FROM THE BLOCK
    input logic        orx_retune,
    input logic [ 2:0] orx_chain,
    input logic [15:0] orx_tune,
    input logic [15:0] orx_settle,

    // OBSERVATION STREAM
    output logic        s_axis_orx_tvalid,
    input  logic        s_axis_orx_tready,
    output logic [31:0] s_axis_orx_tdata,
    output logic [ 4:0] s_axis_orx_tuser,

    // SETTINGS AND COMMANDS
    input int  cfg_delay,       // loop delay, sub-band samples
    input int  cfg_fine_delay,  // further delay, full-rate samples
    input real cfg_gain_third,
    input real cfg_gain_fifth,
    input real cfg_noise_dbfs,  // below -200 turns the noise off
    input int  cfg_seed,
    input real cmd_scale,       // 1.0 normally, larger drives the quantizer into clipping
    input bit  cmd_stop,        // deliver nothing while set
    input bit  cmd_wrong_tag,   // deliver the tag of the other sub-band of the pair
    input int  cmd_extra_delay, // added to cfg_delay, sub-band samples

    // STATUS
    output int     tune_count,
    output longint tune_sample,      // n_a of the last tune
    output int     tune_subband,
    output longint out_index,        // sample index j on s_axis_orx_tdata
    output int     out_tune,         // tune count of that sample
    output int     contract_errors,
    output longint starved           // samples that needed PA output not yet made
);

  localparam integer HIST_MASK = HIST - 1;

  // LOW-PASS FILTER
  real lpf[MAX_TAPS];
  int n_taps = 0;
  string lpf_file = "";

  initial begin
    int fd;
    string line;
    real value;
    if (!$value$plusargs("ORX_LPF=%s", lpf_file)) $fatal(1, "ORx model: +ORX_LPF=<file> missing");
    fd = $fopen(lpf_file, "r");
    if (fd == 0) $fatal(1, "ORx model: cannot open %s", lpf_file);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%f", value) != 1) $fatal(1, "ORx model: bad tap line %s", line);
      if (n_taps >= MAX_TAPS) $fatal(1, "ORx model: more than %0d taps", MAX_TAPS);
      lpf[n_taps] = value;
      n_taps++;
    end
    $fclose(fd);
    if (n_taps == 0) $fatal(1, "ORx model: no taps in %s", lpf_file);
  end

  // MIXER TABLE
  real cos_table[65536];
  real sin_table[65536];

  initial begin
    for (int i = 0; i < 65536; i++) begin
      cos_table[i] = $cos(2.0 * 3.14159265358979323846 * real'(i) / 65536.0);
      sin_table[i] = $sin(2.0 * 3.14159265358979323846 * real'(i) / 65536.0);
    end
  end

  // PA OUTPUT HISTORY
  // The arrays are written with blocking assignments and read only below the
  // index published through the nonblocking newest[], so a clk_obs edge in
  // the same time step never reads a sample written in that step.
  real hist_re[N_CHAIN*HIST];
  real hist_im[N_CHAIN*HIST];
  longint newest[N_CHAIN];
  longint next_write[N_CHAIN];

  initial begin
    for (int c = 0; c < N_CHAIN; c++) begin
      newest[c] = -1;
      next_write[c] = 0;
    end
    for (int i = 0; i < N_CHAIN * HIST; i++) begin
      hist_re[i] = 0.0;
      hist_im[i] = 0.0;
    end
  end

  function automatic void put(int c, longint n, real re, real im);
    int slot;
    slot = c * HIST + int'(n & HIST_MASK);
    hist_re[slot] = re;
    hist_im[slot] = im;
  endfunction

  always @(posedge clk_dp) begin
    longint n;
    longint first;
    for (int c = 0; c < N_CHAIN; c++) begin
      if (pa_valid[c]) begin
        n = 2 * longint'(pa_beat[64*c+:64]);

        // zero beats of the chain are missing from its output; a restart is a datapath reset
        first = next_write[c];
        if (n < first || n - first > HIST) first = n - HIST;
        if (first < 0) first = 0;
        for (longint i = first; i < n; i++) put(c, i, 0.0, 0.0);
        put(c, n, real'($signed(pa_data[64*c+:16])) / 32768.0, real'($signed(pa_data[64*c+16+:16]
            )) / 32768.0);
        put(c, n + 1, real'($signed(pa_data[64*c+32+:16])) / 32768.0, real'($signed(
            pa_data[64*c+48+:16])) / 32768.0);
        next_write[c] = n + 2;
        newest[c] <= n + 1;
      end
    end
  end

  // RETUNE PULSE CHECK
  int pulse_cycles = 0;
  int pulse_errors = 0;
  int edge_errors = 0;

  assign contract_errors = pulse_errors + edge_errors;

  always @(posedge clk_dp) begin
    if (orx_retune) begin
      pulse_cycles <= pulse_cycles + 1;
    end else if (pulse_cycles != 0) begin
      if (pulse_cycles != 2) begin
        $display("ORx model: orx_retune high for %0d clk_dp cycles, not 2, at %0t", pulse_cycles,
                 $time);
        pulse_errors <= pulse_errors + 1;
      end
      pulse_cycles <= 0;
    end
  end

  // NOISE
  bit [63:0] noise_state = 64'h1;

  function automatic real uniform();
    noise_state = noise_state ^ (noise_state >> 12);
    noise_state = noise_state ^ (noise_state << 25);
    noise_state = noise_state ^ (noise_state >> 27);
    return (real'((noise_state * 64'h2545_f491_4f6c_dd1d) >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.14159265358979323846 * uniform());
  endfunction

  // TUNING STATE
  bit tuned = 1'b0;
  bit retune_seen = 1'b0;
  int chain = 0;
  int subband = 0;
  int freq_code = 0;  // signed, units of 921.6 MHz / 65536
  int settle = 0;
  bit [4:0] old_tag = '0;
  bit old_tag_valid = 1'b0;
  longint n_a = 0;
  longint sample_j = 0;
  int tunes = 0;
  longint dropped = 0;

  // With +ORX_SETTLE_JUNK, samples inside the settle count that carry the
  // previous tag are clipped at full scale, which the contract allows.
  bit settle_junk = 1'b0;
  longint settle_junk_sent = 0;  // of them with the tag of the new tuning

  initial settle_junk = $test$plusargs("ORX_SETTLE_JUNK");

  // OUTPUT QUEUE
  typedef struct {
    logic [31:0] data;
    logic [4:0]  tag;
    longint      index;
    int          tune;
  } entry_t;

  entry_t q[$];

  function automatic logic [15:0] quantize(real v);
    real r;
    r = $floor(v * 32768.0 + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return 16'($rtoi(r));
  endfunction

  function automatic entry_t make_sample(longint j);
    entry_t e;
    longint last;
    longint n;
    int slot;
    int phase;
    real acc_re;
    real acc_im;
    real x_re;
    real x_im;
    real gain;
    real sigma;
    real v_re;
    real v_im;
    acc_re = 0.0;
    acc_im = 0.0;
    last = n_a + 4 * (j - longint'(cfg_delay) - longint'(cmd_extra_delay)) - longint'(cfg_fine_delay);
    if (last > newest[chain]) starved++;
    for (int i = 0; i < n_taps; i++) begin
      n = last - i;
      if (n <= newest[chain] && n >= 0 && n > newest[chain] - HIST) begin
        slot  = chain * HIST + int'(n & HIST_MASK);
        phase = int'(((n - n_a) * longint'(freq_code)) & 64'hffff);

        // e^(-j 2 pi code (n - n_a) / 65536)
        x_re  = hist_re[slot] * cos_table[phase] + hist_im[slot] * sin_table[phase];
        x_im  = hist_im[slot] * cos_table[phase] - hist_re[slot] * sin_table[phase];
        acc_re += lpf[i] * x_re;
        acc_im += lpf[i] * x_im;
      end
    end
    gain = ((subband >= 2) ? cfg_gain_fifth : cfg_gain_third) * cmd_scale;
    v_re = acc_re * gain;
    v_im = acc_im * gain;
    if (cfg_noise_dbfs > -200.0) begin
      sigma = $sqrt($pow(10.0, cfg_noise_dbfs / 10.0) / 2.0);
      v_re += sigma * gaussian();
      v_im += sigma * gaussian();
    end
    e.data = {quantize(v_im), quantize(v_re)};
    if (j < longint'(settle)) e.tag = old_tag;
    else if (cmd_wrong_tag) e.tag = {2'(subband ^ 1), 3'(chain)};
    else e.tag = {2'(subband), 3'(chain)};
    if (j < longint'(settle) && settle_junk) begin
      e.data = 32'h8000_8000;
      if (old_tag == {2'(subband), 3'(chain)}) settle_junk_sent++;
    end
    e.index = j;
    e.tune  = tunes;
    return e;
  endfunction

  initial begin
    tune_count = 0;
    tune_sample = 0;
    tune_subband = 0;
    out_index = 0;
    out_tune = 0;
    starved = 0;
    s_axis_orx_tvalid = 1'b0;
    s_axis_orx_tdata = '0;
    s_axis_orx_tuser = '0;
  end

  // ONE SAMPLE PER CLK_OBS CYCLE
  always @(posedge clk_obs or negedge rst_obs_n) begin
    entry_t e;
    if (!rst_obs_n) begin
      q.delete();
      s_axis_orx_tvalid <= 1'b0;
    end else begin
      if (s_axis_orx_tvalid && s_axis_orx_tready) void'(q.pop_front());

      // tune on the edge that samples the pulse high
      if (orx_retune && retune_seen) begin
        $display("ORx model: orx_retune sampled high on two clk_obs edges");
        edge_errors <= edge_errors + 1;
      end
      if (orx_retune && !retune_seen) begin
        if (tuned && sample_j >= longint'(settle)) begin
          old_tag = {2'(subband), 3'(chain)};
          old_tag_valid = 1'b1;
        end
        tuned = 1'b1;
        chain = int'(orx_chain);
        subband = int'(orx_tune[15:14]);
        freq_code = (subband % 2 == 1) ? int'(orx_tune[13:0]) : -int'(orx_tune[13:0]);
        settle = int'(orx_settle);
        n_a = newest[chain];
        sample_j = 0;
        tunes++;
        tune_count   <= tunes;
        tune_sample  <= n_a;
        tune_subband <= subband;
        if (chain >= N_CHAIN) begin
          $display("ORx model: orx_chain %0d outside the build", chain);
          edge_errors <= edge_errors + 1;
          chain = 0;
        end
      end
      retune_seen = orx_retune;

      // sample j of the tuning
      if (tuned) begin
        e = make_sample(sample_j);
        if (!cmd_stop && (sample_j >= longint'(settle) || old_tag_valid)) begin
          // the head may be on the port, so an overflow drops the new sample
          if (q.size() < QUEUE) q.push_back(e);
          else dropped++;
        end
        sample_j++;
      end

      if (q.size() != 0) begin
        s_axis_orx_tvalid <= 1'b1;
        s_axis_orx_tdata  <= q[0].data;
        s_axis_orx_tuser  <= q[0].tag;
        out_index         <= q[0].index;
        out_tune          <= q[0].tune;
      end else begin
        s_axis_orx_tvalid <= 1'b0;
      end
    end
  end

  initial begin
    int seed_value;
    #1;
    seed_value  = cfg_seed;
    noise_state = 64'(seed_value) * 64'h9e37_79b9_7f4a_7c15 + 64'h1;
  end

endmodule
