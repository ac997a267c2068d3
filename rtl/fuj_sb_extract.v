// Sub-band extractor of one order pair, lower and upper sub-band interleaved.
module fuj_sb_extract #(
    // verilator lint_off UNUSEDPARAM
    // Both pairs are built alike, and PAIR only names the instance.
    parameter integer PAIR = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         adv,
    input  wire         xt_even_i,
    input  wire         xt_restart_i,
    input  wire         xt_load_i,
    input  wire [ 31:0] xt_load_phase_i,
    output wire [ 31:0] xt_phase_o,
    input  wire [ 63:0] xt_b1_i,
    input  wire [ 63:0] xt_b2_i,
    input  wire [ 63:0] xt_b3_i,
    input  wire [ 31:0] xt_freq_i,
    input  wire [255:0] xt_tap_l_i,
    input  wire [255:0] xt_tap_u_i,
    output wire [ 23:0] xt_ph_o,
    output wire [ 95:0] xt_y_o,
    output reg          xt_y_upper_o
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_rnd_sat.vh"

  localparam integer HI_W = FUJ_SW + 8;  // b times the upper byte of a magnitude
  localparam integer LO_W = FUJ_SW + 9;  // b times the lower byte
  localparam integer PRE_W = FUJ_SW + 1;  // symmetric pre-add
  localparam integer TAP_HI_W = PRE_W + 8;
  localparam integer TAP_LO_W = PRE_W + 9;
  localparam integer TAPS_HI_W = FUJ_XTAPS * TAP_HI_W;
  localparam integer TAPS_LO_W = FUJ_XTAPS * TAP_LO_W;
  localparam integer NGROUP = 2;
  localparam integer GROUP_TAPS = FUJ_XTAPS / NGROUP;
  localparam integer GROUP_HI_W = GROUP_TAPS * TAP_HI_W;
  localparam integer GROUP_LO_W = GROUP_TAPS * TAP_LO_W;
  localparam integer GROUP_W = PRE_W + FUJ_TAP_W + 3;  // eight exact products
  localparam integer SHIFT = 15;
  localparam integer HIST_L = 2 * FUJ_XTAPS - 2;  // samples kept besides the current beat
  localparam integer HIST_U = 2 * FUJ_XTAPS;  // one beat later, so the whole window
  localparam integer TAPS_W = FUJ_XTAPS * FUJ_TAP_W;

  // ARITHMETIC
  `include "fuj_split_mul.vh"

  // The FIR halves are one bit wider than the mixer's, from the pre-added sample.
  function [FUJ_RND_W-1:0] xt_ext_hi;
    input [TAP_HI_W-1:0] hi;
    begin
      xt_ext_hi = {{(FUJ_RND_W - TAP_HI_W - 8) {hi[TAP_HI_W-1]}}, hi, 8'd0};
    end
  endfunction

  function [FUJ_RND_W-1:0] xt_ext_lo;
    input [TAP_LO_W-1:0] lo;
    begin
      xt_ext_lo = {{(FUJ_RND_W - TAP_LO_W) {lo[TAP_LO_W-1]}}, lo};
    end
  endfunction

  // The sixteen partial products of a group of eight taps meet in one adder
  // tree, and the two group sums are added and rounded a stage later.
  function [GROUP_W-1:0] xt_group_sum;
    input [GROUP_HI_W-1:0] hi;
    input [GROUP_LO_W-1:0] lo;
    integer tap;
    reg [FUJ_RND_W-1:0] sum;
    begin
      sum = {FUJ_RND_W{1'b0}};
      for (tap = 0; tap < GROUP_TAPS; tap = tap + 1) begin
        sum = sum + xt_ext_hi(hi[tap*TAP_HI_W+:TAP_HI_W]) + xt_ext_lo(lo[tap*TAP_LO_W+:TAP_LO_W]);
      end
      xt_group_sum = sum[GROUP_W-1:0];
    end
  endfunction

  function [FUJ_SW-1:0] xt_fir_out;
    input [NGROUP*GROUP_W-1:0] group;
    integer index;
    reg [FUJ_RND_W-1:0] sum;
    begin
      sum = {FUJ_RND_W{1'b0}};
      for (index = 0; index < NGROUP; index = index + 1) begin
        sum = sum + {{(FUJ_RND_W - GROUP_W) {group[index*GROUP_W+GROUP_W-1]}},
                     group[index*GROUP_W+:GROUP_W]};
      end
      xt_fir_out = fuj_rnd_sat(sum, SHIFT);
    end
  endfunction

  // NCO
  wire [2*FUJ_TRIG_W-1:0] xt_s_mag;
  wire [2*FUJ_TRIG_W-1:0] xt_c_mag;
  wire [             1:0] xt_s_neg;
  wire [             1:0] xt_c_neg;

  fuj_nco u_nco (
      .clk            (clk),
      .rst_n          (rst_n),
      .adv            (adv),
      .nc_restart_i   (xt_restart_i),
      .nc_load_i      (xt_load_i),
      .nc_load_phase_i(xt_load_phase_i),
      .nc_freq_i      (xt_freq_i),
      .nc_phase_o     (xt_phase_o),
      .nc_k_o         (xt_ph_o),
      .nc_s_mag_o     (xt_s_mag),
      .nc_s_neg_o     (xt_s_neg),
      .nc_c_mag_o     (xt_c_mag),
      .nc_c_neg_o     (xt_c_neg)
  );

  // SHARED PIPELINE CONTROL
  // The table output is registered ahead of the first multiply stage,
  // because table and multiplier together do not fit one cycle.
  reg [2*FUJ_TRIG_W-1:0] xt_s_mag_s1;
  reg [2*FUJ_TRIG_W-1:0] xt_c_mag_s1;
  reg [             1:0] xt_s_neg_s1;
  reg [             1:0] xt_c_neg_s1;
  reg [             1:0] xt_s_neg_s2;
  reg [             1:0] xt_c_neg_s2;
  reg                    xt_even_s1;
  reg                    xt_even_s2;
  reg                    xt_even_s3;
  reg                    xt_upper_s4;
  reg                    xt_upper_s5;
  reg                    xt_upper_s6;
  reg [      TAPS_W-1:0] xt_tap_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xt_s_mag_s1  <= {(2 * FUJ_TRIG_W) {1'b0}};
      xt_c_mag_s1  <= {(2 * FUJ_TRIG_W) {1'b0}};
      xt_s_neg_s1  <= 2'b00;
      xt_c_neg_s1  <= 2'b00;
      xt_s_neg_s2  <= 2'b00;
      xt_c_neg_s2  <= 2'b00;
      xt_even_s1   <= 1'b0;
      xt_even_s2   <= 1'b0;
      xt_even_s3   <= 1'b0;
      xt_upper_s4  <= 1'b0;
      xt_upper_s5  <= 1'b0;
      xt_upper_s6  <= 1'b0;
      xt_y_upper_o <= 1'b0;
      xt_tap_s4    <= {TAPS_W{1'b0}};
    end else if (adv) begin
      xt_s_mag_s1  <= xt_s_mag;
      xt_c_mag_s1  <= xt_c_mag;
      xt_s_neg_s1  <= xt_s_neg;
      xt_c_neg_s1  <= xt_c_neg;
      xt_s_neg_s2  <= xt_s_neg_s1;
      xt_c_neg_s2  <= xt_c_neg_s1;
      xt_even_s1   <= xt_even_i;
      xt_even_s2   <= xt_even_s1;
      xt_even_s3   <= xt_even_s2;
      xt_upper_s4  <= xt_even_s3;
      xt_upper_s5  <= xt_upper_s4;
      xt_upper_s6  <= xt_upper_s5;
      xt_y_upper_o <= xt_upper_s6;
      xt_tap_s4    <= xt_even_s3 ? xt_tap_u_i : xt_tap_l_i;
    end
  end

  // PER BASIS TERM
  wire [FUJ_NORD*FUJ_BEAT_W-1:0] xt_b;

  assign xt_b = {xt_b3_i, xt_b2_i, xt_b1_i};

  genvar term;
  genvar smp;
  genvar comp;
  generate
    for (term = 0; term < FUJ_NORD; term = term + 1) begin : g_term
      reg [FUJ_BEAT_W-1:0] mx_b_s1;
      reg [8*HI_W-1:0] mx_hi_s2;  // bI c, bQ s, bQ c, bI s of sample 0, then sample 1
      reg [8*LO_W-1:0] mx_lo_s2;
      reg [FUJ_BEAT_W-1:0] mx_vl_s3;  // lower sub-band, beat format
      reg [FUJ_BEAT_W-1:0] mx_vu_s3;  // upper sub-band
      wire [8*HI_W-1:0] mx_hi;
      wire [8*LO_W-1:0] mx_lo;
      wire [FUJ_BEAT_W-1:0] mx_vl;
      wire [FUJ_BEAT_W-1:0] mx_vu;

      // MIXER
      for (smp = 0; smp < 2; smp = smp + 1) begin : g_mix
        wire [    FUJ_SW-1:0] mx_bi;
        wire [    FUJ_SW-1:0] mx_bq;
        wire [FUJ_TRIG_W-1:0] mx_s;
        wire [FUJ_TRIG_W-1:0] mx_c;
        wire                  mx_sn;
        wire                  mx_cn;
        wire [ FUJ_RND_W-1:0] mx_ic_hi;
        wire [ FUJ_RND_W-1:0] mx_ic_lo;
        wire [ FUJ_RND_W-1:0] mx_qc_hi;
        wire [ FUJ_RND_W-1:0] mx_qc_lo;
        wire [ FUJ_RND_W-1:0] mx_qs_hi_p;
        wire [ FUJ_RND_W-1:0] mx_qs_lo_p;
        wire [ FUJ_RND_W-1:0] mx_qs_hi_n;
        wire [ FUJ_RND_W-1:0] mx_qs_lo_n;
        wire [ FUJ_RND_W-1:0] mx_is_hi_p;
        wire [ FUJ_RND_W-1:0] mx_is_lo_p;
        wire [ FUJ_RND_W-1:0] mx_is_hi_n;
        wire [ FUJ_RND_W-1:0] mx_is_lo_n;
        wire [ FUJ_RND_W-1:0] mx_cor_pp;
        wire [ FUJ_RND_W-1:0] mx_cor_pn;

        assign mx_bi = mx_b_s1[smp*FUJ_CPLX_W+:FUJ_SW];
        assign mx_bq = mx_b_s1[smp*FUJ_CPLX_W+FUJ_SW+:FUJ_SW];
        assign mx_s = xt_s_mag_s1[smp*FUJ_TRIG_W+:FUJ_TRIG_W];
        assign mx_c = xt_c_mag_s1[smp*FUJ_TRIG_W+:FUJ_TRIG_W];

        assign mx_hi[(4*smp+0)*HI_W+:HI_W] = fuj_mul_hi(mx_bi, mx_c[FUJ_TRIG_W-1:8]);
        assign mx_lo[(4*smp+0)*LO_W+:LO_W] = fuj_mul_lo(mx_bi, mx_c[7:0]);
        assign mx_hi[(4*smp+1)*HI_W+:HI_W] = fuj_mul_hi(mx_bq, mx_s[FUJ_TRIG_W-1:8]);
        assign mx_lo[(4*smp+1)*LO_W+:LO_W] = fuj_mul_lo(mx_bq, mx_s[7:0]);
        assign mx_hi[(4*smp+2)*HI_W+:HI_W] = fuj_mul_hi(mx_bq, mx_c[FUJ_TRIG_W-1:8]);
        assign mx_lo[(4*smp+2)*LO_W+:LO_W] = fuj_mul_lo(mx_bq, mx_c[7:0]);
        assign mx_hi[(4*smp+3)*HI_W+:HI_W] = fuj_mul_hi(mx_bi, mx_s[FUJ_TRIG_W-1:8]);
        assign mx_lo[(4*smp+3)*LO_W+:LO_W] = fuj_mul_lo(mx_bi, mx_s[7:0]);

        // Table signs join after the first stage
        assign mx_sn = xt_s_neg_s2[smp];
        assign mx_cn = xt_c_neg_s2[smp];
        assign mx_ic_hi = fuj_half_hi(mx_hi_s2[(4*smp+0)*HI_W+:HI_W], mx_cn);
        assign mx_ic_lo = fuj_half_lo(mx_lo_s2[(4*smp+0)*LO_W+:LO_W], mx_cn);
        assign mx_qs_hi_p = fuj_half_hi(mx_hi_s2[(4*smp+1)*HI_W+:HI_W], mx_sn);
        assign mx_qs_lo_p = fuj_half_lo(mx_lo_s2[(4*smp+1)*LO_W+:LO_W], mx_sn);
        assign mx_qs_hi_n = fuj_half_hi(mx_hi_s2[(4*smp+1)*HI_W+:HI_W], ~mx_sn);
        assign mx_qs_lo_n = fuj_half_lo(mx_lo_s2[(4*smp+1)*LO_W+:LO_W], ~mx_sn);
        assign mx_qc_hi = fuj_half_hi(mx_hi_s2[(4*smp+2)*HI_W+:HI_W], mx_cn);
        assign mx_qc_lo = fuj_half_lo(mx_lo_s2[(4*smp+2)*LO_W+:LO_W], mx_cn);
        assign mx_is_hi_p = fuj_half_hi(mx_hi_s2[(4*smp+3)*HI_W+:HI_W], mx_sn);
        assign mx_is_lo_p = fuj_half_lo(mx_lo_s2[(4*smp+3)*LO_W+:LO_W], mx_sn);
        assign mx_is_hi_n = fuj_half_hi(mx_hi_s2[(4*smp+3)*HI_W+:HI_W], ~mx_sn);
        assign mx_is_lo_n = fuj_half_lo(mx_lo_s2[(4*smp+3)*LO_W+:LO_W], ~mx_sn);

        // 2 per negated product
        assign mx_cor_pp = {{(FUJ_RND_W - 3) {1'b0}}, mx_cn & mx_sn, mx_cn ^ mx_sn, 1'b0};
        assign mx_cor_pn = {{(FUJ_RND_W - 3) {1'b0}}, mx_cn & ~mx_sn, mx_cn ^ ~mx_sn, 1'b0};

        // U = b e^(-j phi), L = b e^(+j phi), each one carry-save sum
        assign mx_vu[smp*FUJ_CPLX_W+:FUJ_SW] = fuj_rnd_sat(
            mx_ic_hi + mx_ic_lo + mx_qs_hi_p + mx_qs_lo_p + mx_cor_pp, SHIFT
        );
        assign mx_vu[smp*FUJ_CPLX_W+FUJ_SW+:FUJ_SW] = fuj_rnd_sat(
            mx_qc_hi + mx_qc_lo + mx_is_hi_n + mx_is_lo_n + mx_cor_pn, SHIFT
        );
        assign mx_vl[smp*FUJ_CPLX_W+:FUJ_SW] = fuj_rnd_sat(
            mx_ic_hi + mx_ic_lo + mx_qs_hi_n + mx_qs_lo_n + mx_cor_pn, SHIFT
        );
        assign mx_vl[smp*FUJ_CPLX_W+FUJ_SW+:FUJ_SW] = fuj_rnd_sat(
            mx_qc_hi + mx_qc_lo + mx_is_hi_p + mx_is_lo_p + mx_cor_pp, SHIFT
        );
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mx_b_s1  <= {FUJ_BEAT_W{1'b0}};
          mx_hi_s2 <= {(8 * HI_W) {1'b0}};
          mx_lo_s2 <= {(8 * LO_W) {1'b0}};
          mx_vl_s3 <= {FUJ_BEAT_W{1'b0}};
          mx_vu_s3 <= {FUJ_BEAT_W{1'b0}};
        end else if (adv) begin
          mx_b_s1  <= xt_b[term*FUJ_BEAT_W+:FUJ_BEAT_W];
          mx_hi_s2 <= mx_hi;
          mx_lo_s2 <= mx_lo;
          mx_vl_s3 <= mx_vl;
          mx_vu_s3 <= mx_vu;
        end
      end

      // DECIMATING FIR, ONE ENGINE FOR L AND U
      // L is filtered in the cycle its odd beat leaves the mixer, U one cycle
      // later from a history line that is one beat longer.
      for (comp = 0; comp < 2; comp = comp + 1) begin : g_fir
        reg  [  HIST_L*FUJ_SW-1:0] fir_hist_l;  // newest sample in the low bits
        reg  [  HIST_U*FUJ_SW-1:0] fir_hist_u;
        reg  [FUJ_XTAPS*PRE_W-1:0] fir_pre_s4;
        reg  [      TAPS_HI_W-1:0] fir_hi_s5;
        reg  [      TAPS_LO_W-1:0] fir_lo_s5;
        reg  [ NGROUP*GROUP_W-1:0] fir_group_s6;
        reg  [         FUJ_SW-1:0] fir_y_s7;
        wire [  HIST_U*FUJ_SW-1:0] fir_win_l;
        wire [  HIST_U*FUJ_SW-1:0] fir_win;
        wire [FUJ_XTAPS*PRE_W-1:0] fir_pre;
        wire [      TAPS_HI_W-1:0] fir_hi;
        wire [      TAPS_LO_W-1:0] fir_lo;
        wire [         FUJ_SW-1:0] fir_v0_l;
        wire [         FUJ_SW-1:0] fir_v1_l;
        wire [         FUJ_SW-1:0] fir_v0_u;
        wire [         FUJ_SW-1:0] fir_v1_u;
        wire [ NGROUP*GROUP_W-1:0] fir_group;
        genvar tap;
        genvar grp;

        assign fir_v0_l  = mx_vl_s3[comp*FUJ_SW+:FUJ_SW];
        assign fir_v1_l  = mx_vl_s3[FUJ_CPLX_W+comp*FUJ_SW+:FUJ_SW];
        assign fir_v0_u  = mx_vu_s3[comp*FUJ_SW+:FUJ_SW];
        assign fir_v1_u  = mx_vu_s3[FUJ_CPLX_W+comp*FUJ_SW+:FUJ_SW];
        assign fir_win_l = {fir_hist_l, fir_v0_l, fir_v1_l};
        assign fir_win   = xt_even_s3 ? fir_hist_u : fir_win_l;

        for (tap = 0; tap < FUJ_XTAPS; tap = tap + 1) begin : g_tap
          wire [   FUJ_SW-1:0] fir_near;
          wire [   FUJ_SW-1:0] fir_far;
          wire [FUJ_TAP_W-1:0] fir_h;
          wire [    PRE_W-1:0] fir_d;

          // Pre-add of the symmetric pair
          assign fir_near = fir_win[tap*FUJ_SW+:FUJ_SW];
          assign fir_far = fir_win[(2*FUJ_XTAPS-1-tap)*FUJ_SW+:FUJ_SW];
          assign fir_pre[tap*PRE_W+:PRE_W] = {fir_near[FUJ_SW-1], fir_near}
              + {fir_far[FUJ_SW-1], fir_far};

          // Partial products
          assign fir_h = xt_tap_s4[tap*FUJ_TAP_W+:FUJ_TAP_W];
          assign fir_d = fir_pre_s4[tap*PRE_W+:PRE_W];
          assign fir_hi[tap*TAP_HI_W+:TAP_HI_W] = $signed(fir_d) * $signed(fir_h[FUJ_TAP_W-1:8]);
          assign fir_lo[tap*TAP_LO_W+:TAP_LO_W] = $signed(fir_d) * $signed({1'b0, fir_h[7:0]});
        end

        // Group sums
        for (grp = 0; grp < NGROUP; grp = grp + 1) begin : g_group
          assign fir_group[grp*GROUP_W+:GROUP_W] = xt_group_sum(
              fir_hi_s5[grp*GROUP_HI_W+:GROUP_HI_W], fir_lo_s5[grp*GROUP_LO_W+:GROUP_LO_W]
          );
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fir_hist_l <= {(HIST_L * FUJ_SW) {1'b0}};
            fir_hist_u <= {(HIST_U * FUJ_SW) {1'b0}};
            fir_pre_s4 <= {(FUJ_XTAPS * PRE_W) {1'b0}};
            fir_hi_s5 <= {TAPS_HI_W{1'b0}};
            fir_lo_s5 <= {TAPS_LO_W{1'b0}};
            fir_group_s6 <= {(NGROUP * GROUP_W) {1'b0}};
            fir_y_s7 <= {FUJ_SW{1'b0}};
          end else if (adv) begin
            fir_hist_l <= {fir_hist_l[(HIST_L-2)*FUJ_SW-1:0], fir_v0_l, fir_v1_l};
            fir_hist_u <= {fir_hist_u[(HIST_U-2)*FUJ_SW-1:0], fir_v0_u, fir_v1_u};
            fir_pre_s4 <= fir_pre;
            fir_hi_s5 <= fir_hi;
            fir_lo_s5 <= fir_lo;
            fir_group_s6 <= fir_group;
            fir_y_s7 <= xt_fir_out(fir_group_s6);
          end
        end

        assign xt_y_o[term*FUJ_CPLX_W+comp*FUJ_SW+:FUJ_SW] = fir_y_s7;
      end
    end
  endgenerate
endmodule
