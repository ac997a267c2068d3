// Replay of the captured reference through basis generator, extractor and region filters to the accumulator.
module fuj_regen (
    clk,
    rst_n,
    slot_clear,
    rg_start_i,
    rg_upper_i,
    rg_freq_i,
    rg_tap_l_i,
    rg_tap_u_i,
    rg_rtap_i,
    rg_phase_i,
    rg_offset_i,
    rg_warm_i,
    rg_len_i,
    rg_busy_o,
    rg_done_o,
    rg_ref_rd_o,
    rg_ref_addr_o,
    rg_ref_data_i,
    rg_obs_rd_o,
    rg_obs_addr_o,
    rg_obs_data_i,
    ca_valid,
    ca_ready,
    ca_phi,
    ca_err,
    ca_last
);

  `include "fuj_dpd_defs.vh"

  localparam integer AW = 12;
  localparam integer SRC_W = 14;
  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;
  localparam integer SB_TAP_W = FUJ_XTAPS * FUJ_TAP_W;
  localparam integer RTAP_W = FUJ_RTAPS * FUJ_TAP_W;
  localparam integer LAT_BASIS = 6;  // beat in to basis terms out
  localparam integer MARK_L = 8;  // reference start at the extractor input to L[0] out
  localparam integer MARK_U = 9;
  localparam integer SIDE_W = AW + 2;  // {keep, last, observation address}
  localparam integer FIFO_W = FUJ_CPLX_W + YW;  // {e, phi}
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer OCC_W = 4;

  // Zero beats ahead of the reference clear the basis and extractor
  // histories. The region filters are cleared at the start instead, because
  // their 95 samples of history would need 190 more beats of flush.
  localparam [SRC_W-1:0] FLUSH = 14'd128;
  localparam [SRC_W-1:0] SRC_REF_END = FLUSH + FUJ_CAP_REF_DEPTH[SRC_W-1:0];
  localparam [SRC_W-1:0] SRC_MAX = {SRC_W{1'b1}};
  localparam [OCC_W-1:0] OCC_MAX = DEPTH[OCC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire slot_clear;
  input wire rg_start_i;
  input wire rg_upper_i;
  input wire [FUJ_PHASE_W-1:0] rg_freq_i;
  input wire [SB_TAP_W-1:0] rg_tap_l_i;
  input wire [SB_TAP_W-1:0] rg_tap_u_i;
  input wire [RTAP_W-1:0] rg_rtap_i;
  input wire [FUJ_PHASE_W-1:0] rg_phase_i;
  input wire [AW-1:0] rg_offset_i;  // observation index of sub-band sample 0
  input wire [AW-1:0] rg_warm_i;  // sub-band samples discarded after the reference start
  input wire [AW-1:0] rg_len_i;  // samples kept after the warm-up
  output wire rg_busy_o;
  output reg rg_done_o;
  output wire rg_ref_rd_o;
  output wire [AW-1:0] rg_ref_addr_o;
  input wire [FUJ_BEAT_W-1:0] rg_ref_data_i;
  output wire rg_obs_rd_o;
  output wire [AW-1:0] rg_obs_addr_o;
  input wire [FUJ_ORX_W-1:0] rg_obs_data_i;
  output wire ca_valid;
  input wire ca_ready;
  output wire [YW-1:0] ca_phi;
  output wire [FUJ_CPLX_W-1:0] ca_err;
  output wire ca_last;

  // RUN STATE
  reg rg_busy_q;
  reg rg_stop_q;  // the last sample entered the region filters
  reg rg_adv_q;  // pipeline enable of the replay
  reg [SRC_W-1:0] rs_cnt_q;  // beats issued
  reg [OCC_W-1:0] rg_occ_q;  // kept samples issued and not yet taken
  wire rg_clear = slot_clear | rg_start_i;
  wire rg_push;
  wire rg_push_keep;
  wire rg_push_last;
  wire rg_pop;
  wire [OCC_W-1:0] rg_occ_next = rg_occ_q + {{(OCC_W - 1) {1'b0}}, rg_push_keep} -
      {{(OCC_W - 1) {1'b0}}, rg_pop};
  wire rg_stop_next = rg_stop_q | rg_push_last;
  wire rg_adv_next = rg_busy_q & ~rg_stop_next & (rg_occ_next < OCC_MAX);

  assign rg_busy_o = rg_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_busy_q <= 1'b0;
      rg_stop_q <= 1'b0;
      rg_adv_q  <= 1'b0;
      rg_occ_q  <= {OCC_W{1'b0}};
      rg_done_o <= 1'b0;
    end else if (rg_clear) begin
      rg_busy_q <= ~slot_clear;
      rg_stop_q <= 1'b0;
      rg_adv_q  <= 1'b0;
      rg_occ_q  <= {OCC_W{1'b0}};
      rg_done_o <= 1'b0;
    end else begin
      rg_stop_q <= rg_stop_next;
      rg_adv_q  <= rg_adv_next;
      rg_occ_q  <= rg_occ_next;
      rg_done_o <= rg_pop & ca_last;
      if (rg_pop && ca_last) rg_busy_q <= 1'b0;
    end
  end

  // BEAT SOURCE
  // A beat is read in the cycle before the enable that takes it, because the
  // read data is defined for one cycle only.
  wire rs_issue = rg_adv_next & ~rg_clear;
  wire rs_in_ref = (rs_cnt_q >= FLUSH) & (rs_cnt_q < SRC_REF_END);
  wire [AW-1:0] rs_addr = rs_cnt_q[AW-1:0] - FLUSH[AW-1:0];
  reg rs_ref_q;  // beat at the basis input comes from the SRAM
  reg rs_even_q;
  reg rs_load_q;  // beat at the basis input is the reference start

  assign rg_ref_rd_o   = rs_issue & rs_in_ref;
  assign rg_ref_addr_o = rs_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_cnt_q  <= {SRC_W{1'b0}};
      rs_ref_q  <= 1'b0;
      rs_even_q <= 1'b0;
      rs_load_q <= 1'b0;
    end else if (rg_clear) begin
      rs_cnt_q  <= {SRC_W{1'b0}};
      rs_ref_q  <= 1'b0;
      rs_even_q <= 1'b0;
      rs_load_q <= 1'b0;
    end else if (rs_issue) begin
      if (rs_cnt_q != SRC_MAX) rs_cnt_q <= rs_cnt_q + 1'b1;
      rs_ref_q  <= rs_in_ref;
      rs_even_q <= ~rs_cnt_q[0];
      rs_load_q <= rs_cnt_q == FLUSH;
    end
  end

  wire [FUJ_BEAT_W-1:0] rs_beat = rg_ref_data_i & {FUJ_BEAT_W{rs_ref_q}};

  // BASIS TERMS
  wire [FUJ_BEAT_W-1:0] bg_b1;
  wire [FUJ_BEAT_W-1:0] bg_b2;
  wire [FUJ_BEAT_W-1:0] bg_b3;

  fuj_basis_gen u_basis (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (rg_adv_q),
      .bg_beat_i(rs_beat),
      .bg_b1_o  (bg_b1),
      .bg_b2_o  (bg_b2),
      .bg_b3_o  (bg_b3)
  );

  // BOUNDARY AND LOAD ALONGSIDE THE BASIS
  reg [LAT_BASIS*2-1:0] rg_ctl_q;  // {load, even} per stage
  reg [MARK_U:1] rg_mark_q;  // reference start, adv cycles past the extractor input

  wire xt_even = rg_ctl_q[(LAT_BASIS-1)*2];
  wire xt_load = rg_ctl_q[(LAT_BASIS-1)*2+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ctl_q  <= {(LAT_BASIS * 2) {1'b0}};
      rg_mark_q <= {MARK_U{1'b0}};
    end else if (rg_clear) begin
      rg_ctl_q  <= {(LAT_BASIS * 2) {1'b0}};
      rg_mark_q <= {MARK_U{1'b0}};
    end else if (rg_adv_q) begin
      rg_ctl_q  <= {rg_ctl_q[(LAT_BASIS-1)*2-1:0], rs_load_q, rs_even_q};
      rg_mark_q <= {rg_mark_q[MARK_U-1:1], xt_load};
    end
  end

  // EXTRACTOR
  wire [YW-1:0] xt_y;
  wire xt_y_upper;
  // verilator lint_off UNUSEDSIGNAL
  wire [2*FUJ_PHASE_IDX_W-1:0] xt_unused_ph;
  wire [FUJ_PHASE_W-1:0] xt_unused_phase;
  // verilator lint_on UNUSEDSIGNAL

  fuj_sb_extract u_extract (
      .clk            (clk),
      .rst_n          (rst_n),
      .adv            (rg_adv_q),
      .xt_even_i      (xt_even),
      .xt_restart_i   (1'b0),
      .xt_load_i      (xt_load),
      .xt_load_phase_i(rg_phase_i),
      .xt_phase_o     (xt_unused_phase),
      .xt_b1_i        (bg_b1),
      .xt_b2_i        (bg_b2),
      .xt_b3_i        (bg_b3),
      .xt_freq_i      (rg_freq_i),
      .xt_tap_l_i     (rg_tap_l_i),
      .xt_tap_u_i     (rg_tap_u_i),
      .xt_ph_o        (xt_unused_ph),
      .xt_y_o         (xt_y),
      .xt_y_upper_o   (xt_y_upper)
  );

  // SUB-BAND SAMPLE INDEX
  // Every second enabled cycle shows a sample of the slot's sub-band. Index
  // 0 is the one that starts with the reference start beat.
  reg rg_counting_q;
  reg [AW-1:0] rg_index_q;  // index of the next sample
  wire rg_mark = rg_upper_i ? rg_mark_q[MARK_U] : rg_mark_q[MARK_L];
  wire [AW-1:0] rg_index = rg_mark ? {AW{1'b0}} : rg_index_q;
  wire rg_indexed = rg_mark | rg_counting_q;
  wire [AW-1:0] rg_index_last = rg_len_i + rg_warm_i - 1'b1;

  assign rg_push = rg_adv_q & rg_busy_q & ~rg_stop_q & (xt_y_upper == rg_upper_i);
  assign rg_push_keep = rg_push & rg_indexed & (rg_index >= rg_warm_i);
  assign rg_push_last = rg_push & rg_indexed & (rg_index == rg_index_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_counting_q <= 1'b0;
      rg_index_q <= {AW{1'b0}};
    end else if (rg_clear) begin
      rg_counting_q <= 1'b0;
      rg_index_q <= {AW{1'b0}};
    end else if (rg_push) begin
      rg_counting_q <= rg_indexed;
      rg_index_q <= rg_index + 1'b1;
    end
  end

  // REGION FILTERS
  // Samples before the reference start enter as zero, so that the cleared
  // history stays zero whatever the flush left in the extractor.
  wire [AW-1:0] rf_addr = rg_offset_i + rg_index;
  wire [YW-1:0] rf_x = xt_y & {YW{rg_indexed}};
  wire [SIDE_W-1:0] rf_side_out;
  wire [YW-1:0] rf_y;
  wire [FUJ_NORD-1:0] rf_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire [FUJ_NORD-1:1] rf_unused_valid = rf_valid[FUJ_NORD-1:1];
  wire [FUJ_NORD-1:1] rf_unused_side;
  // verilator lint_on UNUSEDSIGNAL

  fuj_region_fir #(
      .SIDE_W(SIDE_W)
  ) u_region_b1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .rf_clear_i(rg_clear),
      .rf_valid_i(rg_push),
      .rf_data_i (rf_x[0+:FUJ_CPLX_W]),
      .rf_side_i ({rg_push_keep, rg_push_last, rf_addr}),
      .rf_tap_i  (rg_rtap_i),
      .rf_valid_o(rf_valid[0]),
      .rf_data_o (rf_y[0+:FUJ_CPLX_W]),
      .rf_side_o (rf_side_out)
  );

  genvar term;
  generate
    for (term = 1; term < FUJ_NORD; term = term + 1) begin : g_region
      fuj_region_fir #(
          .SIDE_W(1)
      ) u_region (
          .clk       (clk),
          .rst_n     (rst_n),
          .rf_clear_i(rg_clear),
          .rf_valid_i(rg_push),
          .rf_data_i (rf_x[term*FUJ_CPLX_W+:FUJ_CPLX_W]),
          .rf_side_i (1'b0),
          .rf_tap_i  (rg_rtap_i),
          .rf_valid_o(rf_valid[term]),
          .rf_data_o (rf_y[term*FUJ_CPLX_W+:FUJ_CPLX_W]),
          .rf_side_o (rf_unused_side[term])
      );
    end
  endgenerate

  // ERROR READ
  // A kept sample reads its error word as it leaves the filters. Samples of
  // an aborted replay leave within the filter latency, long before a new
  // replay has indexed anything.
  wire rf_keep = rf_side_out[SIDE_W-1];
  wire rf_last = rf_side_out[SIDE_W-2];
  wire rf_take = rf_valid[0] & rf_keep & rg_counting_q & rg_busy_q;
  reg er_valid_q;
  reg er_last_q;
  reg [YW-1:0] er_phi_q;

  assign rg_obs_rd_o   = rf_take;
  assign rg_obs_addr_o = rf_side_out[AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_valid_q <= 1'b0;
      er_last_q  <= 1'b0;
    end else if (rg_clear) begin
      er_valid_q <= 1'b0;
      er_last_q  <= 1'b0;
    end else begin
      er_valid_q <= rf_take;
      if (rf_take) er_last_q <= rf_last;
    end
  end

  always @(posedge clk) begin
    if (rf_take) er_phi_q <= rf_y;
  end

  // OUTPUT FIFO
  reg [FIFO_W-1:0] of_mem_q[0:DEPTH-1];
  reg [DEPTH-1:0] of_last_q;
  reg [PTR_W-1:0] of_wr_q;
  reg [PTR_W-1:0] of_rd_q;
  reg [OCC_W-1:0] of_cnt_q;
  wire [FIFO_W-1:0] of_head = of_mem_q[of_rd_q];

  assign ca_valid = of_cnt_q != {OCC_W{1'b0}};
  assign ca_phi   = of_head[YW-1:0];
  assign ca_err   = of_head[YW+:FUJ_CPLX_W];
  assign ca_last  = of_last_q[of_rd_q];
  assign rg_pop   = ca_valid & ca_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_wr_q   <= {PTR_W{1'b0}};
      of_rd_q   <= {PTR_W{1'b0}};
      of_cnt_q  <= {OCC_W{1'b0}};
      of_last_q <= {DEPTH{1'b0}};
    end else if (rg_clear) begin
      of_wr_q   <= {PTR_W{1'b0}};
      of_rd_q   <= {PTR_W{1'b0}};
      of_cnt_q  <= {OCC_W{1'b0}};
      of_last_q <= {DEPTH{1'b0}};
    end else begin
      if (er_valid_q) begin
        of_wr_q <= of_wr_q + 1'b1;
        of_last_q[of_wr_q] <= er_last_q;
      end
      if (rg_pop) of_rd_q <= of_rd_q + 1'b1;
      of_cnt_q <= of_cnt_q + {{(OCC_W - 1) {1'b0}}, er_valid_q} - {{(OCC_W - 1) {1'b0}}, rg_pop};
    end
  end

  always @(posedge clk) begin
    if (er_valid_q) of_mem_q[of_wr_q] <= {rg_obs_data_i, er_phi_q};
  end
endmodule
