// Memory-polynomial power amplifier of one chain, in real arithmetic.
module fuj_pa_model #(
    parameter integer MAX_COEF  = 64,
    parameter integer MAX_DEPTH = 16
) (
    input  logic          clk,
    input  logic          in_valid,   // chain output beat taken this cycle
    input  longint        in_beat,    // its beat index in the chain
    input  logic   [63:0] in_data,
    output logic          out_valid,
    output longint        out_beat,
    output logic   [63:0] out_data
);

  // PARAMETER FILE
  // Lines of the file: "drive v", "out v" and "coef k d re im" for
  // y[n] = out sum a_kd v[n-d] abs(v[n-d])^(k-1) with v = drive x / 32768,
  // then y 32768 rounded to nearest and saturated to Q1.15. Set 1 is loaded
  // from +PA_ALT only, and the bench selects it at run time with use_alt.
  real drive[2];
  real gain_out[2];
  int n_coef[2];
  int coef_order[2][MAX_COEF];
  int coef_delay[2][MAX_COEF];
  real coef_re[2][MAX_COEF];
  real coef_im[2][MAX_COEF];
  string param_file = "dv/tests/cases/pa_model.txt";
  string alt_file = "";
  bit use_alt = 1'b0;

  task automatic load(int set, string file);
    int fd;
    string line;
    string key;
    int k;
    int d;
    real a;
    real b;
    drive[set] = 0.0;
    gain_out[set] = 0.0;
    n_coef[set] = 0;
    fd = $fopen(file, "r");
    if (fd == 0) $fatal(1, "PA model: cannot open %s", file);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      key = "";
      void'($sscanf(line, "%s", key));
      if (key == "drive") begin
        if ($sscanf(line, "drive %f", a) != 1) $fatal(1, "PA model: bad line %s", line);
        drive[set] = a;
      end else if (key == "out") begin
        if ($sscanf(line, "out %f", a) != 1) $fatal(1, "PA model: bad line %s", line);
        gain_out[set] = a;
      end else if (key == "coef") begin
        if ($sscanf(line, "coef %d %d %f %f", k, d, a, b) != 4)
          $fatal(1, "PA model: bad line %s", line);
        if (n_coef[set] >= MAX_COEF || d < 0 || d >= MAX_DEPTH || k < 1 || k % 2 == 0)
          $fatal(1, "PA model: coefficient outside the model %s", line);
        coef_order[set][n_coef[set]] = k;
        coef_delay[set][n_coef[set]] = d;
        coef_re[set][n_coef[set]] = a;
        coef_im[set][n_coef[set]] = b;
        n_coef[set]++;
      end else begin
        $fatal(1, "PA model: unknown line %s", line);
      end
    end
    $fclose(fd);
    if (n_coef[set] == 0 || drive[set] == 0.0 || gain_out[set] == 0.0)
      $fatal(1, "PA model: drive, out or coef missing in %s", file);
  endtask

  initial begin
    void'($value$plusargs("PA_MODEL=%s", param_file));
    load(0, param_file);
    n_coef[1] = 0;
    if ($value$plusargs("PA_ALT=%s", alt_file)) load(1, alt_file);
  end

  // INPUT HISTORY
  // Index 0 is the newest sample. Beats missing from the output stream were
  // zero beats of the chain, so they enter as zeros.
  real hist_re[MAX_DEPTH];
  real hist_im[MAX_DEPTH];
  longint last_beat = -1;

  function automatic void push(real re, real im);
    for (int i = MAX_DEPTH - 1; i > 0; i--) begin
      hist_re[i] = hist_re[i-1];
      hist_im[i] = hist_im[i-1];
    end
    hist_re[0] = re;
    hist_im[0] = im;
  endfunction

  function automatic real sample_value(logic [15:0] word);
    return real'($signed(word)) / 32768.0;
  endfunction

  function automatic logic [15:0] quantize(real v);
    real r;
    r = $floor(v * 32768.0 + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return 16'($rtoi(r));
  endfunction

  // y for the newest sample, {Q, I}
  function automatic logic [31:0] evaluate();
    real yr;
    real yi;
    real vr;
    real vi;
    real mag;
    real scale;
    int  set;
    set = (use_alt && n_coef[1] != 0) ? 1 : 0;
    yr  = 0.0;
    yi  = 0.0;
    for (int i = 0; i < n_coef[set]; i++) begin
      vr = drive[set] * hist_re[coef_delay[set][i]];
      vi = drive[set] * hist_im[coef_delay[set][i]];
      mag = $sqrt(vr * vr + vi * vi);
      scale = 1.0;
      for (int p = 1; p < coef_order[set][i]; p++) scale = scale * mag;
      yr = yr + scale * (coef_re[set][i] * vr - coef_im[set][i] * vi);
      yi = yi + scale * (coef_re[set][i] * vi + coef_im[set][i] * vr);
    end
    return {quantize(gain_out[set] * yi), quantize(gain_out[set] * yr)};
  endfunction

  initial begin
    for (int i = 0; i < MAX_DEPTH; i++) begin
      hist_re[i] = 0.0;
      hist_im[i] = 0.0;
    end
    out_valid = 1'b0;
    out_beat  = 0;
    out_data  = '0;
  end

  // ONE BEAT PER CYCLE
  always @(posedge clk) begin
    logic [31:0] y0;
    logic [31:0] y1;
    longint missing;
    if (in_valid) begin
      // a restarted beat count is a datapath reset, which empties the chain
      if (in_beat <= last_beat) missing = MAX_DEPTH;
      else missing = 2 * (in_beat - last_beat - 1);
      if (missing > MAX_DEPTH) missing = MAX_DEPTH;
      for (longint i = 0; i < missing; i++) push(0.0, 0.0);
      push(sample_value(in_data[15:0]), sample_value(in_data[31:16]));
      y0 = evaluate();
      push(sample_value(in_data[47:32]), sample_value(in_data[63:48]));
      y1 = evaluate();
      last_beat = in_beat;
      out_valid <= 1'b1;
      out_beat  <= in_beat;
      out_data  <= {y1, y0};
    end else begin
      out_valid <= 1'b0;
    end
  end

endmodule
