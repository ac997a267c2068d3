// Full-rate odd-order basis terms b1, b2 and b3 of a beat.
module fuj_basis_gen (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        adv,
    input  wire [63:0] bg_beat_i,
    output reg  [63:0] bg_b1_o,
    output reg  [63:0] bg_b2_o,
    output reg  [63:0] bg_b3_o
);
  `include "fuj_dpd_defs.vh"

  localparam integer HI_W = FUJ_SW + 8;  // a times the signed upper byte
  localparam integer LO_W = FUJ_SW + 9;  // a times the unsigned lower byte
  localparam integer PROD_W = 2 * FUJ_SW;  // exact 16x16 product
  localparam integer MAG_W = PROD_W + 1;  // sum of two squares
  localparam integer SHIFT_U = 16;
  localparam integer SHIFT_B = 12;

  localparam [MAG_W-1:0] U_HALF = 1 << (SHIFT_U - 1);
  localparam [PROD_W-1:0] B_HALF = 1 << (SHIFT_B - 1);
  localparam integer TOP_W = PROD_W - SHIFT_B;

  // ARITHMETIC
  // Every product is split into a times b[15:8] and a times b[7:0] in its
  // first stage and joined in the second, where rounding and saturation follow.
  function [HI_W-1:0] bg_mul_hi;
    input [FUJ_SW-1:0] a;
    input [7:0] b_hi;
    begin
      bg_mul_hi = $signed(a) * $signed(b_hi);
    end
  endfunction

  function [LO_W-1:0] bg_mul_lo;
    input [FUJ_SW-1:0] a;
    input [7:0] b_lo;
    begin
      bg_mul_lo = $signed(a) * $signed({1'b0, b_lo});
    end
  endfunction

  function [PROD_W-1:0] bg_join;
    input [HI_W-1:0] hi;
    input [LO_W-1:0] lo;
    begin
      bg_join = {hi, 8'd0} + {{(PROD_W - LO_W) {lo[LO_W-1]}}, lo};
    end
  endfunction

  // The bits below each rounding point only feed its carry. Sums of squares
  // are never negative, so the unsigned clamps have no lower bound.
  // verilator lint_off UNUSEDSIGNAL
  function [FUJ_SW-1:0] bg_rnd_satu_mag;
    input [PROD_W-1:0] square_i;
    input [PROD_W-1:0] square_q;
    reg [MAG_W-1:0] mag;
    begin
      mag = {square_i[PROD_W-1], square_i} + {square_q[PROD_W-1], square_q} + U_HALF;
      if (mag[MAG_W-1:MAG_W-2] != 2'b00) bg_rnd_satu_mag = {1'b0, {(FUJ_SW - 1) {1'b1}}};
      else bg_rnd_satu_mag = {1'b0, mag[SHIFT_U+FUJ_SW-2:SHIFT_U]};
    end
  endfunction

  function [FUJ_SW-1:0] bg_rnd_sat;
    input [PROD_W-1:0] p;
    reg [PROD_W-1:0] sum;
    reg [ TOP_W-1:0] top;
    begin
      sum = p + B_HALF;
      top = sum[PROD_W-1:SHIFT_B];
      if (top[TOP_W-1:FUJ_SW-1] == {(TOP_W - FUJ_SW + 1) {top[TOP_W-1]}})
        bg_rnd_sat = top[FUJ_SW-1:0];
      else bg_rnd_sat = {top[TOP_W-1], {(FUJ_SW - 1) {~top[TOP_W-1]}}};
    end
  endfunction

  function [FUJ_SW-1:0] bg_rnd_satu;
    input [PROD_W-1:0] p;
    reg [PROD_W-1:0] sum;
    begin
      sum = p + B_HALF;
      if (sum[PROD_W-1:SHIFT_B+FUJ_SW-1] != {(TOP_W - FUJ_SW + 1) {1'b0}})
        bg_rnd_satu = {1'b0, {(FUJ_SW - 1) {1'b1}}};
      else bg_rnd_satu = sum[SHIFT_B+FUJ_SW-1:SHIFT_B];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // PIPELINE REGISTERS
  reg [FUJ_BEAT_W-1:0] bg_x_s1;
  reg [FUJ_BEAT_W-1:0] bg_x_s2;
  reg [FUJ_BEAT_W-1:0] bg_x_s3;
  reg [FUJ_BEAT_W-1:0] bg_x_s4;
  reg [4*HI_W-1:0] bg_sq_hi_s1;  // xI0 xI0, xQ0 xQ0, xI1 xI1, xQ1 xQ1
  reg [4*LO_W-1:0] bg_sq_lo_s1;
  reg [2*FUJ_SW-1:0] bg_u_s2;
  reg [6*HI_W-1:0] bg_ux_hi_s3;  // u0 u0, u0 xI0, u0 xQ0, then sample 1
  reg [6*LO_W-1:0] bg_ux_lo_s3;
  reg [2*FUJ_SW-1:0] bg_u2_s4;
  reg [FUJ_BEAT_W-1:0] bg_b1_s4;
  reg [8*HI_W-1:0] bg_u2x_hi_s5;  // u2 xI0, u2 xQ0, u2 b1I0, u2 b1Q0, then sample 1
  reg [8*LO_W-1:0] bg_u2x_lo_s5;
  reg [FUJ_BEAT_W-1:0] bg_b1_s5;

  wire [4*HI_W-1:0] bg_sq_hi;
  wire [4*LO_W-1:0] bg_sq_lo;
  wire [2*FUJ_SW-1:0] bg_u;
  wire [6*HI_W-1:0] bg_ux_hi;
  wire [6*LO_W-1:0] bg_ux_lo;
  wire [2*FUJ_SW-1:0] bg_u2;
  wire [FUJ_BEAT_W-1:0] bg_b1;
  wire [8*HI_W-1:0] bg_u2x_hi;
  wire [8*LO_W-1:0] bg_u2x_lo;
  wire [FUJ_BEAT_W-1:0] bg_b2;
  wire [FUJ_BEAT_W-1:0] bg_b3;

  genvar smp;
  genvar comp;
  generate
    for (smp = 0; smp < 2; smp = smp + 1) begin : g_smp
      wire [FUJ_SW-1:0] bg_u_in;
      wire [FUJ_SW-1:0] bg_u2_in;

      // |x|^2
      for (comp = 0; comp < 2; comp = comp + 1) begin : g_sq
        wire [FUJ_SW-1:0] bg_x;

        assign bg_x = bg_beat_i[(2*smp+comp)*FUJ_SW+:FUJ_SW];
        assign bg_sq_hi[(2*smp+comp)*HI_W+:HI_W] = bg_mul_hi(bg_x, bg_x[FUJ_SW-1:8]);
        assign bg_sq_lo[(2*smp+comp)*LO_W+:LO_W] = bg_mul_lo(bg_x, bg_x[7:0]);
      end

      assign bg_u[smp*FUJ_SW+:FUJ_SW] = bg_rnd_satu_mag(
          bg_join(
              bg_sq_hi_s1[(2*smp)*HI_W+:HI_W], bg_sq_lo_s1[(2*smp)*LO_W+:LO_W]
          ),
          bg_join(
              bg_sq_hi_s1[(2*smp+1)*HI_W+:HI_W], bg_sq_lo_s1[(2*smp+1)*LO_W+:LO_W])
      );

      // u u, u xI and u xQ
      assign bg_u_in = bg_u_s2[smp*FUJ_SW+:FUJ_SW];
      assign bg_ux_hi[(3*smp)*HI_W+:HI_W] = bg_mul_hi(bg_u_in, bg_u_in[FUJ_SW-1:8]);
      assign bg_ux_lo[(3*smp)*LO_W+:LO_W] = bg_mul_lo(bg_u_in, bg_u_in[7:0]);

      for (comp = 0; comp < 2; comp = comp + 1) begin : g_ux
        wire [FUJ_SW-1:0] bg_x;

        assign bg_x = bg_x_s2[(2*smp+comp)*FUJ_SW+:FUJ_SW];
        assign bg_ux_hi[(3*smp+1+comp)*HI_W+:HI_W] = bg_mul_hi(bg_x, bg_u_in[FUJ_SW-1:8]);
        assign bg_ux_lo[(3*smp+1+comp)*LO_W+:LO_W] = bg_mul_lo(bg_x, bg_u_in[7:0]);
        assign bg_b1[(2*smp+comp)*FUJ_SW+:FUJ_SW] = bg_rnd_sat(
            bg_join(bg_ux_hi_s3[(3*smp+1+comp)*HI_W+:HI_W], bg_ux_lo_s3[(3*smp+1+comp)*LO_W+:LO_W])
        );
      end

      assign bg_u2[smp*FUJ_SW+:FUJ_SW] = bg_rnd_satu(
          bg_join(bg_ux_hi_s3[(3*smp)*HI_W+:HI_W], bg_ux_lo_s3[(3*smp)*LO_W+:LO_W])
      );

      // u2 x and u2 b1
      assign bg_u2_in = bg_u2_s4[smp*FUJ_SW+:FUJ_SW];

      for (comp = 0; comp < 2; comp = comp + 1) begin : g_u2x
        wire [FUJ_SW-1:0] bg_x;
        wire [FUJ_SW-1:0] bg_b;

        assign bg_x = bg_x_s4[(2*smp+comp)*FUJ_SW+:FUJ_SW];
        assign bg_b = bg_b1_s4[(2*smp+comp)*FUJ_SW+:FUJ_SW];
        assign bg_u2x_hi[(4*smp+comp)*HI_W+:HI_W] = bg_mul_hi(bg_x, bg_u2_in[FUJ_SW-1:8]);
        assign bg_u2x_lo[(4*smp+comp)*LO_W+:LO_W] = bg_mul_lo(bg_x, bg_u2_in[7:0]);
        assign bg_u2x_hi[(4*smp+2+comp)*HI_W+:HI_W] = bg_mul_hi(bg_b, bg_u2_in[FUJ_SW-1:8]);
        assign bg_u2x_lo[(4*smp+2+comp)*LO_W+:LO_W] = bg_mul_lo(bg_b, bg_u2_in[7:0]);
        assign bg_b2[(2*smp+comp)*FUJ_SW+:FUJ_SW] = bg_rnd_sat(
            bg_join(bg_u2x_hi_s5[(4*smp+comp)*HI_W+:HI_W], bg_u2x_lo_s5[(4*smp+comp)*LO_W+:LO_W])
        );
        assign bg_b3[(2*smp+comp)*FUJ_SW+:FUJ_SW] = bg_rnd_sat(
            bg_join(
                bg_u2x_hi_s5[(4*smp+2+comp)*HI_W+:HI_W], bg_u2x_lo_s5[(4*smp+2+comp)*LO_W+:LO_W])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_x_s1      <= {FUJ_BEAT_W{1'b0}};
      bg_x_s2      <= {FUJ_BEAT_W{1'b0}};
      bg_x_s3      <= {FUJ_BEAT_W{1'b0}};
      bg_x_s4      <= {FUJ_BEAT_W{1'b0}};
      bg_sq_hi_s1  <= {(4 * HI_W) {1'b0}};
      bg_sq_lo_s1  <= {(4 * LO_W) {1'b0}};
      bg_u_s2      <= {(2 * FUJ_SW) {1'b0}};
      bg_ux_hi_s3  <= {(6 * HI_W) {1'b0}};
      bg_ux_lo_s3  <= {(6 * LO_W) {1'b0}};
      bg_u2_s4     <= {(2 * FUJ_SW) {1'b0}};
      bg_b1_s4     <= {FUJ_BEAT_W{1'b0}};
      bg_u2x_hi_s5 <= {(8 * HI_W) {1'b0}};
      bg_u2x_lo_s5 <= {(8 * LO_W) {1'b0}};
      bg_b1_s5     <= {FUJ_BEAT_W{1'b0}};
      bg_b1_o      <= {FUJ_BEAT_W{1'b0}};
      bg_b2_o      <= {FUJ_BEAT_W{1'b0}};
      bg_b3_o      <= {FUJ_BEAT_W{1'b0}};
    end else if (adv) begin
      bg_x_s1      <= bg_beat_i;
      bg_x_s2      <= bg_x_s1;
      bg_x_s3      <= bg_x_s2;
      bg_x_s4      <= bg_x_s3;
      bg_sq_hi_s1  <= bg_sq_hi;
      bg_sq_lo_s1  <= bg_sq_lo;
      bg_u_s2      <= bg_u;
      bg_ux_hi_s3  <= bg_ux_hi;
      bg_ux_lo_s3  <= bg_ux_lo;
      bg_u2_s4     <= bg_u2;
      bg_b1_s4     <= bg_b1;
      bg_u2x_hi_s5 <= bg_u2x_hi;
      bg_u2x_lo_s5 <= bg_u2x_lo;
      bg_b1_s5     <= bg_b1_s4;
      bg_b1_o      <= bg_b1_s5;
      bg_b2_o      <= bg_b2;
      bg_b3_o      <= bg_b3;
    end
  end
endmodule
