// Interpolate-by-4 polyphase filter of one sub-band, two output samples a cycle.
module fuj_interp_fir (
    clk,
    rst_n,
    adv,
    if_win_i,
    if_odd_i,
    if_tap_i,
    if_w_o
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_rnd_sat.vh"

  localparam integer NWIN = 8;  // sub-band samples under the filter
  localparam integer NSMP = 2;  // samples of a beat
  localparam integer BYTE_W = 8;
  localparam integer HALF_W = FUJ_TAP_W + BYTE_W + 1;
  localparam integer NOUT = NSMP * 2;  // I and Q of both samples
  localparam integer NGROUP = 2;
  localparam integer GROUP_WORDS = NWIN / NGROUP;
  localparam integer GROUP_W = FUJ_TAP_W + FUJ_SW + 2;  // four exact products
  localparam integer SUM_W = FUJ_TAP_W + FUJ_SW + 3;  // eight products and the rounding half
  localparam integer FRAC = 14;  // Q2.14 taps
  localparam integer RND_W = SUM_W - FRAC;

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire [NWIN*FUJ_CPLX_W-1:0] if_win_i;  // z[p+7] in the low word down to z[p]
  input wire if_odd_i;  // odd beat, phases 2 and 3
  input wire [FUJ_XTAPS*FUJ_TAP_W-1:0] if_tap_i;
  output wire [NSMP*FUJ_CPLX_W-1:0] if_w_o;

  // STAGE 1, HALF PRODUCTS
  // Phase r of window word j uses tap r + 4j, folded by symmetry. Output o
  // is component o % 2 of sample o / 2, and z is split on its byte boundary.
  wire [NOUT*NWIN*2*HALF_W-1:0] if_half_s1;

  genvar go;
  genvar gj;
  genvar gg;
  generate
    for (go = 0; go < NOUT; go = go + 1) begin : g_out
      for (gj = 0; gj < NWIN; gj = gj + 1) begin : g_win
        localparam integer SMP = go / 2;
        localparam integer COMP = go % 2;
        localparam integer RAW_EVEN = SMP + 4 * gj;
        localparam integer RAW_ODD = SMP + 2 + 4 * gj;
        localparam integer IDX_EVEN = (RAW_EVEN < FUJ_XTAPS) ? RAW_EVEN :
                                                               2 * FUJ_XTAPS - 1 - RAW_EVEN;
        localparam integer IDX_ODD = (RAW_ODD < FUJ_XTAPS) ? RAW_ODD : 2 * FUJ_XTAPS - 1 - RAW_ODD;
        localparam integer ZLSB = gj * FUJ_CPLX_W + COMP * FUJ_SW;

        wire signed [FUJ_TAP_W-1:0] tap = if_odd_i ? if_tap_i[IDX_ODD*FUJ_TAP_W+:FUJ_TAP_W] :
                                                     if_tap_i[IDX_EVEN*FUJ_TAP_W+:FUJ_TAP_W];
        wire signed [BYTE_W-1:0] z_hi = if_win_i[ZLSB+BYTE_W+:BYTE_W];
        wire signed [BYTE_W:0] z_lo = {1'b0, if_win_i[ZLSB+:BYTE_W]};
        reg signed [HALF_W-1:0] hi_s1;
        reg signed [HALF_W-1:0] lo_s1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hi_s1 <= {HALF_W{1'b0}};
            lo_s1 <= {HALF_W{1'b0}};
          end else if (adv) begin
            hi_s1 <= tap * z_hi;
            lo_s1 <= tap * z_lo;
          end
        end

        assign if_half_s1[(go*NWIN+gj)*2*HALF_W+:2*HALF_W] = {lo_s1, hi_s1};
      end
    end
  endgenerate

  // STAGES 2 TO 4, GROUP SUMS, ROUNDED SUM AND SATURATION
  generate
    for (go = 0; go < NOUT; go = go + 1) begin : g_sum
      wire [FUJ_RND_W-1:0] hi[0:NWIN-1];
      wire [FUJ_RND_W-1:0] lo[0:NWIN-1];
      reg [GROUP_W-1:0] group_s2[0:NGROUP-1];
      wire [FUJ_RND_W-1:0] group_ext[0:NGROUP-1];

      for (gj = 0; gj < NWIN; gj = gj + 1) begin : g_ext
        wire [HALF_W-1:0] hi_c = if_half_s1[(go*NWIN+gj)*2*HALF_W+:HALF_W];
        wire [HALF_W-1:0] lo_c = if_half_s1[(go*NWIN+gj)*2*HALF_W+HALF_W+:HALF_W];
        assign hi[gj] = {{(FUJ_RND_W - HALF_W - BYTE_W) {hi_c[HALF_W-1]}}, hi_c, {BYTE_W{1'b0}}};
        assign lo[gj] = {{(FUJ_RND_W - HALF_W) {lo_c[HALF_W-1]}}, lo_c};
      end

      for (gg = 0; gg < NGROUP; gg = gg + 1) begin : g_group
        localparam integer W0 = gg * GROUP_WORDS;

        // verilator lint_off UNUSEDSIGNAL
        wire [FUJ_RND_W-1:0] sum = hi[W0] + lo[W0] + hi[W0+1] + lo[W0+1] + hi[W0+2] + lo[W0+2] +
            hi[W0+3] + lo[W0+3];
        // verilator lint_on UNUSEDSIGNAL

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) group_s2[gg] <= {GROUP_W{1'b0}};
          else if (adv) group_s2[gg] <= sum[GROUP_W-1:0];
        end

        assign group_ext[gg] = {{(FUJ_RND_W - GROUP_W) {group_s2[gg][GROUP_W-1]}}, group_s2[gg]};
      end

      // verilator lint_off UNUSEDSIGNAL
      wire [FUJ_RND_W-1:0] rnd = fuj_rnd(group_ext[0] + group_ext[1], FRAC);
      // verilator lint_on UNUSEDSIGNAL
      reg [RND_W-1:0] rnd_s3;
      reg [FUJ_SW-1:0] w_s4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rnd_s3 <= {RND_W{1'b0}};
          w_s4   <= {FUJ_SW{1'b0}};
        end else if (adv) begin
          rnd_s3 <= rnd[RND_W-1:0];
          w_s4   <= fuj_sat({{(FUJ_RND_W - RND_W) {rnd_s3[RND_W-1]}}, rnd_s3});
        end
      end

      assign if_w_o[go*FUJ_SW+:FUJ_SW] = w_s4;
    end
  endgenerate

endmodule
