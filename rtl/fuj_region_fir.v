// Region filter, a 96-tap real symmetric FIR taking one complex sample per cycle.
module fuj_region_fir #(
    parameter integer SIDE_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rf_clear_i,  // history to zero, wins over rf_valid_i
    input  wire              rf_valid_i,
    input  wire [      31:0] rf_data_i,   // {Q, I}
    input  wire [SIDE_W-1:0] rf_side_i,
    input  wire [ 48*16-1:0] rf_tap_i,    // tap i in bits 16i+15:16i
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
  localparam integer ACC_W = PROD_W + 6;  // 48 products
  localparam integer GROUP_TAPS = 6;
  localparam integer NGROUP = (FUJ_RTAPS - 1 + GROUP_TAPS - 1) / GROUP_TAPS;  // taps 1 and up
  localparam integer NQUAD = NGROUP / 2;
  localparam integer SHIFT = 15;

  // ARITHMETIC
  function [ACC_W-1:0] rf_term;
    input [HI_W-1:0] hi;
    input [LO_W-1:0] lo;
    begin
      rf_term = {{(ACC_W - HI_W - 8) {hi[HI_W-1]}}, hi, 8'd0} + {{(ACC_W - LO_W) {lo[LO_W-1]}}, lo};
    end
  endfunction

  function [ACC_W-1:0] rf_group_sum;
    input [GROUP_TAPS*HI_W-1:0] hi;
    input [GROUP_TAPS*LO_W-1:0] lo;
    integer k;
    begin
      rf_group_sum = {ACC_W{1'b0}};
      for (k = 0; k < GROUP_TAPS; k = k + 1) begin
        rf_group_sum = rf_group_sum + rf_term(hi[k*HI_W+:HI_W], lo[k*LO_W+:LO_W]);
      end
    end
  endfunction

  function [FUJ_RND_W-1:0] rf_ext;
    input [ACC_W-1:0] group;
    begin
      rf_ext = {{(FUJ_RND_W - ACC_W) {group[ACC_W-1]}}, group};
    end
  endfunction

  // VALID AND SIDEBAND
  reg [       3:0] rf_valid_s;  // pre-add, products, group sums, pair sums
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

  // TAP 0 SAMPLED WITH THE OTHERS
  // Every tap is taken in the cycle in which taps 1 to 47 multiply, so a tap
  // change between two samples meets each sample whole.
  reg [FUJ_TAP_W-1:0] rf_h0_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rf_h0_s2 <= {FUJ_TAP_W{1'b0}};
    else if (rf_valid_s[0]) rf_h0_s2 <= rf_tap_i[FUJ_TAP_W-1:0];
  end

  // PER COMPONENT
  // Taps 1 to 47 pre-add from the history as a sample enters. Tap 0 needs the
  // entering sample itself, so it pre-adds a stage later and joins at the
  // pair sums. The input then meets no adder behind the caller's rounding.
  genvar comp;
  genvar tap;
  genvar grp;
  genvar slot;
  generate
    for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
      reg [FUJ_SW-1:0] rf_hist_s1 [     0:NTAP-1];  // newest first, e[m-k]
      reg [ PRE_W-1:0] rf_pre_s1  [1:FUJ_RTAPS-1];
      reg [ PRE_W-1:0] rf_pre0_s2;
      reg [  HI_W-1:0] rf_hi_s2   [1:FUJ_RTAPS-1];
      reg [  LO_W-1:0] rf_lo_s2   [1:FUJ_RTAPS-1];
      reg [  HI_W-1:0] rf_hi0_s3;
      reg [  LO_W-1:0] rf_lo0_s3;
      reg [ ACC_W-1:0] rf_group_s3[   0:NGROUP-1];
      reg [ ACC_W-1:0] rf_pair_s4 [    0:NQUAD-1];

      // HISTORY
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rf_hist_s1[0] <= {FUJ_SW{1'b0}};
        else if (rf_clear_i) rf_hist_s1[0] <= {FUJ_SW{1'b0}};
        else if (rf_valid_i) rf_hist_s1[0] <= rf_data_i[comp*FUJ_SW+:FUJ_SW];
      end

      for (tap = 1; tap < NTAP; tap = tap + 1) begin : g_hist
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) rf_hist_s1[tap] <= {FUJ_SW{1'b0}};
          else if (rf_clear_i) rf_hist_s1[tap] <= {FUJ_SW{1'b0}};
          else if (rf_valid_i) rf_hist_s1[tap] <= rf_hist_s1[tap-1];
        end
      end

      // PRE-ADD AND SPLIT PRODUCTS
      for (tap = 1; tap < FUJ_RTAPS; tap = tap + 1) begin : g_tap
        wire [FUJ_TAP_W-1:0] rf_h = rf_tap_i[tap*FUJ_TAP_W+:FUJ_TAP_W];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rf_pre_s1[tap] <= {PRE_W{1'b0}};
            rf_hi_s2[tap]  <= {HI_W{1'b0}};
            rf_lo_s2[tap]  <= {LO_W{1'b0}};
          end else begin
            if (rf_valid_i)
              rf_pre_s1[tap] <= $signed(rf_hist_s1[tap-1]) + $signed(rf_hist_s1[NTAP-2-tap]);
            if (rf_valid_s[0]) begin
              rf_hi_s2[tap] <= $signed(rf_pre_s1[tap]) * $signed(rf_h[FUJ_TAP_W-1:8]);
              rf_lo_s2[tap] <= $signed(rf_pre_s1[tap]) * $signed({1'b0, rf_h[7:0]});
            end
          end
        end
      end

      // TAP 0 ONE STAGE LATE
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rf_pre0_s2 <= {PRE_W{1'b0}};
          rf_hi0_s3  <= {HI_W{1'b0}};
          rf_lo0_s3  <= {LO_W{1'b0}};
        end else begin
          if (rf_valid_s[0]) rf_pre0_s2 <= $signed(rf_hist_s1[0]) + $signed(rf_hist_s1[NTAP-1]);
          if (rf_valid_s[1]) begin
            rf_hi0_s3 <= $signed(rf_pre0_s2) * $signed(rf_h0_s2[FUJ_TAP_W-1:8]);
            rf_lo0_s3 <= $signed(rf_pre0_s2) * $signed({1'b0, rf_h0_s2[7:0]});
          end
        end
      end

      // GROUP SUMS
      for (grp = 0; grp < NGROUP; grp = grp + 1) begin : g_group
        wire [GROUP_TAPS*HI_W-1:0] rf_hi_group;
        wire [GROUP_TAPS*LO_W-1:0] rf_lo_group;

        for (slot = 0; slot < GROUP_TAPS; slot = slot + 1) begin : g_slot
          localparam integer T = 1 + grp * GROUP_TAPS + slot;

          if (T < FUJ_RTAPS) begin : g_used
            assign rf_hi_group[slot*HI_W+:HI_W] = rf_hi_s2[T];
            assign rf_lo_group[slot*LO_W+:LO_W] = rf_lo_s2[T];
          end else begin : g_pad
            assign rf_hi_group[slot*HI_W+:HI_W] = {HI_W{1'b0}};
            assign rf_lo_group[slot*LO_W+:LO_W] = {LO_W{1'b0}};
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) rf_group_s3[grp] <= {ACC_W{1'b0}};
          else if (rf_valid_s[1]) rf_group_s3[grp] <= rf_group_sum(rf_hi_group, rf_lo_group);
        end
      end

      // PAIR SUMS
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rf_pair_s4[0] <= {ACC_W{1'b0}};
        else if (rf_valid_s[2])
          rf_pair_s4[0] <= rf_group_s3[0] + rf_group_s3[1] + rf_term(rf_hi0_s3, rf_lo0_s3);
      end

      for (grp = 1; grp < NQUAD; grp = grp + 1) begin : g_pair
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) rf_pair_s4[grp] <= {ACC_W{1'b0}};
          else if (rf_valid_s[2]) rf_pair_s4[grp] <= rf_group_s3[2*grp] + rf_group_s3[2*grp+1];
        end
      end

      // ROUND AND SATURATE
      wire [FUJ_RND_W-1:0] rf_total = rf_ext(
          rf_pair_s4[0]
      ) + rf_ext(
          rf_pair_s4[1]
      ) + rf_ext(
          rf_pair_s4[2]
      ) + rf_ext(
          rf_pair_s4[3]
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rf_data_o[comp*FUJ_SW+:FUJ_SW] <= {FUJ_SW{1'b0}};
        else if (rf_valid_s[3]) rf_data_o[comp*FUJ_SW+:FUJ_SW] <= fuj_rnd_sat(rf_total, SHIFT);
      end
    end
  endgenerate
endmodule
