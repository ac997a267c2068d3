// Interpolation, up-shift and saturating sum of the corrections with the main signal.
module fuj_interp_comb #(
    parameter integer FIFTH_EN = 1
) (
    clk,
    rst_n,
    adv,
    ic_x_i,
    ic_z_i,
    ic_z_upper_i,
    ic_k_i,
    ic_itap_i,
    ic_beat_o,
    ic_sat_o
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_rnd_sat.vh"

  localparam integer NPAIR_ON = (FIFTH_EN != 0) ? FUJ_NPAIR : 1;
  localparam integer NSMP = 2;
  localparam integer NWIN = 8;
  localparam integer PAIR_TAP_W = 2 * FUJ_XTAPS * FUJ_TAP_W;  // {upper, lower}
  localparam integer PAIR_K_W = NSMP * FUJ_PHASE_IDX_W;
  localparam integer R_W = FUJ_SW + 1 + FUJ_TRIG_W;
  localparam integer MAIN_DELAY = 40;  // input to the combiner
  localparam integer MAIN_SHIFT = 15;
  localparam integer CMB_W = R_W + 2;  // main signal, two corrections and the rounding half
  localparam integer RND_W = CMB_W - MAIN_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire [FUJ_BEAT_W-1:0] ic_x_i;  // beat entering the forward path
  input wire [NPAIR_ON*FUJ_CPLX_W-1:0] ic_z_i;  // predistorter output per pair
  input wire [NPAIR_ON-1:0] ic_z_upper_i;
  input wire [NPAIR_ON*PAIR_K_W-1:0] ic_k_i;  // table indexes of the beat leaving the filters
  input wire [NPAIR_ON*PAIR_TAP_W-1:0] ic_itap_i;
  output reg [FUJ_BEAT_W-1:0] ic_beat_o;
  output reg ic_sat_o;

  // MAIN PATH DELAY
  reg [MAIN_DELAY*FUJ_BEAT_W-1:0] ic_x_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_x_q <= {(MAIN_DELAY * FUJ_BEAT_W) {1'b0}};
    end else if (adv) begin
      ic_x_q <= {ic_x_q[(MAIN_DELAY-1)*FUJ_BEAT_W-1:0], ic_x_i};
    end
  end

  wire [FUJ_BEAT_W-1:0] ic_x_s0 = ic_x_q[(MAIN_DELAY-1)*FUJ_BEAT_W+:FUJ_BEAT_W];

  // PER PAIR, FILTERS AND UP-SHIFT
  // The predistorter delivers z_L[m] one cycle before z_U[m]. While z_U is on
  // the input the even beat is filtered, and the upper window takes z_U
  // straight from the input because it is not in the history yet.
  wire [NPAIR_ON*NSMP*2*R_W-1:0] ic_r_s0;

  genvar gp;
  generate
    for (gp = 0; gp < NPAIR_ON; gp = gp + 1) begin : g_pair
      wire [FUJ_CPLX_W-1:0] z = ic_z_i[gp*FUJ_CPLX_W+:FUJ_CPLX_W];
      wire even_slot = ic_z_upper_i[gp];
      reg [NWIN*FUJ_CPLX_W-1:0] hist_l_q;
      reg [NWIN*FUJ_CPLX_W-1:0] hist_u_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist_l_q <= {(NWIN * FUJ_CPLX_W) {1'b0}};
          hist_u_q <= {(NWIN * FUJ_CPLX_W) {1'b0}};
        end else if (adv) begin
          if (even_slot) begin
            hist_u_q <= {hist_u_q[(NWIN-1)*FUJ_CPLX_W-1:0], z};
          end else begin
            hist_l_q <= {hist_l_q[(NWIN-1)*FUJ_CPLX_W-1:0], z};
          end
        end
      end

      wire [NWIN*FUJ_CPLX_W-1:0] win_u = even_slot ?
          {hist_u_q[(NWIN-1)*FUJ_CPLX_W-1:0], z} : hist_u_q;
      wire [NSMP*FUJ_CPLX_W-1:0] w_l;
      wire [NSMP*FUJ_CPLX_W-1:0] w_u;

      fuj_interp_fir u_fir_l (
          .clk     (clk),
          .rst_n   (rst_n),
          .adv     (adv),
          .if_win_i(hist_l_q),
          .if_odd_i(~even_slot),
          .if_tap_i(ic_itap_i[gp*PAIR_TAP_W+:PAIR_TAP_W/2]),
          .if_w_o  (w_l)
      );

      fuj_interp_fir u_fir_u (
          .clk     (clk),
          .rst_n   (rst_n),
          .adv     (adv),
          .if_win_i(win_u),
          .if_odd_i(~even_slot),
          .if_tap_i(ic_itap_i[gp*PAIR_TAP_W+PAIR_TAP_W/2+:PAIR_TAP_W/2]),
          .if_w_o  (w_u)
      );

      fuj_upshift u_upshift (
          .clk    (clk),
          .rst_n  (rst_n),
          .adv    (adv),
          .us_wl_i(w_l),
          .us_wu_i(w_u),
          .us_k_i (ic_k_i[gp*PAIR_K_W+:PAIR_K_W]),
          .us_r_o (ic_r_s0[gp*NSMP*2*R_W+:NSMP*2*R_W])
      );
    end
  endgenerate

  // COMBINER
  wire [NSMP*2-1:0] ic_ovf;
  wire [FUJ_BEAT_W-1:0] ic_y;

  genvar gc;
  generate
    for (gc = 0; gc < NSMP * 2; gc = gc + 1) begin : g_comp
      wire [FUJ_SW-1:0] x = ic_x_s0[gc*FUJ_SW+:FUJ_SW];
      wire [FUJ_RND_W-1:0] x_term = {
        {(FUJ_RND_W - FUJ_SW - MAIN_SHIFT) {x[FUJ_SW-1]}}, x, {MAIN_SHIFT{1'b0}}
      };
      wire [R_W-1:0] r3 = ic_r_s0[gc*R_W+:R_W];
      wire [FUJ_RND_W-1:0] r3_term = {{(FUJ_RND_W - R_W) {r3[R_W-1]}}, r3};
      wire [FUJ_RND_W-1:0] r5_term;

      if (FIFTH_EN != 0) begin : g_fifth
        wire [R_W-1:0] r5 = ic_r_s0[(NSMP*2+gc)*R_W+:R_W];
        assign r5_term = {{(FUJ_RND_W - R_W) {r5[R_W-1]}}, r5};
      end else begin : g_third
        assign r5_term = {FUJ_RND_W{1'b0}};
      end

      // verilator lint_off UNUSEDSIGNAL
      wire [FUJ_RND_W-1:0] rnd = fuj_rnd(x_term + r3_term + r5_term, MAIN_SHIFT);
      // verilator lint_on UNUSEDSIGNAL
      wire [FUJ_RND_W-1:0] rnd_ext;
      reg [RND_W-1:0] rnd_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rnd_s1 <= {RND_W{1'b0}};
        end else if (adv) begin
          rnd_s1 <= rnd[RND_W-1:0];
        end
      end

      assign rnd_ext = {{(FUJ_RND_W - RND_W) {rnd_s1[RND_W-1]}}, rnd_s1};
      assign ic_ovf[gc] = fuj_ovf(rnd_ext);
      assign ic_y[gc*FUJ_SW+:FUJ_SW] = fuj_sat(rnd_ext);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_beat_o <= {FUJ_BEAT_W{1'b0}};
      ic_sat_o  <= 1'b0;
    end else if (adv) begin
      ic_beat_o <= ic_y;
      ic_sat_o  <= |ic_ovf;
    end
  end

endmodule
