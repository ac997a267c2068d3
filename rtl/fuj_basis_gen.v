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
  `include "fuj_rnd_sat.vh"

  localparam integer HI_W = FUJ_SW + 8;  // a times the signed upper byte
  localparam integer LO_W = FUJ_SW + 9;  // a times the unsigned lower byte
  localparam integer SHIFT_U = 16;
  localparam integer SHIFT_B = 12;

  // ARITHMETIC
  // Every product is split into a times b[15:8] and a times b[7:0] in its
  // first stage and joined in the second, where rounding and saturation follow.
  `include "fuj_split_mul.vh"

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
        assign bg_sq_hi[(2*smp+comp)*HI_W+:HI_W] = fuj_mul_hi(bg_x, bg_x[FUJ_SW-1:8]);
        assign bg_sq_lo[(2*smp+comp)*LO_W+:LO_W] = fuj_mul_lo(bg_x, bg_x[7:0]);
      end

      assign bg_u[smp*FUJ_SW+:FUJ_SW] = fuj_rnd_satu(
          fuj_join(
              bg_sq_hi_s1[(2*smp)*HI_W+:HI_W], bg_sq_lo_s1[(2*smp)*LO_W+:LO_W]
          ) + fuj_join(
              bg_sq_hi_s1[(2*smp+1)*HI_W+:HI_W], bg_sq_lo_s1[(2*smp+1)*LO_W+:LO_W]
          ),
          SHIFT_U
      );

      // u u, u xI and u xQ
      assign bg_u_in = bg_u_s2[smp*FUJ_SW+:FUJ_SW];
      assign bg_ux_hi[(3*smp)*HI_W+:HI_W] = fuj_mul_hi(bg_u_in, bg_u_in[FUJ_SW-1:8]);
      assign bg_ux_lo[(3*smp)*LO_W+:LO_W] = fuj_mul_lo(bg_u_in, bg_u_in[7:0]);

      for (comp = 0; comp < 2; comp = comp + 1) begin : g_ux
        wire [FUJ_SW-1:0] bg_x;

        assign bg_x = bg_x_s2[(2*smp+comp)*FUJ_SW+:FUJ_SW];
        assign bg_ux_hi[(3*smp+1+comp)*HI_W+:HI_W] = fuj_mul_hi(bg_x, bg_u_in[FUJ_SW-1:8]);
        assign bg_ux_lo[(3*smp+1+comp)*LO_W+:LO_W] = fuj_mul_lo(bg_x, bg_u_in[7:0]);
        assign bg_b1[(2*smp+comp)*FUJ_SW+:FUJ_SW] = fuj_rnd_sat(
            fuj_join(
                bg_ux_hi_s3[(3*smp+1+comp)*HI_W+:HI_W], bg_ux_lo_s3[(3*smp+1+comp)*LO_W+:LO_W]
            ),
            SHIFT_B
        );
      end

      assign bg_u2[smp*FUJ_SW+:FUJ_SW] = fuj_rnd_satu(
          fuj_join(bg_ux_hi_s3[(3*smp)*HI_W+:HI_W], bg_ux_lo_s3[(3*smp)*LO_W+:LO_W]), SHIFT_B
      );

      // u2 x and u2 b1
      assign bg_u2_in = bg_u2_s4[smp*FUJ_SW+:FUJ_SW];

      for (comp = 0; comp < 2; comp = comp + 1) begin : g_u2x
        wire [FUJ_SW-1:0] bg_x;
        wire [FUJ_SW-1:0] bg_b;

        assign bg_x = bg_x_s4[(2*smp+comp)*FUJ_SW+:FUJ_SW];
        assign bg_b = bg_b1_s4[(2*smp+comp)*FUJ_SW+:FUJ_SW];
        assign bg_u2x_hi[(4*smp+comp)*HI_W+:HI_W] = fuj_mul_hi(bg_x, bg_u2_in[FUJ_SW-1:8]);
        assign bg_u2x_lo[(4*smp+comp)*LO_W+:LO_W] = fuj_mul_lo(bg_x, bg_u2_in[7:0]);
        assign bg_u2x_hi[(4*smp+2+comp)*HI_W+:HI_W] = fuj_mul_hi(bg_b, bg_u2_in[FUJ_SW-1:8]);
        assign bg_u2x_lo[(4*smp+2+comp)*LO_W+:LO_W] = fuj_mul_lo(bg_b, bg_u2_in[7:0]);
        assign bg_b2[(2*smp+comp)*FUJ_SW+:FUJ_SW] = fuj_rnd_sat(
            fuj_join(
                bg_u2x_hi_s5[(4*smp+comp)*HI_W+:HI_W], bg_u2x_lo_s5[(4*smp+comp)*LO_W+:LO_W]
            ),
            SHIFT_B
        );
        assign bg_b3[(2*smp+comp)*FUJ_SW+:FUJ_SW] = fuj_rnd_sat(
            fuj_join(
                bg_u2x_hi_s5[(4*smp+2+comp)*HI_W+:HI_W], bg_u2x_lo_s5[(4*smp+2+comp)*LO_W+:LO_W]
            ),
            SHIFT_B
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
