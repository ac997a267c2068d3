// Region filter of the observation front, a 48-tap real symmetric FIR taking one complex sample per cycle.
module fuj_region_fir #(
    parameter integer SIDE_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rf_valid_i,
    input  wire [      31:0] rf_data_i,   // {Q, I}
    input  wire [SIDE_W-1:0] rf_side_i,
    input  wire [ 24*16-1:0] rf_tap_i,    // tap i in bits 16i+15:16i
    output reg               rf_valid_o,
    output reg  [      31:0] rf_data_o,
    output reg  [SIDE_W-1:0] rf_side_o
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_rnd_sat.vh"

  localparam integer NTAP = 2 * FUJ_RTAPS;
  localparam integer PRE_W = FUJ_SW + 1;  // symmetric pre-add
  localparam integer HI_W = PRE_W + 8;  // pre-add times the signed upper tap byte
  localparam integer LO_W = PRE_W + 9;  // pre-add times the lower tap byte
  localparam integer PROD_W = PRE_W + FUJ_TAP_W;
  localparam integer ACC_W = PROD_W + 5;  // 24 products
  localparam integer NGROUP = 4;
  localparam integer GROUP_TAPS = FUJ_RTAPS / NGROUP;
  localparam integer SHIFT = 15;

  // ARITHMETIC
  function [ACC_W-1:0] rf_term;
    input [HI_W-1:0] hi;
    input [LO_W-1:0] lo;
    begin
      rf_term = {{(ACC_W - HI_W - 8) {hi[HI_W-1]}}, hi, 8'd0} + {{(ACC_W - LO_W) {lo[LO_W-1]}}, lo};
    end
  endfunction

  function [FUJ_RND_W-1:0] rf_ext;
    input [ACC_W-1:0] group;
    begin
      rf_ext = {{(FUJ_RND_W - ACC_W) {group[ACC_W-1]}}, group};
    end
  endfunction

  // VALID AND SIDEBAND
  reg [       3:0] rf_valid_s;  // history, pre-add, products, group sums
  reg [SIDE_W-1:0] rf_side_s1;
  reg [SIDE_W-1:0] rf_side_s2;
  reg [SIDE_W-1:0] rf_side_s3;
  reg [SIDE_W-1:0] rf_side_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_valid_s <= 4'd0;
      rf_valid_o <= 1'b0;
      rf_side_s1 <= {SIDE_W{1'b0}};
      rf_side_s2 <= {SIDE_W{1'b0}};
      rf_side_s3 <= {SIDE_W{1'b0}};
      rf_side_s4 <= {SIDE_W{1'b0}};
      rf_side_o  <= {SIDE_W{1'b0}};
    end else begin
      rf_valid_s <= {rf_valid_s[2:0], rf_valid_i};
      rf_valid_o <= rf_valid_s[3];
      if (rf_valid_i) rf_side_s1 <= rf_side_i;
      if (rf_valid_s[0]) rf_side_s2 <= rf_side_s1;
      if (rf_valid_s[1]) rf_side_s3 <= rf_side_s2;
      if (rf_valid_s[2]) rf_side_s4 <= rf_side_s3;
      if (rf_valid_s[3]) rf_side_o <= rf_side_s4;
    end
  end

  // PER COMPONENT
  genvar comp;
  genvar tap;
  genvar grp;
  generate
    for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
      reg  [FUJ_SW-1:0] rf_hist_s1 [     0:NTAP-1];  // newest first
      reg  [ PRE_W-1:0] rf_pre_s2  [0:FUJ_RTAPS-1];
      reg  [  HI_W-1:0] rf_hi_s3   [0:FUJ_RTAPS-1];
      reg  [  LO_W-1:0] rf_lo_s3   [0:FUJ_RTAPS-1];
      reg  [ ACC_W-1:0] rf_group_s4[   0:NGROUP-1];
      wire [ ACC_W-1:0] rf_group   [   0:NGROUP-1];

      // HISTORY
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rf_hist_s1[0] <= {FUJ_SW{1'b0}};
        else if (rf_valid_i) rf_hist_s1[0] <= rf_data_i[comp*FUJ_SW+:FUJ_SW];
      end

      for (tap = 1; tap < NTAP; tap = tap + 1) begin : g_hist
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) rf_hist_s1[tap] <= {FUJ_SW{1'b0}};
          else if (rf_valid_i) rf_hist_s1[tap] <= rf_hist_s1[tap-1];
        end
      end

      // PRE-ADD AND SPLIT PRODUCTS
      for (tap = 0; tap < FUJ_RTAPS; tap = tap + 1) begin : g_tap
        wire [FUJ_TAP_W-1:0] rf_h;

        assign rf_h = rf_tap_i[tap*FUJ_TAP_W+:FUJ_TAP_W];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rf_pre_s2[tap] <= {PRE_W{1'b0}};
            rf_hi_s3[tap]  <= {HI_W{1'b0}};
            rf_lo_s3[tap]  <= {LO_W{1'b0}};
          end else begin
            if (rf_valid_s[0])
              rf_pre_s2[tap] <= $signed(rf_hist_s1[tap]) + $signed(rf_hist_s1[NTAP-1-tap]);
            if (rf_valid_s[1]) begin
              rf_hi_s3[tap] <= $signed(rf_pre_s2[tap]) * $signed(rf_h[FUJ_TAP_W-1:8]);
              rf_lo_s3[tap] <= $signed(rf_pre_s2[tap]) * $signed({1'b0, rf_h[7:0]});
            end
          end
        end
      end

      // GROUP SUMS
      for (grp = 0; grp < NGROUP; grp = grp + 1) begin : g_group
        localparam integer T0 = grp * GROUP_TAPS;

        assign rf_group[grp] = rf_term(
            rf_hi_s3[T0], rf_lo_s3[T0]
        ) + rf_term(
            rf_hi_s3[T0+1], rf_lo_s3[T0+1]
        ) + rf_term(
            rf_hi_s3[T0+2], rf_lo_s3[T0+2]
        ) + rf_term(
            rf_hi_s3[T0+3], rf_lo_s3[T0+3]
        ) + rf_term(
            rf_hi_s3[T0+4], rf_lo_s3[T0+4]
        ) + rf_term(
            rf_hi_s3[T0+5], rf_lo_s3[T0+5]
        );

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) rf_group_s4[grp] <= {ACC_W{1'b0}};
          else if (rf_valid_s[2]) rf_group_s4[grp] <= rf_group[grp];
        end
      end

      // ROUND AND SATURATE
      wire [FUJ_RND_W-1:0] rf_total = rf_ext(
          rf_group_s4[0]
      ) + rf_ext(
          rf_group_s4[1]
      ) + rf_ext(
          rf_group_s4[2]
      ) + rf_ext(
          rf_group_s4[3]
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rf_data_o[comp*FUJ_SW+:FUJ_SW] <= {FUJ_SW{1'b0}};
        else if (rf_valid_s[3]) rf_data_o[comp*FUJ_SW+:FUJ_SW] <= fuj_rnd_sat(rf_total, SHIFT);
      end
    end
  endgenerate
endmodule
