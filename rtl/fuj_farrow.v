// Fractional-delay stage between the replay stream and the correlation accumulator.
module fuj_farrow #(
    parameter integer FARROW_EN = 1
) (
    clk,
    rst_n,
    slot_clear,
    fa_mu_i,
    fa_valid_i,
    fa_ready_o,
    fa_phi_i,
    fa_err_i,
    fa_last_i,
    fa_valid_o,
    fa_ready_i,
    fa_phi_o,
    fa_err_o,
    fa_last_o
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_rnd_sat.vh"

  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;
  localparam integer NTAP = 4;
  localparam integer BYTE_W = 8;
  localparam integer HI_W = FUJ_SW + BYTE_W;
  localparam integer LO_W = FUJ_SW + BYTE_W + 1;
  localparam integer PAIR_W = 2 * FUJ_SW + 2;  // sum of two products
  localparam integer SUM_W = 2 * FUJ_SW + 3;
  localparam integer FRAC = 14;
  localparam integer RND_W = SUM_W - FRAC;
  localparam integer NSTAGE = 5;

  input wire clk;
  input wire rst_n;
  input wire slot_clear;
  input wire [2:0] fa_mu_i;
  input wire fa_valid_i;
  output wire fa_ready_o;
  input wire [YW-1:0] fa_phi_i;
  input wire [FUJ_CPLX_W-1:0] fa_err_i;
  input wire fa_last_i;
  output wire fa_valid_o;
  input wire fa_ready_i;
  output wire [YW-1:0] fa_phi_o;
  output reg [FUJ_CPLX_W-1:0] fa_err_o;
  output wire fa_last_o;

  // PIPELINE CONTROL
  // Every stage moves together, and the stage stalls only while its output is
  // held. Bubbles are not squeezed out, which costs nothing because the
  // accumulator takes at most one sample every six cycles.
  reg [NSTAGE-1:0] fa_valid_q;  // stage s at bit s - 1
  reg fa_live_q;  // out of reset, so the input may be taken
  wire fa_adv = ~fa_valid_q[NSTAGE-1] | fa_ready_i;
  wire fa_take = fa_valid_i & fa_ready_o;

  assign fa_ready_o = fa_adv & fa_live_q & ~slot_clear;
  assign fa_valid_o = fa_valid_q[NSTAGE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fa_valid_q <= {NSTAGE{1'b0}};
      fa_live_q  <= 1'b0;
    end else begin
      fa_live_q <= 1'b1;
      if (slot_clear) fa_valid_q <= {NSTAGE{1'b0}};
      else if (fa_adv) fa_valid_q <= {fa_valid_q[NSTAGE-2:0], fa_take};
    end
  end

  // SIDE DATA
  reg [NSTAGE*YW-1:0] fa_phi_q;
  reg [NSTAGE-1:0] fa_last_q;

  always @(posedge clk) begin
    if (fa_adv) begin
      fa_phi_q  <= {fa_phi_q[(NSTAGE-1)*YW-1:0], fa_phi_i};
      fa_last_q <= {fa_last_q[NSTAGE-2:0], fa_last_i};
    end
  end

  assign fa_phi_o  = fa_phi_q[(NSTAGE-1)*YW+:YW];
  assign fa_last_o = fa_last_q[NSTAGE-1];

  // ERROR HISTORY
  // The input of sample j is o[j + di + 2], and the three inputs before it
  // complete the taps o[j + di - 1] to o[j + di + 2].
  reg [3*FUJ_CPLX_W-1:0] fa_hist_q;  // newest at the bottom
  reg [NTAP*FUJ_CPLX_W-1:0] fa_tap_s1;  // o[j + di - 1 + i] at bits i

  always @(posedge clk) begin
    if (fa_take) fa_hist_q <= {fa_hist_q[2*FUJ_CPLX_W-1:0], fa_err_i};
    if (fa_adv)
      fa_tap_s1 <= {
        fa_err_i,
        fa_hist_q[0+:FUJ_CPLX_W],
        fa_hist_q[FUJ_CPLX_W+:FUJ_CPLX_W],
        fa_hist_q[2*FUJ_CPLX_W+:FUJ_CPLX_W]
      };
  end

  generate
    if (FARROW_EN != 0) begin : g_farrow
      // COEFFICIENTS
      wire [NTAP*FUJ_SW-1:0] fr_coef;
      reg  [NTAP*FUJ_SW-1:0] fa_coef_q;

      fuj_farrow_rom u_rom (
          .fr_mu_i  (fa_mu_i),
          .fr_coef_o(fr_coef)
      );

      always @(posedge clk) begin
        fa_coef_q <= fr_coef;
      end

      genvar gc;
      for (gc = 0; gc < 2; gc = gc + 1) begin : g_part
        // STAGE 2, HALF PRODUCTS
        genvar gt;
        for (gt = 0; gt < NTAP; gt = gt + 1) begin : g_tap
          wire [FUJ_SW-1:0] sample = fa_tap_s1[gt*FUJ_CPLX_W+gc*FUJ_SW+:FUJ_SW];
          wire signed [FUJ_SW-1:0] coef = fa_coef_q[gt*FUJ_SW+:FUJ_SW];
          wire signed [BYTE_W-1:0] s_hi = sample[FUJ_SW-1:BYTE_W];
          wire signed [BYTE_W:0] s_lo = {1'b0, sample[BYTE_W-1:0]};
          reg signed [HI_W-1:0] hi_s2;
          reg signed [LO_W-1:0] lo_s2;

          always @(posedge clk) begin
            if (fa_adv) begin
              hi_s2 <= coef * s_hi;
              lo_s2 <= coef * s_lo;
            end
          end

          wire signed [PAIR_W-1:0] ext_hi = {
            {(PAIR_W - HI_W - BYTE_W) {hi_s2[HI_W-1]}}, hi_s2, {BYTE_W{1'b0}}
          };
          wire signed [PAIR_W-1:0] ext_lo = {{(PAIR_W - LO_W) {lo_s2[LO_W-1]}}, lo_s2};
        end

        // STAGE 3, TAP PAIRS
        reg signed [PAIR_W-1:0] low_pair_s3;
        reg signed [PAIR_W-1:0] high_pair_s3;

        always @(posedge clk) begin
          if (fa_adv) begin
            low_pair_s3  <= g_tap[0].ext_hi + g_tap[0].ext_lo + g_tap[1].ext_hi + g_tap[1].ext_lo;
            high_pair_s3 <= g_tap[2].ext_hi + g_tap[2].ext_lo + g_tap[3].ext_hi + g_tap[3].ext_lo;
          end
        end

        // STAGE 4, ROUNDED SUM
        wire [FUJ_RND_W-1:0] low_ext = {
          {(FUJ_RND_W - PAIR_W) {low_pair_s3[PAIR_W-1]}}, low_pair_s3
        };
        wire [FUJ_RND_W-1:0] high_ext = {
          {(FUJ_RND_W - PAIR_W) {high_pair_s3[PAIR_W-1]}}, high_pair_s3
        };
        // verilator lint_off UNUSEDSIGNAL
        wire [FUJ_RND_W-1:0] rnd = fuj_rnd(low_ext + high_ext, FRAC);
        // verilator lint_on UNUSEDSIGNAL
        reg [RND_W-1:0] rnd_s4;

        always @(posedge clk) begin
          if (fa_adv) rnd_s4 <= rnd[RND_W-1:0];
        end

        // STAGE 5, SATURATE
        always @(posedge clk) begin
          if (fa_adv)
            fa_err_o[gc*FUJ_SW+:FUJ_SW] <= fuj_sat(
                {{(FUJ_RND_W - RND_W) {rnd_s4[RND_W-1]}}, rnd_s4}
            );
        end
      end
    end else begin : g_integer
      // o[j + di] is the second tap, carried through the same stages.
      reg [3*FUJ_CPLX_W-1:0] fa_err_q;
      // verilator lint_off UNUSEDSIGNAL
      wire [2:0] fa_unused_mu = fa_mu_i;
      wire [FUJ_CPLX_W-1:0] fa_unused_oldest = fa_tap_s1[0+:FUJ_CPLX_W];
      wire [2*FUJ_CPLX_W-1:0] fa_unused_newest = fa_tap_s1[2*FUJ_CPLX_W+:2*FUJ_CPLX_W];
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        if (fa_adv) begin
          fa_err_q <= {fa_err_q[2*FUJ_CPLX_W-1:0], fa_tap_s1[FUJ_CPLX_W+:FUJ_CPLX_W]};
          fa_err_o <= fa_err_q[2*FUJ_CPLX_W+:FUJ_CPLX_W];
        end
      end
    end
  endgenerate
endmodule
