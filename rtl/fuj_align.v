// Loop delay search of the adaptation engine with the stored delay of every chain and sub-band.
module fuj_align #(
    parameter integer N_CHAIN   = 8,
    parameter integer FARROW_EN = 1
) (
    clk,
    rst_n,
    slot_clear,
    al_start,
    al_chain,
    al_sb,
    al_nom_delay,
    al_q,
    al_bank_zero,
    al_half,
    al_done,
    al_outcome,
    al_energy,
    al_delay_int,
    al_delay_frac,
    al_rp_start,
    al_rp_delay,
    al_rp_len,
    rp_valid,
    rp_ready,
    rp_phi,
    rp_err,
    rp_last,
    rp_done,
    al_reconfig_i,
    al_live_i,
    al_delay_o
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;
  localparam integer NLANE = 16;
  localparam integer LANE_W = 128;  // {Eo, XQ, XI}
  localparam integer X_W = 43;
  localparam integer E_W = 42;
  localparam integer PW_W = 84;
  localparam integer LAG_W = 7;
  localparam integer TAG_W = 1 + LAG_W + E_W;  // {energy product, lag, Eo}
  localparam integer DI_W = 12;
  localparam integer LEN_W = 12;
  localparam integer CNT_W = 11;
  localparam integer NENTRY = N_CHAIN * FUJ_NSB;
  localparam integer BYTE_W = 8;
  localparam integer SQ_W = 2 * FUJ_SW + 1;
  localparam [CNT_W-1:0] NREF = 11'd1024;
  localparam [LEN_W-1:0] PASS_LEN = 12'd1039;  // 1,024 samples for every lane of a pass
  localparam [LEN_W-1:0] LAST_LEN = 12'd1024;  // the last pass keeps lane 0 only
  localparam [2:0] PASS_LAST = 3'd4;
  localparam [4:0] DRAIN_FULL = 5'd16;
  localparam signed [DI_W-1:0] LAG_FIRST = -12'sd32;
  localparam signed [DI_W-1:0] NEAR_LO = -12'sd33;
  localparam signed [DI_W-1:0] NEAR_HI = 12'sd32;
  localparam signed [LAG_W-1:0] LAG_MIN = -7'sd32;
  localparam signed [LAG_W-1:0] LAG_MAX = 7'sd32;
  localparam [DI_W+2:0] HALF_UP = 15'd4;  // eighths
  localparam [DI_W+2:0] HALF_DOWN = 15'h7ffc;  // minus 4 eighths

  // search states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REQ = 3'd1;  // replay of the next pass asked for
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;  // last lags, quality and eighths
  localparam [2:0] ST_SEL = 3'd4;  // measured delay and stored entry ready

  input wire clk;
  input wire rst_n;
  input wire slot_clear;
  input wire al_start;
  input wire [2:0] al_chain;
  input wire [1:0] al_sb;
  input wire [FUJ_NOM_DELAY_W-1:0] al_nom_delay;
  input wire [FUJ_ALIGN_Q_W-1:0] al_q;
  input wire al_bank_zero;
  input wire al_half;  // the reference start fell one cycle before an observation sample
  output reg al_done;
  output reg [FUJ_OUT_W-1:0] al_outcome;
  output wire [FUJ_ACC_W-1:0] al_energy;
  output reg [DI_W-1:0] al_delay_int;
  output reg [2:0] al_delay_frac;
  output reg al_rp_start;
  output reg [DI_W-1:0] al_rp_delay;
  output reg [LEN_W-1:0] al_rp_len;
  input wire rp_valid;
  output wire rp_ready;
  input wire [YW-1:0] rp_phi;
  input wire [FUJ_CPLX_W-1:0] rp_err;
  input wire rp_last;
  input wire rp_done;
  input wire [N_CHAIN*FUJ_NPAIR-1:0] al_reconfig_i;
  input wire al_live_i;  // the slot runs and no outcome is decided in this cycle
  output wire [NENTRY*FUJ_DELAY_W-1:0] al_delay_o;

  // SEARCH CONTROL
  reg [2:0] al_state_q;
  reg [2:0] al_pass_q;
  reg [CNT_W:0] al_count_q;  // samples taken in this pass
  reg al_done_seen_q;
  reg al_last_ok_q;  // rp_last came with the last sample
  reg al_bad_q;  // a replay ended early, the search cannot pass
  reg al_stale_q;  // the pair was reconfigured during the search
  reg [4:0] al_drain_q;  // lanes still to leave
  reg [LAG_W-1:0] al_drain_lag_q;
  reg al_ph0_q;  // stage 1 holds the real-part cycle of a sample
  reg al_ph1_q;  // stage 1 holds the imaginary-part cycle
  reg al_valid_s2;
  reg al_ph_s2;
  reg al_valid_s3;
  reg al_ph_s3;
  reg al_ea_en_s2;
  reg al_ea_en_s3;
  wire pk_done;

  wire al_go = al_start & ~slot_clear;
  wire al_take = rp_valid & rp_ready;
  wire al_busy_pipe = al_ph0_q | al_ph1_q | al_valid_s2 | al_valid_s3;
  wire [LEN_W-1:0] al_len = (al_pass_q == PASS_LAST) ? LAST_LEN : PASS_LEN;
  wire al_pass_end = (al_state_q == ST_RUN) & (al_done_seen_q | rp_done) & ~al_busy_pipe &
      (al_drain_q == 5'd0);
  wire al_short = ~al_last_ok_q | (al_count_q != {1'b0, al_len[CNT_W-1:0]});
  wire al_drain_go;

  assign rp_ready = (al_state_q == ST_RUN) & ~al_ph0_q & (al_drain_q == 5'd0) &
      (al_count_q != {1'b0, al_len[CNT_W-1:0]}) & ~slot_clear;

  wire signed [DI_W-1:0] al_pass_base = LAG_FIRST + $signed({5'd0, al_pass_q, 4'd0});
  wire [FUJ_NPAIR*8-1:0] al_reconfig_pad = {
    {(FUJ_NPAIR * 8 - N_CHAIN * FUJ_NPAIR) {1'b0}}, al_reconfig_i
  };
  wire al_own_reconfig = al_reconfig_pad[{al_chain, al_sb[1]}];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_state_q <= ST_IDLE;
      al_pass_q <= 3'd0;
      al_count_q <= {(CNT_W + 1) {1'b0}};
      al_done_seen_q <= 1'b0;
      al_last_ok_q <= 1'b0;
      al_bad_q <= 1'b0;
      al_stale_q <= 1'b0;
      al_drain_q <= 5'd0;
      al_drain_lag_q <= {LAG_W{1'b0}};
      al_rp_start <= 1'b0;
      al_rp_delay <= {DI_W{1'b0}};
      al_rp_len <= {LEN_W{1'b0}};
    end else if (slot_clear || al_go) begin
      al_state_q <= slot_clear ? ST_IDLE : ST_REQ;
      al_pass_q <= 3'd0;
      al_count_q <= {(CNT_W + 1) {1'b0}};
      al_done_seen_q <= 1'b0;
      al_last_ok_q <= 1'b0;
      al_bad_q <= 1'b0;
      al_stale_q <= 1'b0;
      al_drain_q <= 5'd0;
      al_rp_start <= 1'b0;
    end else begin
      al_rp_start <= 1'b0;
      if ((al_state_q != ST_IDLE) && al_own_reconfig) al_stale_q <= 1'b1;

      if (al_drain_go) begin
        al_drain_q <= al_drain_q - 5'd1;
        al_drain_lag_q <= al_drain_lag_q + 1'b1;
      end

      case (al_state_q)
        ST_REQ: begin
          al_rp_start <= 1'b1;
          al_rp_delay <= {1'b0, al_nom_delay} + al_pass_base;
          al_rp_len <= al_len;
          al_count_q <= {(CNT_W + 1) {1'b0}};
          al_done_seen_q <= 1'b0;
          al_last_ok_q <= 1'b0;
          al_state_q <= ST_RUN;
        end
        ST_RUN: begin
          if (rp_done) al_done_seen_q <= 1'b1;
          if (al_take) begin
            al_count_q   <= al_count_q + 1'b1;
            al_last_ok_q <= rp_last & (al_count_q == {1'b0, al_len[CNT_W-1:0]} - 1'b1);
          end
          if (al_pass_end) begin
            if (al_short) al_bad_q <= 1'b1;
            al_drain_lag_q <= al_pass_base[LAG_W-1:0];
            if (al_pass_q == PASS_LAST) begin
              al_drain_q <= 5'd1;
              al_state_q <= ST_WAIT;
            end else begin
              al_drain_q <= DRAIN_FULL;
              al_pass_q  <= al_pass_q + 3'd1;
              al_state_q <= ST_REQ;
            end
          end
        end
        ST_WAIT: begin
          if (pk_done) al_state_q <= ST_SEL;
        end
        ST_SEL:  al_state_q <= ST_IDLE;
        default: al_state_q <= ST_IDLE;
      endcase
    end
  end

  // REFERENCE HISTORY
  // Lane i multiplies o[j + delay] by a[j - i], so a pass of 1,039 samples
  // gives each of the 16 lanes its full window of 1,024.
  wire [FUJ_CPLX_W-1:0] al_a_in = al_sb[1] ? rp_phi[FUJ_CPLX_W+:FUJ_CPLX_W] : rp_phi[0+:FUJ_CPLX_W];
  // verilator lint_off UNUSEDSIGNAL
  wire [FUJ_CPLX_W-1:0] al_unused_y3 = rp_phi[2*FUJ_CPLX_W+:FUJ_CPLX_W];
  // verilator lint_on UNUSEDSIGNAL
  reg [NLANE*FUJ_CPLX_W-1:0] al_hist_q;
  reg [NLANE-1:0] al_win_q;  // the sample at that lag lies in the window

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_win_q <= {NLANE{1'b0}};
      al_ph0_q <= 1'b0;
      al_ph1_q <= 1'b0;
      al_valid_s2 <= 1'b0;
      al_ph_s2 <= 1'b0;
      al_valid_s3 <= 1'b0;
      al_ph_s3 <= 1'b0;
      al_ea_en_s2 <= 1'b0;
      al_ea_en_s3 <= 1'b0;
    end else if (slot_clear || al_go) begin
      al_win_q <= {NLANE{1'b0}};
      al_ph0_q <= 1'b0;
      al_ph1_q <= 1'b0;
      al_valid_s2 <= 1'b0;
      al_valid_s3 <= 1'b0;
      al_ea_en_s2 <= 1'b0;
      al_ea_en_s3 <= 1'b0;
    end else begin
      if (al_state_q == ST_REQ) al_win_q <= {NLANE{1'b0}};
      else if (al_take) al_win_q <= {al_win_q[NLANE-2:0], al_count_q < {1'b0, NREF}};
      al_ph0_q <= al_take;
      al_ph1_q <= al_ph0_q;
      al_valid_s2 <= al_ph0_q | al_ph1_q;
      al_ph_s2 <= al_ph1_q;
      al_valid_s3 <= al_valid_s2;
      al_ph_s3 <= al_ph_s2;
      al_ea_en_s2 <= al_ph1_q & al_win_q[0] & (al_pass_q == 3'd0);
      al_ea_en_s3 <= al_ea_en_s2;
    end
  end

  // BROADCAST OPERANDS
  // The observation components swap after the real-part cycle. The squarer
  // takes the observation sample first and the newest reference sample second.
  reg [FUJ_SW-1:0] al_o0_s1;
  reg [FUJ_SW-1:0] al_o1_s1;
  reg [FUJ_SW-1:0] al_e0_s1;
  reg [FUJ_SW-1:0] al_e1_s1;

  always @(posedge clk) begin
    if (al_take) begin
      al_hist_q <= {al_hist_q[(NLANE-1)*FUJ_CPLX_W-1:0], al_a_in};
      al_o0_s1  <= rp_err[0+:FUJ_SW];
      al_o1_s1  <= rp_err[FUJ_SW+:FUJ_SW];
      al_e0_s1  <= rp_err[0+:FUJ_SW];
      al_e1_s1  <= rp_err[FUJ_SW+:FUJ_SW];
    end else if (al_ph0_q) begin
      al_o0_s1 <= al_o1_s1;
      al_o1_s1 <= al_o0_s1;
      al_e0_s1 <= al_hist_q[0+:FUJ_SW];
      al_e1_s1 <= al_hist_q[FUJ_SW+:FUJ_SW];
    end
  end

  // SQUARED MAGNITUDE
  wire signed [FUJ_SW-1:0] e0 = al_e0_s1;
  wire signed [FUJ_SW-1:0] e1 = al_e1_s1;
  wire signed [BYTE_W-1:0] e0_hi = al_e0_s1[FUJ_SW-1:BYTE_W];
  wire signed [BYTE_W:0] e0_lo = {1'b0, al_e0_s1[BYTE_W-1:0]};
  wire signed [BYTE_W-1:0] e1_hi = al_e1_s1[FUJ_SW-1:BYTE_W];
  wire signed [BYTE_W:0] e1_lo = {1'b0, al_e1_s1[BYTE_W-1:0]};
  reg signed [FUJ_SW+BYTE_W-1:0] al_sq0_hi_s2;
  reg signed [FUJ_SW+BYTE_W:0] al_sq0_lo_s2;
  reg signed [FUJ_SW+BYTE_W-1:0] al_sq1_hi_s2;
  reg signed [FUJ_SW+BYTE_W:0] al_sq1_lo_s2;
  reg signed [SQ_W-1:0] al_sq_s3;

  always @(posedge clk) begin
    al_sq0_hi_s2 <= e0 * e0_hi;
    al_sq0_lo_s2 <= e0 * e0_lo;
    al_sq1_hi_s2 <= e1 * e1_hi;
    al_sq1_lo_s2 <= e1 * e1_lo;
  end

  wire signed [SQ_W-1:0] sq0_hi = {al_sq0_hi_s2[FUJ_SW+BYTE_W-1], al_sq0_hi_s2, {BYTE_W{1'b0}}};
  wire signed [SQ_W-1:0] sq0_lo = {
    {(SQ_W - FUJ_SW - BYTE_W - 1) {al_sq0_lo_s2[FUJ_SW+BYTE_W]}}, al_sq0_lo_s2
  };
  wire signed [SQ_W-1:0] sq1_hi = {al_sq1_hi_s2[FUJ_SW+BYTE_W-1], al_sq1_hi_s2, {BYTE_W{1'b0}}};
  wire signed [SQ_W-1:0] sq1_lo = {
    {(SQ_W - FUJ_SW - BYTE_W - 1) {al_sq1_lo_s2[FUJ_SW+BYTE_W]}}, al_sq1_lo_s2
  };

  always @(posedge clk) begin
    al_sq_s3 <= sq0_hi + sq0_lo + sq1_hi + sq1_lo;
  end

  // The sum of two squares is below 2^31 + 1, so the sign bit is always clear.
  wire [2*FUJ_SW-1:0] al_sq_mag = al_sq_s3[2*FUJ_SW-1:0];
  // verilator lint_off UNUSEDSIGNAL
  wire al_sq_sign = al_sq_s3[SQ_W-1];
  // verilator lint_on UNUSEDSIGNAL

  // REFERENCE ENERGY
  reg [E_W-1:0] al_ea_q;

  always @(posedge clk) begin
    if (al_go) al_ea_q <= {E_W{1'b0}};
    else if (al_ea_en_s3) al_ea_q <= al_ea_q + {{(E_W - 2 * FUJ_SW) {1'b0}}, al_sq_mag};
  end

  assign al_energy = {{(FUJ_ACC_W - E_W) {1'b0}}, al_ea_q};

  // LANES
  // A drained lane takes the contents of the one above it, so lane 0 always
  // holds the lowest lag not yet sent and the top lane fills with zeros.
  wire [(NLANE+1)*LANE_W-1:0] al_lane_acc;
  wire al_valid_s1 = al_ph0_q | al_ph1_q;

  assign al_lane_acc[NLANE*LANE_W+:LANE_W] = {LANE_W{1'b0}};

  genvar gl;
  generate
    for (gl = 0; gl < NLANE; gl = gl + 1) begin : g_lane
      fuj_align_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .ln_clear_i(al_go),
          .ln_en_s1_i(al_valid_s1 & al_win_q[gl]),
          .ln_a_s1_i (al_hist_q[gl*FUJ_CPLX_W+:FUJ_CPLX_W]),
          .ln_o0_s1_i(al_o0_s1),
          .ln_o1_s1_i(al_o1_s1),
          .ln_ph_s2_i(al_ph_s2),
          .ln_ph_s3_i(al_ph_s3),
          .ln_eo_s3_i(al_sq_mag),
          .ln_shift_i(al_drain_go),
          .ln_next_i (al_lane_acc[(gl+1)*LANE_W+:LANE_W]),
          .ln_acc_o  (al_lane_acc[gl*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // DRAIN TO THE PEAK POWER MULTIPLIER
  wire mu_ready;
  wire mu_valid;
  wire [PW_W-1:0] mu_prod;
  wire [TAG_W-1:0] mu_tag;
  wire pk_mul_load;
  wire [E_W-1:0] pk_mul_x;
  wire [E_W-1:0] pk_mul_y;
  wire signed [X_W-1:0] dr_xi = al_lane_acc[0+:X_W];
  wire signed [X_W-1:0] dr_xq = al_lane_acc[X_W+:X_W];
  wire [E_W-1:0] dr_eo = al_lane_acc[2*X_W+:E_W];
  wire [X_W-1:0] dr_xi_abs = dr_xi[X_W-1] ? -dr_xi : dr_xi;
  wire [X_W-1:0] dr_xq_abs = dr_xq[X_W-1] ? -dr_xq : dr_xq;
  // verilator lint_off UNUSEDSIGNAL
  wire dr_abs_top = dr_xi_abs[X_W-1] | dr_xq_abs[X_W-1];
  // verilator lint_on UNUSEDSIGNAL

  assign al_drain_go = (al_drain_q != 5'd0) & mu_ready & ~slot_clear & ~al_go;

  wire mu_load = al_drain_go | pk_mul_load;
  wire [E_W-1:0] mu_x = al_drain_go ? dr_xi_abs[E_W-1:0] : pk_mul_x;
  wire [E_W-1:0] mu_y = al_drain_go ? dr_xi_abs[E_W-1:0] : pk_mul_y;
  wire [E_W-1:0] mu_u = al_drain_go ? dr_xq_abs[E_W-1:0] : {E_W{1'b0}};
  wire [E_W-1:0] mu_v = al_drain_go ? dr_xq_abs[E_W-1:0] : {E_W{1'b0}};
  wire [TAG_W-1:0] mu_tag_in = {~al_drain_go, al_drain_lag_q, dr_eo};

  fuj_align_mul #(
      .TAG_W(TAG_W)
  ) u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .mu_clear_i(slot_clear | al_go),
      .mu_load_i (mu_load),
      .mu_x_i    (mu_x),
      .mu_y_i    (mu_y),
      .mu_u_i    (mu_u),
      .mu_v_i    (mu_v),
      .mu_tag_i  (mu_tag_in),
      .mu_ready_o(mu_ready),
      .mu_valid_o(mu_valid),
      .mu_prod_o (mu_prod),
      .mu_tag_o  (mu_tag)
  );

  // PEAK, QUALITY AND EIGHTHS
  wire pk_quality;
  wire [LAG_W-1:0] pk_lag;
  wire [3:0] pk_k;

  fuj_align_peak u_peak (
      .clk            (clk),
      .rst_n          (rst_n),
      .pk_clear_i     (slot_clear | al_go),
      .pk_valid_i     (mu_valid & ~mu_tag[TAG_W-1]),
      .pk_pw_i        (mu_prod),
      .pk_eo_i        (mu_tag[E_W-1:0]),
      .pk_lag_i       (mu_tag[E_W+:LAG_W]),
      .pk_ea_i        (al_ea_q),
      .pk_q_i         (al_q),
      .pk_mul_load_o  (pk_mul_load),
      .pk_mul_x_o     (pk_mul_x),
      .pk_mul_y_o     (pk_mul_y),
      .pk_mul_ready_i (mu_ready),
      .pk_prod_valid_i(mu_valid & mu_tag[TAG_W-1]),
      .pk_prod_i      (mu_prod),
      .pk_done_o      (pk_done),
      .pk_quality_o   (pk_quality),
      .pk_lag_o       (pk_lag),
      .pk_k_o         (pk_k)
  );

  // STORED DELAYS
  reg [NENTRY*FUJ_DELAY_W-1:0] al_store_q;
  reg [NENTRY-1:0] al_half_store_q;  // half bit of the slot that measured each entry
  reg [FUJ_DELAY_W-1:0] al_entry_q;  // stored entry of the owner sub-band
  reg al_entry_half_q;
  reg [DI_W+2:0] al_used_q;  // stored delay in eighths, moved to this slot's half bit
  reg [DI_W-1:0] al_meas_di_q;
  reg [2:0] al_meas_f_q;
  reg al_edge_q;
  reg al_entry_near_q;
  wire [8*FUJ_NSB*FUJ_DELAY_W-1:0] al_store_pad = {
    {((8 - N_CHAIN) * FUJ_NSB * FUJ_DELAY_W) {1'b0}}, al_store_q
  };
  wire [4:0] al_entry_idx = {al_chain, al_sb};
  wire [8*FUJ_NSB-1:0] al_half_pad = {{((8 - N_CHAIN) * FUJ_NSB) {1'b0}}, al_half_store_q};
  wire signed [DI_W-1:0] pk_lag_ext = {{(DI_W - LAG_W) {pk_lag[LAG_W-1]}}, pk_lag};
  wire signed [DI_W-1:0] pk_floor = {DI_W{pk_k[3]}};  // floor(k / 8) for k in -4..4

  // A stored delay counts only inside the slot's window D0 - 33 .. D0 + 32,
  // because the capture holds no samples for a delay far from D0.
  wire signed [DI_W-1:0] al_entry_off = al_entry_q[DI_W-1:0] - {1'b0, al_nom_delay};

  // A slot whose reference start falls one cycle before an observation sample
  // sees the loop half a sub-band sample shorter than one where they coincide,
  // so a stored delay moves by 4 eighths when the half bits differ.
  wire [DI_W+2:0] al_entry_eighths = {al_entry_q[DI_W-1:0], al_entry_q[DI_W+:3]};
  wire [DI_W+2:0] al_half_step = (al_entry_half_q == al_half) ? {(DI_W + 3) {1'b0}} :
      al_half ? HALF_DOWN : HALF_UP;

  always @(posedge clk) begin
    if (al_state_q == ST_WAIT) begin
      al_entry_near_q <= (al_entry_off >= NEAR_LO) & (al_entry_off <= NEAR_HI);
      al_entry_q <= al_store_pad[al_entry_idx*FUJ_DELAY_W+:FUJ_DELAY_W];
      al_entry_half_q <= al_half_pad[al_entry_idx];
      al_used_q <= al_entry_eighths + al_half_step;
      al_meas_di_q <= {1'b0, al_nom_delay} + pk_lag_ext + pk_floor;
      al_meas_f_q <= pk_k[2:0];
      al_edge_q <= (pk_lag == LAG_MIN) | (pk_lag == LAG_MAX);
    end
  end

  // OUTCOME
  wire st_valid = al_entry_q[FUJ_DELAY_W-1] & al_entry_near_q;
  wire st_pass = pk_quality & ~al_bad_q;
  // A loaded bank with a usable delay keeps it whatever the search found, so
  // only a measurement can fail at the search edge.
  wire st_keep = st_valid & ~al_bank_zero;
  wire st_measure = st_pass & ~al_edge_q & ~st_keep;
  // A loaded bank with no usable delay runs at the nominal delay.
  wire st_nominal = ~al_bad_q & ~pk_quality & ~st_valid & ~al_bank_zero;
  wire st_fail = al_bad_q | (st_pass & al_edge_q & ~st_keep) |
      (~st_pass & ~st_valid & al_bank_zero);
  wire [FUJ_DELAY_W-1:0] st_new = {1'b1, al_meas_f_q, al_meas_di_q};

  // STORE IN THE DONE CYCLE
  // A measured delay is written at the end of the done cycle, in which the
  // scheduler tests the reference energy for LOW_SIGNAL, and only while the
  // slot is live. A slot ended by then stores nothing and its search runs on
  // to the slot clear. The entry and half bit are held from the select cycle.
  reg al_store_pend_q;  // a measured delay waits for the done cycle
  reg [4:0] al_store_idx_q;
  reg al_store_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) al_store_pend_q <= 1'b0;
    else if (slot_clear || al_go) al_store_pend_q <= 1'b0;
    else al_store_pend_q <= (al_state_q == ST_SEL) & st_measure;
  end

  always @(posedge clk) begin
    if (al_state_q == ST_SEL) begin
      al_store_idx_q  <= al_entry_idx;
      al_store_half_q <= al_half;
    end
  end

  // A reconfiguration up to the select cycle marks the search stale, and
  // one in the done cycle clears the entry over the store.
  wire st_write = al_store_pend_q & ~al_stale_q & al_live_i;

  // Without the Farrow stage a delay is rounded to the nearest sub-band
  // sample, halves up, so a stored delay moved by the half bit stays within
  // half a sample of the loop.
  wire [DI_W-1:0] al_meas_round = al_meas_di_q + {{(DI_W - 1) {1'b0}}, al_meas_f_q[2]};
  wire [DI_W-1:0] al_used_round = al_used_q[DI_W+2:3] + {{(DI_W - 1) {1'b0}}, al_used_q[2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_done <= 1'b0;
      al_outcome <= FUJ_OUT_UPDATE;
      al_delay_int <= {DI_W{1'b0}};
      al_delay_frac <= 3'd0;
    end else if (slot_clear) begin
      al_done <= 1'b0;
    end else begin
      al_done <= 1'b0;
      if (al_state_q == ST_SEL) begin
        al_done <= 1'b1;
        al_outcome <= st_fail ? FUJ_OUT_ALIGN_FAIL : FUJ_OUT_UPDATE;
        if (st_measure) begin
          al_delay_int  <= (FARROW_EN != 0) ? al_meas_di_q : al_meas_round;
          al_delay_frac <= (FARROW_EN != 0) ? al_meas_f_q : 3'd0;
        end else if (st_nominal) begin
          al_delay_int  <= {1'b0, al_nom_delay};
          al_delay_frac <= 3'd0;
        end else begin
          al_delay_int  <= (FARROW_EN != 0) ? al_used_q[DI_W+2:3] : al_used_round;
          al_delay_frac <= (FARROW_EN != 0) ? al_used_q[2:0] : 3'd0;
        end
      end
    end
  end

  // A reconfiguration of the pair wins over a store in the same cycle.
  genvar ge;
  generate
    for (ge = 0; ge < NENTRY; ge = ge + 1) begin : g_entry
      localparam integer PAIR_BIT = (ge / FUJ_NSB) * FUJ_NPAIR + (ge % FUJ_NSB) / 2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          al_store_q[ge*FUJ_DELAY_W+:FUJ_DELAY_W] <= {FUJ_DELAY_W{1'b0}};
          al_half_store_q[ge] <= 1'b0;
        end else if (al_reconfig_i[PAIR_BIT]) begin
          al_store_q[ge*FUJ_DELAY_W+:FUJ_DELAY_W] <= {FUJ_DELAY_W{1'b0}};
          al_half_store_q[ge] <= 1'b0;
        end else if (st_write && (al_store_idx_q == ge)) begin
          al_store_q[ge*FUJ_DELAY_W+:FUJ_DELAY_W] <= st_new;
          al_half_store_q[ge] <= al_store_half_q;
        end
      end
    end
  endgenerate

  assign al_delay_o = al_store_q;
endmodule
