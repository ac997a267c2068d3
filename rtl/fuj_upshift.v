// Up-shift of one interpolated sub-band pair back to its place around the carrier.
module fuj_upshift (
    clk,
    rst_n,
    adv,
    us_wl_i,
    us_wu_i,
    us_k_i,
    us_r_o
);

  `include "fuj_dpd_defs.vh"

  localparam integer NSMP = 2;
  localparam integer BYTE_W = 8;
  localparam integer SUMW = FUJ_SW + 1;  // A = wU + wL and B = wU - wL
  localparam integer HI_W = SUMW + BYTE_W;  // times the upper byte of a magnitude
  localparam integer LO_W = SUMW + BYTE_W + 1;  // times the lower byte
  localparam integer R_W = SUMW + FUJ_TRIG_W;  // rI and rQ

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire [NSMP*FUJ_CPLX_W-1:0] us_wl_i;
  input wire [NSMP*FUJ_CPLX_W-1:0] us_wu_i;
  input wire [NSMP*FUJ_PHASE_IDX_W-1:0] us_k_i;  // table indexes of the beat of w
  output wire [NSMP*2*R_W-1:0] us_r_o;  // {rQ, rI} of each sample

  genvar gs;
  generate
    for (gs = 0; gs < NSMP; gs = gs + 1) begin : g_smp
      // STAGE 1, SUM AND DIFFERENCE, TABLE READ
      wire [FUJ_SW-1:0] wl_i = us_wl_i[gs*FUJ_CPLX_W+:FUJ_SW];
      wire [FUJ_SW-1:0] wl_q = us_wl_i[gs*FUJ_CPLX_W+FUJ_SW+:FUJ_SW];
      wire [FUJ_SW-1:0] wu_i = us_wu_i[gs*FUJ_CPLX_W+:FUJ_SW];
      wire [FUJ_SW-1:0] wu_q = us_wu_i[gs*FUJ_CPLX_W+FUJ_SW+:FUJ_SW];
      wire [SUMW-1:0] wl_ix = {wl_i[FUJ_SW-1], wl_i};
      wire [SUMW-1:0] wl_qx = {wl_q[FUJ_SW-1], wl_q};
      wire [SUMW-1:0] wu_ix = {wu_i[FUJ_SW-1], wu_i};
      wire [SUMW-1:0] wu_qx = {wu_q[FUJ_SW-1], wu_q};

      wire [FUJ_PHASE_IDX_W-1:0] k = us_k_i[gs*FUJ_PHASE_IDX_W+:FUJ_PHASE_IDX_W];
      wire [FUJ_QTBL_AW-1:0] s_addr = k[FUJ_QTBL_AW-1:0] ^ {FUJ_QTBL_AW{k[FUJ_QTBL_AW]}};
      wire [FUJ_TRIG_W-1:0] s_mag;
      wire [FUJ_TRIG_W-1:0] c_mag;

      fuj_qwave_rom u_sin (
          .qw_addr_i(s_addr),
          .qw_data_o(s_mag)
      );

      fuj_qwave_rom u_cos (
          .qw_addr_i(~s_addr),
          .qw_data_o(c_mag)
      );

      reg [SUMW-1:0] a_i_s1;
      reg [SUMW-1:0] a_q_s1;
      reg [SUMW-1:0] b_i_s1;
      reg [SUMW-1:0] b_q_s1;
      reg [FUJ_TRIG_W-1:0] s_mag_s1;
      reg [FUJ_TRIG_W-1:0] c_mag_s1;
      reg s_neg_s1;
      reg c_neg_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          a_i_s1   <= {SUMW{1'b0}};
          a_q_s1   <= {SUMW{1'b0}};
          b_i_s1   <= {SUMW{1'b0}};
          b_q_s1   <= {SUMW{1'b0}};
          s_mag_s1 <= {FUJ_TRIG_W{1'b0}};
          c_mag_s1 <= {FUJ_TRIG_W{1'b0}};
          s_neg_s1 <= 1'b0;
          c_neg_s1 <= 1'b0;
        end else if (adv) begin
          a_i_s1   <= wu_ix + wl_ix;
          a_q_s1   <= wu_qx + wl_qx;
          b_i_s1   <= wu_ix - wl_ix;
          b_q_s1   <= wu_qx - wl_qx;
          s_mag_s1 <= s_mag;
          c_mag_s1 <= c_mag;
          s_neg_s1 <= k[FUJ_PHASE_IDX_W-1];
          c_neg_s1 <= k[FUJ_PHASE_IDX_W-1] ^ k[FUJ_QTBL_AW];
        end
      end

      // STAGE 2, HALF PRODUCTS OF THE MAGNITUDES
      wire signed [SUMW-1:0] a_i = a_i_s1;
      wire signed [SUMW-1:0] a_q = a_q_s1;
      wire signed [SUMW-1:0] b_i = b_i_s1;
      wire signed [SUMW-1:0] b_q = b_q_s1;
      // A magnitude is at most 32767, so its upper byte is a positive signed byte.
      wire signed [BYTE_W-1:0] c_hi = c_mag_s1[FUJ_TRIG_W-1:BYTE_W];
      wire signed [BYTE_W:0] c_lo = {1'b0, c_mag_s1[BYTE_W-1:0]};
      wire signed [BYTE_W-1:0] s_hi = s_mag_s1[FUJ_TRIG_W-1:BYTE_W];
      wire signed [BYTE_W:0] s_lo = {1'b0, s_mag_s1[BYTE_W-1:0]};

      reg signed [HI_W-1:0] aic_hi_s2;
      reg signed [HI_W-1:0] bqs_hi_s2;
      reg signed [HI_W-1:0] aqc_hi_s2;
      reg signed [HI_W-1:0] bis_hi_s2;
      reg signed [LO_W-1:0] aic_lo_s2;
      reg signed [LO_W-1:0] bqs_lo_s2;
      reg signed [LO_W-1:0] aqc_lo_s2;
      reg signed [LO_W-1:0] bis_lo_s2;
      reg neg_ri_c_s2;  // negate ai c in rI
      reg neg_ri_s_s2;  // negate bq s in rI
      reg neg_rq_c_s2;
      reg neg_rq_s_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          aic_hi_s2   <= {HI_W{1'b0}};
          aic_lo_s2   <= {LO_W{1'b0}};
          bqs_hi_s2   <= {HI_W{1'b0}};
          bqs_lo_s2   <= {LO_W{1'b0}};
          aqc_hi_s2   <= {HI_W{1'b0}};
          aqc_lo_s2   <= {LO_W{1'b0}};
          bis_hi_s2   <= {HI_W{1'b0}};
          bis_lo_s2   <= {LO_W{1'b0}};
          neg_ri_c_s2 <= 1'b0;
          neg_ri_s_s2 <= 1'b0;
          neg_rq_c_s2 <= 1'b0;
          neg_rq_s_s2 <= 1'b0;
        end else if (adv) begin
          aic_hi_s2   <= a_i * c_hi;
          aic_lo_s2   <= a_i * c_lo;
          bqs_hi_s2   <= b_q * s_hi;
          bqs_lo_s2   <= b_q * s_lo;
          aqc_hi_s2   <= a_q * c_hi;
          aqc_lo_s2   <= a_q * c_lo;
          bis_hi_s2   <= b_i * s_hi;
          bis_lo_s2   <= b_i * s_lo;
          neg_ri_c_s2 <= c_neg_s1;
          neg_ri_s_s2 <= ~s_neg_s1;
          neg_rq_c_s2 <= c_neg_s1;
          neg_rq_s_s2 <= s_neg_s1;
        end
      end

      // STAGE 3, SIGNED SUMS
      // rI = ai c - bq s and rQ = aq c + bi s. A negated product enters the
      // tree inverted, and its two halves' +1 corrections join as a constant.
      wire [R_W-1:0] ri_c_hi = {aic_hi_s2, {BYTE_W{1'b0}}} ^ {R_W{neg_ri_c_s2}};
      wire [R_W-1:0] ri_c_lo = {{(R_W - LO_W) {aic_lo_s2[LO_W-1]}}, aic_lo_s2} ^ {R_W{neg_ri_c_s2}};
      wire [R_W-1:0] ri_s_hi = {bqs_hi_s2, {BYTE_W{1'b0}}} ^ {R_W{neg_ri_s_s2}};
      wire [R_W-1:0] ri_s_lo = {{(R_W - LO_W) {bqs_lo_s2[LO_W-1]}}, bqs_lo_s2} ^ {R_W{neg_ri_s_s2}};
      wire [R_W-1:0] ri_fix = {
        {(R_W - 3) {1'b0}}, neg_ri_c_s2 & neg_ri_s_s2, neg_ri_c_s2 ^ neg_ri_s_s2, 1'b0
      };
      wire [R_W-1:0] rq_c_hi = {aqc_hi_s2, {BYTE_W{1'b0}}} ^ {R_W{neg_rq_c_s2}};
      wire [R_W-1:0] rq_c_lo = {{(R_W - LO_W) {aqc_lo_s2[LO_W-1]}}, aqc_lo_s2} ^ {R_W{neg_rq_c_s2}};
      wire [R_W-1:0] rq_s_hi = {bis_hi_s2, {BYTE_W{1'b0}}} ^ {R_W{neg_rq_s_s2}};
      wire [R_W-1:0] rq_s_lo = {{(R_W - LO_W) {bis_lo_s2[LO_W-1]}}, bis_lo_s2} ^ {R_W{neg_rq_s_s2}};
      wire [R_W-1:0] rq_fix = {
        {(R_W - 3) {1'b0}}, neg_rq_c_s2 & neg_rq_s_s2, neg_rq_c_s2 ^ neg_rq_s_s2, 1'b0
      };

      reg [R_W-1:0] ri_s3;
      reg [R_W-1:0] rq_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ri_s3 <= {R_W{1'b0}};
          rq_s3 <= {R_W{1'b0}};
        end else if (adv) begin
          ri_s3 <= ri_c_hi + ri_c_lo + ri_s_hi + ri_s_lo + ri_fix;
          rq_s3 <= rq_c_hi + rq_c_lo + rq_s_hi + rq_s_lo + rq_fix;
        end
      end

      assign us_r_o[gs*2*R_W+:2*R_W] = {rq_s3, ri_s3};
    end
  endgenerate

endmodule
