// Observation front: ORx crossing, tag and clip watch, gain and phase normalization and region filter.
module fuj_obs_front #(
    parameter integer STALL_CYCLES = 32
) (
    input  wire          clk_obs,
    input  wire          rst_obs_n,
    input  wire          s_axis_orx_tvalid,
    output wire          s_axis_orx_tready,
    input  wire [  31:0] s_axis_orx_tdata,
    input  wire [   4:0] s_axis_orx_tuser,
    input  wire          clk_dp,
    input  wire          rst_dp_n,
    input  wire          of_slot_clear_i,
    input  wire          of_retune_i,
    input  wire [  11:0] of_theta_i,
    input  wire [   2:0] of_chain_i,
    input  wire [   1:0] of_sb_i,
    input  wire [1904:0] of_ac_i,
    input  wire          of_capture_i,
    output wire          of_valid_o,
    output wire [  31:0] of_data_o,
    output wire [   4:0] of_tag_o,
    output wire          of_clip_o,
    output reg           of_tag_seen_o,
    output reg           of_tag_changed_o,
    output reg           of_clip_over_o,
    output reg           of_stalled_o,
    output reg           of_orx_lost_o
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"
  `include "fuj_rnd_sat.vh"

  localparam integer TAG_W = 5;
  localparam integer ENTRY_W = TAG_W + FUJ_ORX_W;
  localparam integer GAIN_W = FUJ_SW;  // Q2.14
  localparam integer RTAP_W = FUJ_RTAPS * FUJ_TAP_W;
  localparam integer HI_W = FUJ_SW + 8;  // times a signed upper byte
  localparam integer LO_W = FUJ_SW + 9;  // times an unsigned lower byte
  localparam integer GAIN_SHIFT = 15;
  localparam integer NORM_SHIFT = 14;
  localparam integer STALL_W = 8;
  localparam integer SIDE_W = TAG_W + 2;  // {clip, tag ok, tag}
  localparam [STALL_W-1:0] STALL_LIMIT = STALL_CYCLES[STALL_W-1:0];

  // Load schedule after of_retune_i in cycle t0. Samples that leave the FIFO
  // from cycle t0 + 4 on see the new gain, tag, clip level and taps, and
  // their filtered outputs, from cycle t0 + 10 on, feed the new status.
  localparam integer LD_GAIN = 2;  // gain, tag and clip level at edge t0 + 4
  localparam integer LD_TAPS = 4;  // taps at edge t0 + 6, the product stage
  localparam integer LD_STATUS = 8;  // status cleared and armed at edge t0 + 10
  localparam integer LD_W = LD_STATUS + 1;

  // ARITHMETIC
  `include "fuj_split_mul.vh"

  function [FUJ_SW:0] of_abs;
    input [FUJ_SW-1:0] v;
    begin
      of_abs = v[FUJ_SW-1] ? {1'b0, ~v} + 1'b1 : {1'b0, v};
    end
  endfunction

  // CROSSING
  wire               of_pop;
  wire [ENTRY_W-1:0] of_entry;
  wire               of_peer_down;

  fuj_async_fifo #(
      .DATA_W(ENTRY_W),
      .ADDR_W(4)
  ) u_fifo (
      .clk_wr        (clk_obs),
      .rst_wr_n      (rst_obs_n),
      .clk_rd        (clk_dp),
      .rst_rd_n      (rst_dp_n),
      .af_wr_valid_i (s_axis_orx_tvalid),
      .af_wr_ready_o (s_axis_orx_tready),
      .af_wr_data_i  ({s_axis_orx_tuser, s_axis_orx_tdata}),
      .af_rd_valid_o (of_pop),
      .af_rd_data_o  (of_entry),
      .af_peer_down_o(of_peer_down)
  );

  // SLOT SETTINGS
  reg [LD_W-1:0] of_load_q;
  reg [TAG_W-1:0] of_tag_pend_q;
  reg [FUJ_CLIP_LEVEL_W-1:0] of_level_pend_q;
  reg [FUJ_CLIP_LIMIT_W-1:0] of_limit_pend_q;
  reg [RTAP_W-1:0] of_rtap_pend_q;
  reg [TAG_W-1:0] of_tag_exp_q;
  reg [FUJ_CLIP_LEVEL_W-1:0] of_level_q;
  reg [FUJ_CLIP_LIMIT_W-1:0] of_limit_q;
  reg [RTAP_W-1:0] of_rtap_q;

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      of_load_q       <= {LD_W{1'b0}};
      of_tag_pend_q   <= {TAG_W{1'b0}};
      of_level_pend_q <= FUJ_CLIP_LEVEL_RESET;
      of_limit_pend_q <= {FUJ_CLIP_LIMIT_W{1'b0}};
      of_rtap_pend_q  <= {RTAP_W{1'b0}};
      of_tag_exp_q    <= {TAG_W{1'b0}};
      of_level_q      <= FUJ_CLIP_LEVEL_RESET;
      of_limit_q      <= {FUJ_CLIP_LIMIT_W{1'b0}};
      of_rtap_q       <= {RTAP_W{1'b0}};
    end else begin
      of_load_q <= of_slot_clear_i ? {LD_W{1'b0}} : {of_load_q[LD_W-2:0], of_retune_i};
      if (of_retune_i) begin
        of_tag_pend_q   <= {of_sb_i, of_chain_i};
        of_level_pend_q <= of_ac_i[FUJ_AC_CLIP_LEVEL+:FUJ_CLIP_LEVEL_W];
        of_limit_pend_q <= of_ac_i[FUJ_AC_CLIP_LIMIT+:FUJ_CLIP_LIMIT_W];
        of_rtap_pend_q  <= of_ac_i[FUJ_AC_RTAP+of_sb_i[1]*RTAP_W+:RTAP_W];
      end
      if (of_load_q[LD_GAIN]) begin
        of_tag_exp_q <= of_tag_pend_q;
        of_level_q   <= of_level_pend_q;
      end
      if (of_load_q[LD_TAPS]) of_rtap_q <= of_rtap_pend_q;
      if (of_load_q[LD_STATUS]) of_limit_q <= of_limit_pend_q;
    end
  end

  // EFFECTIVE GAIN
  // NORM_GAIN[S] times e^(-j theta) for an upper sub-band and e^(+j theta)
  // for a lower one, with sine and cosine from the forward path's table.
  reg  [FUJ_PHASE_IDX_W-1:0] gn_theta_s1;
  reg  [FUJ_NORM_GAIN_W-1:0] gn_norm_s1;  // {Q, I}
  reg                        gn_upper_s1;
  reg  [     FUJ_TRIG_W-1:0] gn_s_mag_s2;
  reg  [     FUJ_TRIG_W-1:0] gn_c_mag_s2;
  reg                        gn_s_neg_s2;  // sign of the sine after the direction
  reg                        gn_c_neg_s2;
  reg  [FUJ_NORM_GAIN_W-1:0] gn_norm_s2;
  reg  [         4*HI_W-1:0] gn_hi_s3;  // NI c, NQ s, NQ c, NI s
  reg  [         4*LO_W-1:0] gn_lo_s3;
  reg                        gn_s_neg_s3;
  reg                        gn_c_neg_s3;
  reg  [         GAIN_W-1:0] gn_gain_i_q;
  reg  [         GAIN_W-1:0] gn_gain_q_q;
  wire [    FUJ_QTBL_AW-1:0] gn_s_addr;
  wire [     FUJ_TRIG_W-1:0] gn_s_mag;
  wire [     FUJ_TRIG_W-1:0] gn_c_mag;
  wire [         FUJ_SW-1:0] gn_ni;
  wire [         FUJ_SW-1:0] gn_nq;

  assign gn_s_addr = gn_theta_s1[FUJ_QTBL_AW-1:0] ^ {FUJ_QTBL_AW{gn_theta_s1[FUJ_QTBL_AW]}};

  fuj_qwave_rom u_sin (
      .qw_addr_i(gn_s_addr),
      .qw_data_o(gn_s_mag)
  );

  fuj_qwave_rom u_cos (
      .qw_addr_i(~gn_s_addr),
      .qw_data_o(gn_c_mag)
  );

  assign gn_ni = gn_norm_s2[FUJ_SW-1:0];
  assign gn_nq = gn_norm_s2[FUJ_NORM_GAIN_W-1:FUJ_SW];

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      gn_theta_s1 <= {FUJ_PHASE_IDX_W{1'b0}};
      gn_norm_s1  <= {FUJ_NORM_GAIN_W{1'b0}};
      gn_upper_s1 <= 1'b0;
      gn_s_mag_s2 <= {FUJ_TRIG_W{1'b0}};
      gn_c_mag_s2 <= {FUJ_TRIG_W{1'b0}};
      gn_s_neg_s2 <= 1'b0;
      gn_c_neg_s2 <= 1'b0;
      gn_norm_s2  <= {FUJ_NORM_GAIN_W{1'b0}};
      gn_hi_s3    <= {4 * HI_W{1'b0}};
      gn_lo_s3    <= {4 * LO_W{1'b0}};
      gn_s_neg_s3 <= 1'b0;
      gn_c_neg_s3 <= 1'b0;
      gn_gain_i_q <= {GAIN_W{1'b0}};
      gn_gain_q_q <= {GAIN_W{1'b0}};
    end else begin
      if (of_retune_i) begin
        gn_theta_s1 <= of_theta_i;
        gn_norm_s1  <= of_ac_i[FUJ_AC_NORM_GAIN+of_sb_i*FUJ_NORM_GAIN_W+:FUJ_NORM_GAIN_W];
        gn_upper_s1 <= of_sb_i[0];  // U3 and U5 have odd codes
      end
      if (of_load_q[0]) begin
        gn_s_mag_s2 <= gn_s_mag;
        gn_c_mag_s2 <= gn_c_mag;
        gn_s_neg_s2 <= gn_theta_s1[FUJ_PHASE_IDX_W-1] ^ gn_upper_s1;
        gn_c_neg_s2 <= gn_theta_s1[FUJ_PHASE_IDX_W-1] ^ gn_theta_s1[FUJ_QTBL_AW];
        gn_norm_s2  <= gn_norm_s1;
      end
      if (of_load_q[1]) begin
        gn_hi_s3 <= {
          fuj_mul_hi(gn_ni, gn_s_mag_s2[FUJ_TRIG_W-1:8]),
          fuj_mul_hi(gn_nq, gn_c_mag_s2[FUJ_TRIG_W-1:8]),
          fuj_mul_hi(gn_nq, gn_s_mag_s2[FUJ_TRIG_W-1:8]),
          fuj_mul_hi(gn_ni, gn_c_mag_s2[FUJ_TRIG_W-1:8])
        };
        gn_lo_s3 <= {
          fuj_mul_lo(gn_ni, gn_s_mag_s2[7:0]),
          fuj_mul_lo(gn_nq, gn_c_mag_s2[7:0]),
          fuj_mul_lo(gn_nq, gn_s_mag_s2[7:0]),
          fuj_mul_lo(gn_ni, gn_c_mag_s2[7:0])
        };
        gn_s_neg_s3 <= gn_s_neg_s2;
        gn_c_neg_s3 <= gn_c_neg_s2;
      end
      // gI = NI c - NQ s and gQ = NQ c + NI s, with s already carrying the direction
      if (of_load_q[LD_GAIN]) begin
        gn_gain_i_q <= fuj_rnd_sat(
            fuj_term(
                gn_hi_s3[0*HI_W+:HI_W], gn_lo_s3[0*LO_W+:LO_W], gn_c_neg_s3
            ) + fuj_term(
                gn_hi_s3[1*HI_W+:HI_W], gn_lo_s3[1*LO_W+:LO_W], ~gn_s_neg_s3
            ) + {{(FUJ_RND_W - 2) {1'b0}}, gn_c_neg_s3, 1'b0} +
                {{(FUJ_RND_W - 2) {1'b0}}, ~gn_s_neg_s3, 1'b0},
            GAIN_SHIFT
        );
        gn_gain_q_q <= fuj_rnd_sat(
            fuj_term(
                gn_hi_s3[2*HI_W+:HI_W], gn_lo_s3[2*LO_W+:LO_W], gn_c_neg_s3
            ) + fuj_term(
                gn_hi_s3[3*HI_W+:HI_W], gn_lo_s3[3*LO_W+:LO_W], gn_s_neg_s3
            ) + {{(FUJ_RND_W - 2) {1'b0}}, gn_c_neg_s3, 1'b0} +
                {{(FUJ_RND_W - 2) {1'b0}}, gn_s_neg_s3, 1'b0},
            GAIN_SHIFT
        );
      end
    end
  end

  // RAW SAMPLE CHECKS AND NORMALIZATION PRODUCTS
  reg               nm_valid_s1;
  reg  [ TAG_W-1:0] nm_tag_s1;
  reg               nm_tag_ok_s1;
  reg               nm_clip_s1;
  reg  [4*HI_W-1:0] nm_hi_s1;  // xI gI, xQ gQ, xI gQ, xQ gI
  reg  [4*LO_W-1:0] nm_lo_s1;
  wire [FUJ_SW-1:0] nm_xi;
  wire [FUJ_SW-1:0] nm_xq;
  wire [ TAG_W-1:0] nm_tag;
  wire [  FUJ_SW:0] nm_level;

  assign nm_xi = of_entry[FUJ_SW-1:0];
  assign nm_xq = of_entry[FUJ_ORX_W-1:FUJ_SW];
  assign nm_tag = of_entry[ENTRY_W-1:FUJ_ORX_W];
  assign nm_level = {1'b0, of_level_q};

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      nm_valid_s1  <= 1'b0;
      nm_tag_s1    <= {TAG_W{1'b0}};
      nm_tag_ok_s1 <= 1'b0;
      nm_clip_s1   <= 1'b0;
      nm_hi_s1     <= {4 * HI_W{1'b0}};
      nm_lo_s1     <= {4 * LO_W{1'b0}};
    end else begin
      nm_valid_s1 <= of_pop;
      if (of_pop) begin
        nm_tag_s1 <= nm_tag;
        nm_tag_ok_s1 <= nm_tag == of_tag_exp_q;
        nm_clip_s1 <= of_abs(nm_xi) >= nm_level || of_abs(nm_xq) >= nm_level;
        nm_hi_s1 <= {
          fuj_mul_hi(nm_xq, gn_gain_i_q[GAIN_W-1:8]),
          fuj_mul_hi(nm_xi, gn_gain_q_q[GAIN_W-1:8]),
          fuj_mul_hi(nm_xq, gn_gain_q_q[GAIN_W-1:8]),
          fuj_mul_hi(nm_xi, gn_gain_i_q[GAIN_W-1:8])
        };
        nm_lo_s1 <= {
          fuj_mul_lo(nm_xq, gn_gain_i_q[7:0]),
          fuj_mul_lo(nm_xi, gn_gain_q_q[7:0]),
          fuj_mul_lo(nm_xq, gn_gain_q_q[7:0]),
          fuj_mul_lo(nm_xi, gn_gain_i_q[7:0])
        };
      end
    end
  end

  // eI = xI gI - xQ gQ and eQ = xI gQ + xQ gI, rounded by 14 bits
  wire [FUJ_SW-1:0] nm_ei;
  wire [FUJ_SW-1:0] nm_eq;

  assign nm_ei = fuj_rnd_sat(
      fuj_term(
          nm_hi_s1[0*HI_W+:HI_W], nm_lo_s1[0*LO_W+:LO_W], 1'b0
      ) + fuj_term(
          nm_hi_s1[1*HI_W+:HI_W], nm_lo_s1[1*LO_W+:LO_W], 1'b1
      ) + {{(FUJ_RND_W - 2) {1'b0}}, 2'd2},
      NORM_SHIFT
  );
  assign nm_eq = fuj_rnd_sat(
      fuj_term(
          nm_hi_s1[2*HI_W+:HI_W], nm_lo_s1[2*LO_W+:LO_W], 1'b0
      ) + fuj_term(
          nm_hi_s1[3*HI_W+:HI_W], nm_lo_s1[3*LO_W+:LO_W], 1'b0
      ),
      NORM_SHIFT
  );

  // REGION FILTER
  wire [SIDE_W-1:0] rf_side;

  fuj_region_fir #(
      .SIDE_W(SIDE_W)
  ) u_region_fir (
      .clk       (clk_dp),
      .rst_n     (rst_dp_n),
      .rf_clear_i(1'b0),
      .rf_valid_i(nm_valid_s1),
      .rf_data_i ({nm_eq, nm_ei}),
      .rf_side_i ({nm_clip_s1, nm_tag_ok_s1, nm_tag_s1}),
      .rf_tap_i  (of_rtap_q),
      .rf_valid_o(of_valid_o),
      .rf_data_o (of_data_o),
      .rf_side_o (rf_side)
  );

  wire of_tag_ok;

  assign of_tag_o  = rf_side[TAG_W-1:0];
  assign of_tag_ok = rf_side[TAG_W];
  assign of_clip_o = rf_side[TAG_W+1];

  // SLOT STATUS
  // The status covers filtered outputs from cycle t0 + 10 on, which are the
  // samples that left the FIFO from cycle t0 + 4 on.
  reg                         st_armed_q;
  reg  [FUJ_CLIP_LIMIT_W-1:0] st_clip_cnt_q;
  reg  [         STALL_W-1:0] st_idle_q;
  wire                        st_clear;
  wire                        st_capture;
  wire [FUJ_CLIP_LIMIT_W-1:0] st_clip_cnt;

  assign st_clear = of_slot_clear_i | of_load_q[LD_STATUS];
  assign st_capture = st_armed_q & of_capture_i & of_valid_o;
  assign st_clip_cnt = st_clip_cnt_q + {{(FUJ_CLIP_LIMIT_W - 1) {1'b0}},
                                        st_capture & of_clip_o & ~&st_clip_cnt_q};

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      st_armed_q       <= 1'b0;
      st_clip_cnt_q    <= {FUJ_CLIP_LIMIT_W{1'b0}};
      st_idle_q        <= {STALL_W{1'b0}};
      of_tag_seen_o    <= 1'b0;
      of_tag_changed_o <= 1'b0;
      of_clip_over_o   <= 1'b0;
      of_stalled_o     <= 1'b0;
    end else if (st_clear) begin
      st_armed_q       <= ~of_slot_clear_i;
      st_clip_cnt_q    <= {FUJ_CLIP_LIMIT_W{1'b0}};
      st_idle_q        <= {STALL_W{1'b0}};
      of_tag_seen_o    <= 1'b0;
      of_tag_changed_o <= 1'b0;
      of_clip_over_o   <= 1'b0;
      of_stalled_o     <= 1'b0;
    end else if (st_armed_q) begin
      st_clip_cnt_q <= st_clip_cnt;
      if (of_valid_o && of_tag_ok) of_tag_seen_o <= 1'b1;
      if (st_capture && !of_tag_ok) of_tag_changed_o <= 1'b1;
      if (st_clip_cnt > of_limit_q) of_clip_over_o <= 1'b1;

      // stall watch, from the first sample with the expected tag
      if (of_valid_o) st_idle_q <= {STALL_W{1'b0}};
      else if (of_tag_seen_o && st_idle_q != STALL_LIMIT) st_idle_q <= st_idle_q + 1'b1;
      if (of_tag_seen_o && !of_valid_o && st_idle_q == STALL_LIMIT - 1'b1) of_stalled_o <= 1'b1;
    end
  end

  // OBSERVATION RESET
  // A closed crossing in the clear cycle sets the flag for the new slot.
  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) of_orx_lost_o <= 1'b0;
    else if (of_peer_down) of_orx_lost_o <= 1'b1;
    else if (of_slot_clear_i) of_orx_lost_o <= 1'b0;
  end
endmodule
