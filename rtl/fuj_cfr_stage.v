// One peak-cancellation stage of the CFR, 18 cycles from beat in to beat out.
module fuj_cfr_stage (
    clk,
    rst_n,
    adv,
    cs_beat_i,
    cs_live_i,
    cs_bypass_i,
    cs_thresh_i,
    cs_pulse_i,
    cs_beat_o,
    cs_live_o
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_rnd_sat.vh"

  // Fewer allocators than FUJ_CFR_ALLOC only size a layout run. A beat whose
  // count modulo 16 has no allocator then keeps its peak.
  parameter integer NALLOC = FUJ_CFR_ALLOC;

  localparam integer LAT_STAGE = 18;
  localparam integer NSMP = 2;
  localparam integer NTAPS = FUJ_CFR_TAPS;
  localparam integer NWORD = 16;  // ring words, one per pulse beat and an idle one
  localparam integer WORD_W = 2 * FUJ_CPLX_W;  // {odd tap, even tap}
  localparam integer MAIN_DEPTH = 16;  // main signal up to the sum
  localparam integer THR_W = 15;
  localparam integer Q_W = 32;
  localparam integer HI_W = FUJ_SW + 9;  // a times one signed byte, with a spare sign bit
  localparam integer LO_W = FUJ_SW + 9;  // a times one unsigned byte
  localparam integer PROD_W = 2 * FUJ_SW;
  localparam integer C_W = PROD_W + 1;  // one component of w h
  localparam integer SUM_W = 40;
  localparam integer SHIFT = 15;
  localparam integer RND_W = SUM_W - SHIFT;
  localparam integer GAIN_W = 15;
  localparam [3:0] LOAD_FIRST = 4'd10;  // -6 mod 16, the beat that reaches the weight stage first

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire [FUJ_BEAT_W-1:0] cs_beat_i;
  input wire cs_live_i;  // the beat has index 0 or more
  input wire cs_bypass_i;
  input wire [FUJ_SW-1:0] cs_thresh_i;  // 0 to 32767
  input wire [NTAPS*FUJ_CPLX_W-1:0] cs_pulse_i;
  output reg [FUJ_BEAT_W-1:0] cs_beat_o;
  output reg cs_live_o;

  // ARITHMETIC
  `include "fuj_split_mul.vh"

  // Squares and pulse products are joined at C_W bits, not FUJ_RND_W.
  function [C_W-1:0] cs_ext;
    input [HI_W-1:0] hi;
    input [LO_W-1:0] lo;
    begin
      cs_ext = {hi[C_W-9:0], 8'd0} + {{(C_W - LO_W) {lo[LO_W-1]}}, lo};
    end
  endfunction

  // SETTINGS
  // The threshold and its square follow the active settings on every clock.
  // A commit that changes them is allowed to disturb the beats around it.
  reg cs_bypass_q;
  reg [THR_W-1:0] cs_thr_q;
  reg [HI_W-1:0] cs_thr_hi_q;
  reg [LO_W-1:0] cs_thr_lo_q;
  reg [Q_W-1:0] cs_thr_sq_q;

  wire [HI_W-1:0] cs_thr_hi = fuj_mul_hi({1'b0, cs_thr_q}, {1'b0, cs_thr_q[THR_W-1:8]});
  wire [LO_W-1:0] cs_thr_lo = fuj_mul_lo({1'b0, cs_thr_q}, cs_thr_q[7:0]);
  // verilator lint_off UNUSEDSIGNAL
  wire [C_W-1:0] cs_thr_sq = cs_ext(cs_thr_hi_q, cs_thr_lo_q);
  wire cs_unused_thr = cs_thresh_i[FUJ_SW-1];
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_bypass_q <= 1'b1;
      cs_thr_q    <= {THR_W{1'b0}};
      cs_thr_hi_q <= {HI_W{1'b0}};
      cs_thr_lo_q <= {LO_W{1'b0}};
      cs_thr_sq_q <= {Q_W{1'b0}};
    end else begin
      cs_bypass_q <= cs_bypass_i;
      cs_thr_q    <= cs_thresh_i[THR_W-1:0];
      cs_thr_hi_q <= cs_thr_hi;
      cs_thr_lo_q <= cs_thr_lo;
      cs_thr_sq_q <= cs_thr_sq[Q_W-1:0];
    end
  end

  // MAIN SIGNAL
  reg [MAIN_DEPTH*FUJ_BEAT_W-1:0] cs_main_q;  // beat at stage s in word s - 1

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cs_main_q <= {(MAIN_DEPTH * FUJ_BEAT_W) {1'b0}};
    else if (adv) cs_main_q <= {cs_main_q[(MAIN_DEPTH-1)*FUJ_BEAT_W-1:0], cs_beat_i};
  end

  wire [FUJ_BEAT_W-1:0] cs_v_s5 = cs_main_q[4*FUJ_BEAT_W+:FUJ_BEAT_W];
  wire [FUJ_BEAT_W-1:0] cs_v_s16 = cs_main_q[15*FUJ_BEAT_W+:FUJ_BEAT_W];

  // SQUARED MAGNITUDES
  reg [NSMP*2*HI_W-1:0] cs_sq_hi_s1;
  reg [NSMP*2*LO_W-1:0] cs_sq_lo_s1;
  reg [NSMP*Q_W-1:0] cs_q_s2;
  reg [NSMP*Q_W-1:0] cs_q_s3;
  reg [Q_W-1:0] cs_q1_s4;  // sample 1 of the beat before

  wire [NSMP*2*HI_W-1:0] cs_sq_hi;
  wire [NSMP*2*LO_W-1:0] cs_sq_lo;
  wire [NSMP*Q_W-1:0] cs_q;

  genvar gs;
  genvar gc;
  generate
    for (gs = 0; gs < NSMP; gs = gs + 1) begin : g_square
      wire [C_W-1:0] sq_i = cs_ext(cs_sq_hi_s1[(2*gs)*HI_W+:HI_W], cs_sq_lo_s1[(2*gs)*LO_W+:LO_W]);
      wire [C_W-1:0] sq_q = cs_ext(
          cs_sq_hi_s1[(2*gs+1)*HI_W+:HI_W], cs_sq_lo_s1[(2*gs+1)*LO_W+:LO_W]
      );
      // verilator lint_off UNUSEDSIGNAL
      wire [C_W-1:0] q_sum = sq_i + sq_q;
      // verilator lint_on UNUSEDSIGNAL

      for (gc = 0; gc < 2; gc = gc + 1) begin : g_comp
        wire [FUJ_SW-1:0] x = cs_beat_i[(2*gs+gc)*FUJ_SW+:FUJ_SW];

        assign cs_sq_hi[(2*gs+gc)*HI_W+:HI_W] = fuj_mul_hi(x, x[FUJ_SW-1:8]);
        assign cs_sq_lo[(2*gs+gc)*LO_W+:LO_W] = fuj_mul_lo(x, x[7:0]);
      end

      assign cs_q[gs*Q_W+:Q_W] = q_sum[Q_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_sq_hi_s1 <= {(NSMP * 2 * HI_W) {1'b0}};
      cs_sq_lo_s1 <= {(NSMP * 2 * LO_W) {1'b0}};
      cs_q_s2     <= {(NSMP * Q_W) {1'b0}};
      cs_q_s3     <= {(NSMP * Q_W) {1'b0}};
      cs_q1_s4    <= {Q_W{1'b0}};
    end else if (adv) begin
      cs_sq_hi_s1 <= cs_sq_hi;
      cs_sq_lo_s1 <= cs_sq_lo;
      cs_q_s2     <= cs_q;
      cs_q_s3     <= cs_q_s2;
      cs_q1_s4    <= cs_q_s3[Q_W+:Q_W];
    end
  end

  // PEAK DETECTION
  // Sample 1 is compared with sample 0 of the next beat, which is one stage
  // behind, and sample 0 with sample 1 of the beat before.
  wire [Q_W-1:0] cs_q0 = cs_q_s3[0+:Q_W];
  wire [Q_W-1:0] cs_q1 = cs_q_s3[Q_W+:Q_W];
  wire [Q_W-1:0] cs_q0_next = cs_q_s2[0+:Q_W];

  wire cs_peak0 = ~cs_bypass_q & (cs_q0 > cs_thr_sq_q) & (cs_q0 > cs_q1_s4) & (cs_q0 >= cs_q1);
  wire cs_peak1 = ~cs_bypass_q & (cs_q1 > cs_thr_sq_q) & (cs_q1 > cs_q0) & (cs_q1 >= cs_q0_next);

  reg [NSMP-1:0] cs_peak_s4;
  reg [NSMP-1:0] cs_peak_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_peak_s4 <= {NSMP{1'b0}};
      cs_peak_s5 <= {NSMP{1'b0}};
    end else if (adv) begin
      cs_peak_s4 <= {cs_peak1, cs_peak0};
      cs_peak_s5 <= cs_peak_s4;
    end
  end

  // GAIN OF BOTH SAMPLES
  wire [NSMP*GAIN_W-1:0] cs_gain_s5;

  generate
    for (gs = 0; gs < NSMP; gs = gs + 1) begin : g_gain
      fuj_cfr_gain u_gain (
          .clk(clk),
          .rst_n(rst_n),
          .adv(adv),
          .cg_q_i(cs_q_s2[gs*Q_W+:Q_W]),
          .cg_thresh_i(cs_thr_q),
          .cg_gain_o(cs_gain_s5[gs*GAIN_W+:GAIN_W])
      );
    end
  endgenerate

  // WEIGHT
  wire cs_phase = cs_peak_s5[1];
  wire [FUJ_SW-1:0] cs_gsel = {1'b0, cs_phase ? cs_gain_s5[GAIN_W+:GAIN_W] : cs_gain_s5[0+:GAIN_W]};
  wire [FUJ_CPLX_W-1:0] cs_vsel = cs_phase ? cs_v_s5[FUJ_CPLX_W+:FUJ_CPLX_W] :
      cs_v_s5[0+:FUJ_CPLX_W];

  wire [2*HI_W-1:0] cs_w_hi = {
    fuj_mul_hi(cs_gsel, cs_vsel[31:24]), fuj_mul_hi(cs_gsel, cs_vsel[15:8])
  };
  wire [2*LO_W-1:0] cs_w_lo = {
    fuj_mul_lo(cs_gsel, cs_vsel[23:16]), fuj_mul_lo(cs_gsel, cs_vsel[7:0])
  };

  reg [2*HI_W-1:0] cs_w_hi_s6;
  reg [2*LO_W-1:0] cs_w_lo_s6;
  reg cs_found_s6;
  reg cs_phase_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_w_hi_s6  <= {(2 * HI_W) {1'b0}};
      cs_w_lo_s6  <= {(2 * LO_W) {1'b0}};
      cs_found_s6 <= 1'b0;
      cs_phase_s6 <= 1'b0;
    end else if (adv) begin
      cs_w_hi_s6  <= cs_w_hi;
      cs_w_lo_s6  <= cs_w_lo;
      cs_found_s6 <= |cs_peak_s5;
      cs_phase_s6 <= cs_phase;
    end
  end

  wire [FUJ_CPLX_W-1:0] cs_w;

  // The weight is below 2^15 in magnitude, so it is rounded without saturation.
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_weight
      // verilator lint_off UNUSEDSIGNAL
      wire [FUJ_RND_W-1:0] w_rnd = fuj_rnd(
          fuj_join(cs_w_hi_s6[gc*HI_W+:HI_W], cs_w_lo_s6[gc*LO_W+:LO_W]), SHIFT
      );
      // verilator lint_on UNUSEDSIGNAL

      assign cs_w[gc*FUJ_SW+:FUJ_SW] = cs_found_s6 ? w_rnd[FUJ_SW-1:0] : {FUJ_SW{1'b0}};
    end
  endgenerate

  // ALLOCATORS AND PULSE RING
  // Each allocator takes the weight of every sixteenth beat, a zero weight
  // when that beat holds no peak. Ring word j, h[2j] and h[2j+1], is
  // read by the allocator that is j beats into its pulse, and the word behind
  // it gives h[2j-1] for a peak on sample 1. Word 15 is zero.
  reg [3:0] cs_load_q;
  reg [NWORD*WORD_W-1:0] cs_ring_q;
  wire [NALLOC*FUJ_CPLX_W-1:0] cs_alloc_w;
  wire [NALLOC-1:0] cs_alloc_ph;

  wire [NWORD*WORD_W-1:0] cs_table;
  wire [NALLOC-1:0] cs_load;

  genvar gw;
  generate
    for (gw = 0; gw < NWORD; gw = gw + 1) begin : g_table
      localparam integer EVEN = 2 * gw;
      localparam integer ODD = 2 * gw + 1;

      if (ODD < NTAPS) begin : g_pair
        assign cs_table[gw*WORD_W+:WORD_W] = {
          cs_pulse_i[ODD*FUJ_CPLX_W+:FUJ_CPLX_W], cs_pulse_i[EVEN*FUJ_CPLX_W+:FUJ_CPLX_W]
        };
      end else if (EVEN < NTAPS) begin : g_last
        assign cs_table[gw*WORD_W+:WORD_W] = {
          {FUJ_CPLX_W{1'b0}}, cs_pulse_i[EVEN*FUJ_CPLX_W+:FUJ_CPLX_W]
        };
      end else begin : g_idle
        assign cs_table[gw*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end

    for (gw = 0; gw < NALLOC; gw = gw + 1) begin : g_load
      localparam [3:0] INDEX = gw;

      assign cs_load[gw] = adv & (cs_load_q == INDEX);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_load_q <= LOAD_FIRST;
      cs_ring_q <= {(NWORD * WORD_W) {1'b0}};
    end else if (adv) begin
      cs_load_q <= cs_load_q + 4'd1;
      cs_ring_q <= {cs_ring_q[(NWORD-1)*WORD_W-1:0], cs_table[cs_load_q*WORD_W+:WORD_W]};
    end
  end

  generate
    for (gw = 0; gw < NALLOC; gw = gw + 1) begin : g_alloc
      reg [FUJ_CPLX_W-1:0] w_s7;
      reg ph_s7;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          w_s7  <= {FUJ_CPLX_W{1'b0}};
          ph_s7 <= 1'b0;
        end else if (cs_load[gw]) begin
          w_s7  <= cs_w;
          ph_s7 <= cs_phase_s6;
        end
      end

      assign cs_alloc_w[gw*FUJ_CPLX_W+:FUJ_CPLX_W] = w_s7;
      assign cs_alloc_ph[gw] = ph_s7;
    end
  endgenerate

  // PULSE PRODUCTS
  // Product o of a sample is wI hI, wQ hQ, wI hQ, wQ hI for o = 0..3, with
  // the tap split on its byte boundary.
  wire [NALLOC*NSMP*2*C_W-1:0] cs_c_s16;

  generate
    for (gw = 0; gw < NALLOC; gw = gw + 1) begin : g_prod
      localparam integer NEXT = (gw + 1) % NWORD;

      wire [FUJ_SW-1:0] w_i = cs_alloc_w[gw*FUJ_CPLX_W+:FUJ_SW];
      wire [FUJ_SW-1:0] w_q = cs_alloc_w[gw*FUJ_CPLX_W+FUJ_SW+:FUJ_SW];
      wire ph = cs_alloc_ph[gw];
      wire [FUJ_CPLX_W-1:0] even = cs_ring_q[gw*WORD_W+:FUJ_CPLX_W];
      wire [FUJ_CPLX_W-1:0] odd = cs_ring_q[gw*WORD_W+FUJ_CPLX_W+:FUJ_CPLX_W];
      wire [FUJ_CPLX_W-1:0] odd_before = cs_ring_q[NEXT*WORD_W+FUJ_CPLX_W+:FUJ_CPLX_W];
      wire [NSMP*FUJ_CPLX_W-1:0] tap = ph ? {even, odd_before} : {odd, even};

      for (gs = 0; gs < NSMP; gs = gs + 1) begin : g_smp
        wire [FUJ_SW-1:0] t_i = tap[gs*FUJ_CPLX_W+:FUJ_SW];
        wire [FUJ_SW-1:0] t_q = tap[gs*FUJ_CPLX_W+FUJ_SW+:FUJ_SW];
        wire [4*HI_W-1:0] hi = {
          fuj_mul_hi(w_q, t_i[15:8]),
          fuj_mul_hi(w_i, t_q[15:8]),
          fuj_mul_hi(w_q, t_q[15:8]),
          fuj_mul_hi(w_i, t_i[15:8])
        };
        wire [4*LO_W-1:0] lo = {
          fuj_mul_lo(w_q, t_i[7:0]),
          fuj_mul_lo(w_i, t_q[7:0]),
          fuj_mul_lo(w_q, t_q[7:0]),
          fuj_mul_lo(w_i, t_i[7:0])
        };
        reg [4*HI_W-1:0] hi_s15;
        reg [4*LO_W-1:0] lo_s15;
        reg [2*C_W-1:0] c_s16;

        wire [C_W-1:0] p_ii = cs_ext(hi_s15[0*HI_W+:HI_W], lo_s15[0*LO_W+:LO_W]);
        wire [C_W-1:0] p_qq = cs_ext(hi_s15[1*HI_W+:HI_W], lo_s15[1*LO_W+:LO_W]);
        wire [C_W-1:0] p_iq = cs_ext(hi_s15[2*HI_W+:HI_W], lo_s15[2*LO_W+:LO_W]);
        wire [C_W-1:0] p_qi = cs_ext(hi_s15[3*HI_W+:HI_W], lo_s15[3*LO_W+:LO_W]);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hi_s15 <= {(4 * HI_W) {1'b0}};
            lo_s15 <= {(4 * LO_W) {1'b0}};
            c_s16  <= {(2 * C_W) {1'b0}};
          end else if (adv) begin
            hi_s15 <= hi;
            lo_s15 <= lo;
            c_s16  <= {p_iq + p_qi, p_ii - p_qq};
          end
        end

        assign cs_c_s16[(gw*NSMP+gs)*2*C_W+:2*C_W] = c_s16;
      end
    end
  endgenerate

  // SUM AND SATURATION
  // Each output component is one sum of the main sample, the rounding half
  // and the pulse products, rounded and saturated once.

  // Samples before n = 0 are zero for the next stage and the basis terms, so
  // the output of a beat entered before beat 0 is cleared. It would
  // otherwise carry the start of a pulse from a peak in beats 0 to 6.
  reg [LAT_STAGE-2:0] cs_live_q;
  reg [2*NSMP*RND_W-1:0] cs_rnd_s17;
  wire [2*NSMP*RND_W-1:0] cs_rnd;
  wire [FUJ_BEAT_W-1:0] cs_y;

  generate
    for (gs = 0; gs < NSMP; gs = gs + 1) begin : g_sum
      for (gc = 0; gc < 2; gc = gc + 1) begin : g_comp
        localparam integer OUT = 2 * gs + gc;

        wire [FUJ_SW-1:0] v = cs_v_s16[OUT*FUJ_SW+:FUJ_SW];
        wire [FUJ_RND_W-1:0] part[0:NALLOC];
        wire [RND_W-1:0] rnd_q = cs_rnd_s17[OUT*RND_W+:RND_W];

        assign part[0] = {{(FUJ_RND_W - FUJ_SW - SHIFT) {v[FUJ_SW-1]}}, v, {SHIFT{1'b0}}};

        for (gw = 0; gw < NALLOC; gw = gw + 1) begin : g_term
          wire [C_W-1:0] c = cs_c_s16[((gw*NSMP+gs)*2+gc)*C_W+:C_W];

          assign part[gw+1] = part[gw] - {{(FUJ_RND_W - C_W) {c[C_W-1]}}, c};
        end

        // verilator lint_off UNUSEDSIGNAL
        wire [FUJ_RND_W-1:0] rnd = fuj_rnd(part[NALLOC], SHIFT);
        // verilator lint_on UNUSEDSIGNAL

        assign cs_rnd[OUT*RND_W+:RND_W] = rnd[RND_W-1:0];
        assign cs_y[OUT*FUJ_SW+:FUJ_SW] = fuj_sat({{(FUJ_RND_W - RND_W) {rnd_q[RND_W-1]}}, rnd_q});
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_live_q  <= {(LAT_STAGE - 1) {1'b0}};
      cs_live_o  <= 1'b0;
      cs_rnd_s17 <= {(2 * NSMP * RND_W) {1'b0}};
      cs_beat_o  <= {FUJ_BEAT_W{1'b0}};
    end else if (adv) begin
      cs_live_q  <= {cs_live_q[LAT_STAGE-3:0], cs_live_i};
      cs_live_o  <= cs_live_q[LAT_STAGE-2];
      cs_rnd_s17 <= cs_rnd;
      cs_beat_o  <= cs_live_q[LAT_STAGE-2] ? cs_y : {FUJ_BEAT_W{1'b0}};
    end
  end

endmodule
