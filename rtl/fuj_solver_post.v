// Result stage of the solver MAC: normalization, range checks, coefficient rounding and the norm bound.
module fuj_solver_post (
    clk,
    rst_n,
    pp_clear_i,
    pp_valid_i,
    pp_tag_i,
    pp_acc_i,
    pp_doff_i,
    pp_bound_i,
    pp_st_we_o,
    pp_st_idx_o,
    pp_st_data_o,
    pp_cn_we_o,
    pp_cn_idx_o,
    pp_cn_data_o,
    pp_fit_valid_o,
    pp_fit_mask_o,
    pp_piv_valid_o,
    pp_piv_m_o,
    pp_piv_e_o,
    pp_piv_idx_o,
    pp_fail_o,
    pp_norm_over_o,
    pp_busy_o
);

  `include "fuj_solver_defs.vh"
  `include "fuj_solver_rnd.vh"

  localparam integer AW = 80;
  localparam integer PW = 7;  // bit position in the accumulator
  localparam integer YW = 33;  // mantissa and rounding bit
  localparam integer CSUM_W = 36;
  localparam integer NORM_W = 36;
  localparam integer FIT_W = 36;  // c_new in LSB 2^-32, up to 2^3
  localparam integer MODE_LO = FUJ_SV_IDX_W + 2;
  localparam signed [FUJ_SV_XW-1:0] E_BIAS = 61;
  localparam [PW-1:0] TOP = 7'd78;

  input wire clk;
  input wire rst_n;
  input wire pp_clear_i;
  input wire pp_valid_i;
  input wire [FUJ_SV_TAG_W-1:0] pp_tag_i;
  input wire [2*AW-1:0] pp_acc_i;  // {imag, real}
  input wire [FUJ_SV_XW-1:0] pp_doff_i;  // exponent of p minus exponent of R
  input wire [NORM_W:0] pp_bound_i;  // NORM_BOUND 2^(4 + 2E), all ones past 2^36
  output wire pp_st_we_o;
  output wire [FUJ_SV_IDX_W-1:0] pp_st_idx_o;
  output wire [FUJ_SV_ST_W-1:0] pp_st_data_o;
  output wire pp_cn_we_o;
  output wire [3:0] pp_cn_idx_o;
  output wire [31:0] pp_cn_data_o;
  output wire pp_fit_valid_o;
  output wire [FUJ_SV_NEXP-1:0] pp_fit_mask_o;  // bit E set when both components fit at E
  output wire pp_piv_valid_o;
  output wire [30:0] pp_piv_m_o;
  output wire [FUJ_SV_EW-1:0] pp_piv_e_o;
  output wire [3:0] pp_piv_idx_o;
  output wire pp_fail_o;
  output wire pp_norm_over_o;
  output wire pp_busy_o;

  // STAGE 1, LEADING BIT
  wire [AW-1:0] pp_re = pp_acc_i[AW-1:0];
  wire [AW-1:0] pp_im = pp_acc_i[2*AW-1:AW];
  wire [AW-2:0] pp_mag = (pp_re[AW-2:0] ^ {(AW - 1) {pp_re[AW-1]}}) |
                         (pp_im[AW-2:0] ^ {(AW - 1) {pp_im[AW-1]}});
  wire [PW-1:0] pp_pos;
  wire pp_zero;

  fuj_solver_lzd #(
      .W (AW - 1),
      .PW(PW)
  ) u_lzd (
      .lz_in_i  (pp_mag),
      .lz_pos_o (pp_pos),
      .lz_zero_o(pp_zero)
  );

  reg pp_valid_q1;
  reg [FUJ_SV_TAG_W-1:0] pp_tag_q1;
  reg [AW-1:0] pp_re_q1;
  reg [AW-1:0] pp_im_q1;
  reg [PW-1:0] pp_pos_q1;
  reg pp_zero_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_valid_q1 <= 1'b0;
      pp_tag_q1   <= {FUJ_SV_TAG_W{1'b0}};
    end else begin
      pp_valid_q1 <= pp_valid_i & ~pp_clear_i;
      pp_tag_q1   <= pp_tag_i;
    end
  end

  always @(posedge clk) begin
    pp_re_q1   <= pp_re;
    pp_im_q1   <= pp_im;
    pp_pos_q1  <= pp_pos;
    pp_zero_q1 <= pp_zero;
  end

  // STAGE 2, NORMALIZING SHIFT, COEFFICIENT ROUNDING, NORM COMPARE
  wire [PW-1:0] pp_lsh = TOP - pp_pos_q1;
  // Only the mantissa and its rounding bit are kept after the shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [AW-1:0] pp_re_sh = pp_re_q1 << pp_lsh;
  wire [AW-1:0] pp_im_sh = pp_im_q1 << pp_lsh;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [FUJ_SV_XW-1:0] pp_eacc_q1 = pp_tag_q1[FUJ_SV_XW-1:0];
  wire signed [FUJ_SV_XW-1:0] pp_e_full = pp_eacc_q1 + $signed(
      {{FUJ_SV_XW - PW{1'b0}}, pp_pos_q1}
  ) - E_BIAS;

  // The coefficient accumulator has LSB 2^-(32+E) against a mantissa LSB of
  // 2^-(14+E), so rounding drops 18 bits. Half away from zero adds one less
  // than the half for a negative value.
  wire pp_re_fits = (pp_re_q1[AW-1:34] == {(AW - 34) {pp_re_q1[AW-1]}});
  wire pp_im_fits = (pp_im_q1[AW-1:34] == {(AW - 34) {pp_im_q1[AW-1]}});
  wire [CSUM_W-1:0] pp_re_half = pp_re_q1[AW-1] ? 36'h0_0001_ffff : 36'h0_0002_0000;
  wire [CSUM_W-1:0] pp_im_half = pp_im_q1[AW-1] ? 36'h0_0001_ffff : 36'h0_0002_0000;
  // verilator lint_off UNUSEDSIGNAL
  wire [CSUM_W-1:0] pp_re_csum = {pp_re_q1[AW-1], pp_re_q1[34:0]} + pp_re_half;
  wire [CSUM_W-1:0] pp_im_csum = {pp_im_q1[AW-1], pp_im_q1[34:0]} + pp_im_half;
  // verilator lint_on UNUSEDSIGNAL
  reg [CSUM_W-19:0] pp_re_q_q2;  // rounded Q2.14 before saturation
  reg [CSUM_W-19:0] pp_im_q_q2;

  // The norm pass sums the squared mantissas exactly, as an integer.
  wire pp_norm_big = |pp_re_q1[AW-2:NORM_W];
  wire pp_norm_gt = ~pp_bound_i[NORM_W] & (pp_norm_big | (pp_re_q1[NORM_W-1:0] > pp_bound_i[NORM_W-1:0]));

  // SHIFT RANGE
  // The second update pass computes c_new 2^(32+E), which lies in [v 2^E, (v+1) 2^E) for
  // the value v of this pass. E fits when that whole interval rounds into 16 bits, so the
  // test is exact at E = 0 and never lets the second pass saturate.
  wire pp_re_small = pp_re_q1[AW-1:FIT_W-1] == {(AW - FIT_W + 1) {pp_re_q1[AW-1]}};
  wire pp_im_small = pp_im_q1[AW-1:FIT_W-1] == {(AW - FIT_W + 1) {pp_im_q1[AW-1]}};
  wire signed [FIT_W-1:0] pp_re_fit = pp_re_q1[FIT_W-1:0];
  wire signed [FIT_W-1:0] pp_im_fit = pp_im_q1[FIT_W-1:0];
  wire [FUJ_SV_NEXP-1:0] pp_fit;

  genvar ge;
  generate
    for (ge = 0; ge < FUJ_SV_NEXP; ge = ge + 1) begin : g_fit
      localparam signed [FIT_W-1:0] FIT_MAX = (36'sd65535 <<< (17 - ge)) - 36'sd1;
      localparam signed [FIT_W-1:0] FIT_MIN = 36'sd1 - (36'sd65537 <<< (17 - ge));
      wire re_ok = pp_re_small && (pp_re_fit <= FIT_MAX) && (pp_re_fit >= FIT_MIN);
      wire im_ok = pp_im_small && (pp_im_fit <= FIT_MAX) && (pp_im_fit >= FIT_MIN);
      assign pp_fit[ge] = re_ok & im_ok;
    end
  endgenerate

  reg pp_valid_q2;
  reg [FUJ_SV_TAG_W-FUJ_SV_XW-1:0] pp_tag_q2;  // {mode, class, dest}
  reg [YW-1:0] pp_re_q2;
  reg [YW-1:0] pp_im_q2;
  reg signed [FUJ_SV_XW-1:0] pp_e_q2;
  reg pp_zero_q2;
  reg [1:0] pp_fits_q2;
  reg [1:0] pp_sign_q2;
  reg pp_norm_gt_q2;
  reg [FUJ_SV_NEXP-1:0] pp_fit_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_valid_q2 <= 1'b0;
      pp_tag_q2   <= {(FUJ_SV_TAG_W - FUJ_SV_XW) {1'b0}};
    end else begin
      pp_valid_q2 <= pp_valid_q1 & ~pp_clear_i;
      pp_tag_q2   <= pp_tag_q1[FUJ_SV_TAG_W-1:FUJ_SV_XW];
    end
  end

  always @(posedge clk) begin
    pp_re_q2 <= pp_re_sh[AW-1:AW-YW];
    pp_im_q2 <= pp_im_sh[AW-1:AW-YW];
    pp_e_q2 <= pp_e_full;
    pp_zero_q2 <= pp_zero_q1;
    pp_re_q_q2 <= pp_re_csum[CSUM_W-1:18];
    pp_im_q_q2 <= pp_im_csum[CSUM_W-1:18];
    pp_fits_q2 <= {pp_im_fits, pp_re_fits};
    pp_sign_q2 <= {pp_im_q1[AW-1], pp_re_q1[AW-1]};
    pp_norm_gt_q2 <= pp_norm_gt;
    pp_fit_q2 <= pp_fit;
  end

  // STAGE 3, ROUNDING AND CHECKS
  function automatic [15:0] sat_coef;
    input [17:0] q;
    input fits;
    input sign;
    begin
      if (!fits) sat_coef = sign ? 16'h8000 : 16'h7fff;
      else if (q[17] && q[16:15] != 2'b11) sat_coef = 16'h8000;
      else if (!q[17] && q[16:15] != 2'b00) sat_coef = 16'h7fff;
      else sat_coef = q[15:0];
    end
  endfunction

  wire [FUJ_SV_MODE_W-1:0] pp_mode = pp_tag_q2[MODE_LO+FUJ_SV_MODE_W-1:MODE_LO];
  wire [1:0] pp_class = pp_tag_q2[FUJ_SV_IDX_W+1:FUJ_SV_IDX_W];
  wire [FUJ_SV_IDX_W-1:0] pp_dest = pp_tag_q2[FUJ_SV_IDX_W-1:0];
  wire [31:0] pp_m_re = pp_zero_q2 ? 32'd0 : fuj_sv_rnd_mant(pp_re_q2);
  wire [31:0] pp_m_im = pp_zero_q2 ? 32'd0 : fuj_sv_rnd_mant(pp_im_q2);
  wire signed [FUJ_SV_XW-1:0] pp_e = pp_zero_q2 ? {FUJ_SV_XW{1'b0}} : pp_e_q2;
  wire signed [FUJ_SV_XW-1:0] pp_e_delta = pp_e + $signed(pp_doff_i);

  reg pp_range_bad;

  always @(*) begin
    case (pp_class)
      FUJ_SV_CL_L: pp_range_bad = pp_e > FUJ_SV_E_L_MAX;
      FUJ_SV_CL_Y: pp_range_bad = pp_e > FUJ_SV_E_V_MAX;
      FUJ_SV_CL_D: pp_range_bad = (pp_e > FUJ_SV_E_V_MAX) || (pp_e_delta > FUJ_SV_E_DELTA_MAX);
      default: pp_range_bad = 1'b0;
    endcase
  end

  wire pp_is_float = pp_valid_q2 && pp_mode == FUJ_SV_PP_FLOAT;
  wire pp_is_pivot = pp_valid_q2 && pp_mode == FUJ_SV_PP_PIVOT;
  wire pp_is_coef = pp_valid_q2 && pp_mode == FUJ_SV_PP_COEF;
  wire pp_is_norm = pp_valid_q2 && pp_mode == FUJ_SV_PP_NORM;
  wire pp_is_scan = pp_valid_q2 && pp_mode == FUJ_SV_PP_SCAN;
  wire pp_pivot_bad = pp_zero_q2 || pp_m_re[31] || (pp_e < FUJ_SV_E_PIV_MIN);

  assign pp_st_we_o = pp_is_float;
  assign pp_st_idx_o = pp_dest;
  assign pp_st_data_o = {pp_e[FUJ_SV_EW-1:0], pp_m_im, pp_m_re};

  assign pp_cn_we_o = pp_is_coef;
  assign pp_cn_idx_o = pp_dest[3:0];
  assign pp_cn_data_o = {
    sat_coef(pp_im_q_q2, pp_fits_q2[1], pp_sign_q2[1]),
    sat_coef(pp_re_q_q2, pp_fits_q2[0], pp_sign_q2[0])
  };

  assign pp_fit_valid_o = pp_is_scan;
  assign pp_fit_mask_o = pp_fit_q2;

  // A bad pivot still starts the root so that the schedule keeps its length.
  assign pp_piv_valid_o = pp_is_pivot;
  assign pp_piv_m_o = pp_m_re[30:0];
  assign pp_piv_e_o = pp_e[FUJ_SV_EW-1:0];
  assign pp_piv_idx_o = pp_dest[3:0];

  assign pp_fail_o = (pp_is_float && pp_range_bad) || (pp_is_pivot && pp_pivot_bad);
  assign pp_norm_over_o = pp_is_norm && pp_norm_gt_q2;
  assign pp_busy_o = pp_valid_q1 | pp_valid_q2;

endmodule
