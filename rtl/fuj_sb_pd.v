// Memory-polynomial predistorter of one sub-band pair, lower and upper interleaved.
module fuj_sb_pd (
    clk,
    rst_n,
    adv,
    pd_y_i,
    pd_upper_i,
    pd_sel_i,
    pd_bank0_i,
    pd_bank1_i,
    pd_bypass_i,
    pd_z_o,
    pd_upper_o
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_rnd_sat.vh"

  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;  // {y3, y2, y1}
  localparam integer PAIR_BANK_W = 2 * FUJ_BANK_W;  // {upper, lower}
  localparam integer HIST_DEPTH = 2 * (FUJ_NMEM - 1);  // interleaved L/U history
  localparam integer BYTE_W = 8;
  localparam integer HALF_W = FUJ_CW + BYTE_W + 1;  // coefficient times one byte of y
  localparam integer PROD_W = FUJ_CW + FUJ_SW;
  localparam integer GROUP_COEF = 3;
  localparam integer NGROUP = FUJ_NCOEF / GROUP_COEF;
  localparam integer GROUP_W = PROD_W + 2;  // six products
  localparam integer SUM_W = GROUP_W + 2;  // 24 products and the rounding half
  localparam integer FRAC = 14;  // Q2.14 coefficients
  localparam integer NHALF = 8;  // half products per coefficient

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire [YW-1:0] pd_y_i;
  input wire pd_upper_i;
  input wire [1:0] pd_sel_i;  // {upper, lower} bank select of this sample
  input wire [PAIR_BANK_W-1:0] pd_bank0_i;
  input wire [PAIR_BANK_W-1:0] pd_bank1_i;
  input wire pd_bypass_i;
  output reg [FUJ_CPLX_W-1:0] pd_z_o;
  output reg pd_upper_o;

  // INPUT HISTORY
  // Lower and upper samples alternate every cycle, so sample m-d of the
  // sub-band at the input sits at history position 2d-1 for either of them.
  reg [HIST_DEPTH*YW-1:0] pd_hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_hist_q <= {(HIST_DEPTH * YW) {1'b0}};
    end else if (adv) begin
      pd_hist_q <= {pd_hist_q[(HIST_DEPTH-1)*YW-1:0], pd_y_i};
    end
  end

  wire [YW-1:0] pd_tap_y[0:FUJ_NMEM-1];
  assign pd_tap_y[0] = pd_y_i;
  assign pd_tap_y[1] = pd_hist_q[1*YW+:YW];
  assign pd_tap_y[2] = pd_hist_q[3*YW+:YW];
  assign pd_tap_y[3] = pd_hist_q[5*YW+:YW];

  // COEFFICIENT SELECT
  wire [FUJ_BANK_W-1:0] pd_coef_l = pd_sel_i[0] ? pd_bank1_i[FUJ_BANK_W-1:0] :
                                                  pd_bank0_i[FUJ_BANK_W-1:0];
  wire [FUJ_BANK_W-1:0] pd_coef_u = pd_sel_i[1] ? pd_bank1_i[PAIR_BANK_W-1:FUJ_BANK_W] :
                                                  pd_bank0_i[PAIR_BANK_W-1:FUJ_BANK_W];
  wire [FUJ_BANK_W-1:0] pd_coef = pd_upper_i ? pd_coef_u : pd_coef_l;

  // BANK SHIFT
  // E travels with its sample down to the rounding and the final shift.
  reg [FUJ_EXP_W-1:0] pd_exp_s1;
  reg [FUJ_EXP_W-1:0] pd_exp_s2;
  reg [FUJ_EXP_W-1:0] pd_exp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_exp_s1 <= {FUJ_EXP_W{1'b0}};
      pd_exp_s2 <= {FUJ_EXP_W{1'b0}};
      pd_exp_s3 <= {FUJ_EXP_W{1'b0}};
    end else if (adv) begin
      pd_exp_s1 <= pd_coef[FUJ_BANK_EXP+:FUJ_EXP_W];
      pd_exp_s2 <= pd_exp_s1;
      pd_exp_s3 <= pd_exp_s2;
    end
  end

  // STAGE 1, HALF PRODUCTS
  // Each product is split on the byte boundary of y: {ii, qq, iq, qi} times {high, low}.
  wire [FUJ_NCOEF*NHALF*HALF_W-1:0] pd_half_s1;

  genvar gi;
  generate
    for (gi = 0; gi < FUJ_NCOEF; gi = gi + 1) begin : g_coef
      localparam integer K = gi / FUJ_NMEM;
      localparam integer D = gi % FUJ_NMEM;

      wire [FUJ_CPLX_W-1:0] y_c = pd_tap_y[D][K*FUJ_CPLX_W+:FUJ_CPLX_W];
      wire [FUJ_COEF_W-1:0] c_c = pd_coef[gi*FUJ_COEF_W+:FUJ_COEF_W];
      wire signed [FUJ_CW-1:0] c_i = c_c[FUJ_CW-1:0];
      wire signed [FUJ_CW-1:0] c_q = c_c[FUJ_COEF_W-1:FUJ_CW];
      wire signed [BYTE_W-1:0] yi_hi = y_c[FUJ_SW-1:BYTE_W];
      wire signed [BYTE_W:0] yi_lo = {1'b0, y_c[BYTE_W-1:0]};
      wire signed [BYTE_W-1:0] yq_hi = y_c[FUJ_CPLX_W-1:FUJ_SW+BYTE_W];
      wire signed [BYTE_W:0] yq_lo = {1'b0, y_c[FUJ_SW+BYTE_W-1:FUJ_SW]};

      reg signed [HALF_W-1:0] ii_hi_s1;
      reg signed [HALF_W-1:0] ii_lo_s1;
      reg signed [HALF_W-1:0] qq_hi_s1;
      reg signed [HALF_W-1:0] qq_lo_s1;
      reg signed [HALF_W-1:0] iq_hi_s1;
      reg signed [HALF_W-1:0] iq_lo_s1;
      reg signed [HALF_W-1:0] qi_hi_s1;
      reg signed [HALF_W-1:0] qi_lo_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ii_hi_s1 <= {HALF_W{1'b0}};
          ii_lo_s1 <= {HALF_W{1'b0}};
          qq_hi_s1 <= {HALF_W{1'b0}};
          qq_lo_s1 <= {HALF_W{1'b0}};
          iq_hi_s1 <= {HALF_W{1'b0}};
          iq_lo_s1 <= {HALF_W{1'b0}};
          qi_hi_s1 <= {HALF_W{1'b0}};
          qi_lo_s1 <= {HALF_W{1'b0}};
        end else if (adv) begin
          ii_hi_s1 <= c_i * yi_hi;
          ii_lo_s1 <= c_i * yi_lo;
          qq_hi_s1 <= c_q * yq_hi;
          qq_lo_s1 <= c_q * yq_lo;
          iq_hi_s1 <= c_i * yq_hi;
          iq_lo_s1 <= c_i * yq_lo;
          qi_hi_s1 <= c_q * yi_hi;
          qi_lo_s1 <= c_q * yi_lo;
        end
      end

      assign pd_half_s1[gi*NHALF*HALF_W+:NHALF*HALF_W] = {
        qi_lo_s1, qi_hi_s1, iq_lo_s1, iq_hi_s1, qq_lo_s1, qq_hi_s1, ii_lo_s1, ii_hi_s1
      };
    end
  endgenerate

  // STAGE 2, GROUP SUMS
  // PI = sum(ci yi - cq yq) and PQ = sum(ci yq + cq yi), three coefficients a group.
  wire [NGROUP*GROUP_W-1:0] pd_group_i_s2;
  wire [NGROUP*GROUP_W-1:0] pd_group_q_s2;

  genvar gg;
  genvar gh;
  generate
    for (gg = 0; gg < NGROUP; gg = gg + 1) begin : g_group
      wire [GROUP_W-1:0] hi[0:GROUP_COEF*NHALF-1];
      wire [GROUP_W-1:0] lo[0:GROUP_COEF*NHALF-1];
      reg [GROUP_W-1:0] sum_i_s2;
      reg [GROUP_W-1:0] sum_q_s2;

      for (gh = 0; gh < GROUP_COEF * NHALF; gh = gh + 1) begin : g_half
        wire [HALF_W-1:0] half = pd_half_s1[(gg*GROUP_COEF*NHALF+gh)*HALF_W+:HALF_W];
        assign hi[gh] = {{(GROUP_W - HALF_W - BYTE_W) {half[HALF_W-1]}}, half, {BYTE_W{1'b0}}};
        assign lo[gh] = {{(GROUP_W - HALF_W) {half[HALF_W-1]}}, half};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_i_s2 <= {GROUP_W{1'b0}};
          sum_q_s2 <= {GROUP_W{1'b0}};
        end else if (adv) begin
          sum_i_s2 <= hi[0] + lo[1] - hi[2] - lo[3]
                    + hi[8] + lo[9] - hi[10] - lo[11]
                    + hi[16] + lo[17] - hi[18] - lo[19];
          sum_q_s2 <= hi[4] + lo[5] + hi[6] + lo[7]
                    + hi[12] + lo[13] + hi[14] + lo[15]
                    + hi[20] + lo[21] + hi[22] + lo[23];
        end
      end

      assign pd_group_i_s2[gg*GROUP_W+:GROUP_W] = sum_i_s2;
      assign pd_group_q_s2[gg*GROUP_W+:GROUP_W] = sum_q_s2;
    end
  endgenerate

  // STAGE 3, TOTAL WITH ROUNDING
  wire [SUM_W-1:0] pd_gi[0:NGROUP-1];
  wire [SUM_W-1:0] pd_gq[0:NGROUP-1];
  wire [SUM_W-1:0] pd_half_lsb = {{(SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}} << pd_exp_s2;

  generate
    for (gg = 0; gg < NGROUP; gg = gg + 1) begin : g_ext
      wire [GROUP_W-1:0] gi_c = pd_group_i_s2[gg*GROUP_W+:GROUP_W];
      wire [GROUP_W-1:0] gq_c = pd_group_q_s2[gg*GROUP_W+:GROUP_W];
      assign pd_gi[gg] = {{(SUM_W - GROUP_W) {gi_c[GROUP_W-1]}}, gi_c};
      assign pd_gq[gg] = {{(SUM_W - GROUP_W) {gq_c[GROUP_W-1]}}, gq_c};
    end
  endgenerate

  localparam integer RND_W = SUM_W - FRAC;

  wire [SUM_W-1:0] pd_total_i = pd_gi[0] + pd_gi[1] + pd_gi[2] + pd_gi[3] + pd_half_lsb;
  wire [SUM_W-1:0] pd_total_q = pd_gq[0] + pd_gq[1] + pd_gq[2] + pd_gq[3] + pd_half_lsb;
  wire [2*FRAC-1:0] pd_frac_unused = {pd_total_q[FRAC-1:0], pd_total_i[FRAC-1:0]};
  reg [RND_W-1:0] pd_rnd_i_s3;
  reg [RND_W-1:0] pd_rnd_q_s3;
  reg [2:0] pd_upper_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_rnd_i_s3 <= {RND_W{1'b0}};
      pd_rnd_q_s3 <= {RND_W{1'b0}};
    end else if (adv) begin
      pd_rnd_i_s3 <= pd_total_i[SUM_W-1:FRAC];
      pd_rnd_q_s3 <= pd_total_q[SUM_W-1:FRAC];
    end
  end

  // STAGE 4, SHIFT AND SATURATE
  // The half was added at bit 13 + E, so the remaining floor by 2^E completes rnd(P, 14 + E).
  wire signed [RND_W-1:0] pd_shr_i = $signed(pd_rnd_i_s3) >>> pd_exp_s3;
  wire signed [RND_W-1:0] pd_shr_q = $signed(pd_rnd_q_s3) >>> pd_exp_s3;
  wire [FUJ_SW-1:0] pd_sat_i = fuj_sat({{(FUJ_RND_W - RND_W) {pd_shr_i[RND_W-1]}}, pd_shr_i});
  wire [FUJ_SW-1:0] pd_sat_q = fuj_sat({{(FUJ_RND_W - RND_W) {pd_shr_q[RND_W-1]}}, pd_shr_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_z_o <= {FUJ_CPLX_W{1'b0}};
    end else if (adv) begin
      pd_z_o <= pd_bypass_i ? {FUJ_CPLX_W{1'b0}} : {pd_sat_q, pd_sat_i};
    end
  end

  // SUB-BAND TAG
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_upper_q <= 3'b000;
      pd_upper_o <= 1'b0;
    end else if (adv) begin
      pd_upper_q <= {pd_upper_q[1:0], pd_upper_i};
      pd_upper_o <= pd_upper_q[2];
    end
  end

endmodule
