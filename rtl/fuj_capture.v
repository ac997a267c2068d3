// Capture buffers of the adaptation engine with owner selection, capture control and replay.
module fuj_capture #(
    parameter integer N_CHAIN = 8
) (
    clk,
    rst_n,
    slot_clear,
    cp_chain_i,
    cp_sb_i,
    cp_fc_i,
    cp_ac_i,
    cp_beat_i,
    cp_valid_i,
    cp_even_i,
    cp_adv_i,
    cp_stall_i,
    cp_phase_i,
    cp_obs_valid_i,
    cp_obs_data_i,
    cp_start,
    cp_done,
    cp_outcome,
    cp_obs_active_o,
    cp_ref_end_o,
    cp_half_o,
    rg_start,
    rg_delay_i,
    rg_warm_i,
    rg_len_i,
    rg_done,
    rg_outcome,
    ca_valid,
    ca_ready,
    ca_phi,
    ca_err,
    ca_last
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer CHAIN_W = 3;
  localparam integer AW = 12;  // both SRAMs hold 4,096 words
  localparam integer CNT_W = AW + 1;
  localparam integer DELAY_W = 11;  // nominal delay
  localparam integer LAG_W = 12;  // replay delay, signed
  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;
  localparam integer SB_TAP_W = FUJ_XTAPS * FUJ_TAP_W;
  localparam integer RTAP_W = FUJ_RTAPS * FUJ_TAP_W;
  localparam [CNT_W-1:0] PRE_SAMPLES = 13'd40;
  localparam [CNT_W-1:0] POST_SAMPLES = 13'd2088;  // 2,048 + 40 after the reference start
  localparam [CNT_W-1:0] OBS_MAX = FUJ_CAP_OBS_DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] REF_LAST = FUJ_CAP_REF_DEPTH[CNT_W-1:0] - 1'b1;

  // capture states
  localparam [1:0] CP_IDLE = 2'd0;
  localparam [1:0] CP_PRE = 2'd1;  // observation running, waiting for an even owner beat
  localparam [1:0] CP_REF = 2'd2;  // reference and observation
  localparam [1:0] CP_POST = 2'd3;  // observation only

  input wire clk;
  input wire rst_n;
  input wire slot_clear;
  input wire [CHAIN_W-1:0] cp_chain_i;
  input wire [1:0] cp_sb_i;
  input wire [FUJ_FC_W-1:0] cp_fc_i;  // owner's active forward settings
  input wire [FUJ_AC_W-1:0] cp_ac_i;  // owner's active adaptation settings
  input wire [N_CHAIN*FUJ_BEAT_W-1:0] cp_beat_i;
  input wire [N_CHAIN-1:0] cp_valid_i;
  input wire [N_CHAIN-1:0] cp_even_i;
  input wire [N_CHAIN-1:0] cp_adv_i;
  input wire [N_CHAIN-1:0] cp_stall_i;
  input wire [N_CHAIN*FUJ_NPAIR*FUJ_PHASE_W-1:0] cp_phase_i;  // phases of the beats on cp_beat_i
  input wire cp_obs_valid_i;
  input wire [FUJ_ORX_W-1:0] cp_obs_data_i;
  input wire cp_start;
  output reg cp_done;
  output reg [FUJ_OUT_W-1:0] cp_outcome;
  output wire cp_obs_active_o;
  output wire cp_ref_end_o;  // the last reference beat is written
  output reg cp_half_o;  // no observation sample was stored in the reference start cycle
  input wire rg_start;
  input wire [LAG_W-1:0] rg_delay_i;  // sub-band samples from the reference start, signed
  input wire [AW-1:0] rg_warm_i;  // sub-band samples discarded, 2,048 at most with the length
  input wire [AW-1:0] rg_len_i;  // samples fed after the warm-up, 1 or more
  output wire rg_done;
  output wire [FUJ_OUT_W-1:0] rg_outcome;
  output wire ca_valid;
  input wire ca_ready;
  output wire [YW-1:0] ca_phi;
  output wire [FUJ_CPLX_W-1:0] ca_err;
  output wire ca_last;

  // OWNER SELECT
  wire pair = cp_sb_i[1];
  wire [N_CHAIN*FUJ_BEAT_W-1:0] sel_beat;
  wire [N_CHAIN*FUJ_PHASE_W-1:0] sel_phase;
  wire [N_CHAIN-1:0] sel_hit;

  genvar gc;
  generate
    for (gc = 0; gc < N_CHAIN; gc = gc + 1) begin : g_sel
      localparam [CHAIN_W-1:0] CHAIN_ID = gc;
      wire [FUJ_PHASE_W-1:0] phase3 = cp_phase_i[(2*gc)*FUJ_PHASE_W+:FUJ_PHASE_W];
      wire [FUJ_PHASE_W-1:0] phase5 = cp_phase_i[(2*gc+1)*FUJ_PHASE_W+:FUJ_PHASE_W];

      assign sel_hit[gc] = cp_chain_i == CHAIN_ID;
      assign sel_beat[gc*FUJ_BEAT_W+:FUJ_BEAT_W] = cp_beat_i[gc*FUJ_BEAT_W+:FUJ_BEAT_W] &
          {FUJ_BEAT_W{sel_hit[gc]}};
      assign sel_phase[gc*FUJ_PHASE_W+:FUJ_PHASE_W] = (pair ? phase5 : phase3) &
          {FUJ_PHASE_W{sel_hit[gc]}};
    end
  endgenerate

  reg [FUJ_BEAT_W-1:0] sel_beat_or;
  reg [FUJ_PHASE_W-1:0] sel_phase_or;
  integer c;

  always @* begin
    sel_beat_or  = {FUJ_BEAT_W{1'b0}};
    sel_phase_or = {FUJ_PHASE_W{1'b0}};
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      sel_beat_or  = sel_beat_or | sel_beat[c*FUJ_BEAT_W+:FUJ_BEAT_W];
      sel_phase_or = sel_phase_or | sel_phase[c*FUJ_PHASE_W+:FUJ_PHASE_W];
    end
  end

  // OWNER REGISTER STAGE
  reg [FUJ_BEAT_W-1:0] mx_beat_s1;
  reg [FUJ_PHASE_W-1:0] mx_phase_s1;
  reg mx_adv_s1;
  reg mx_valid_s1;
  reg mx_even_s1;
  reg mx_stall_s1;

  always @(posedge clk) begin
    mx_beat_s1  <= sel_beat_or;
    mx_phase_s1 <= sel_phase_or;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mx_adv_s1   <= 1'b0;
      mx_valid_s1 <= 1'b0;
      mx_even_s1  <= 1'b0;
      mx_stall_s1 <= 1'b0;
    end else begin
      mx_adv_s1   <= |(cp_adv_i & sel_hit);
      mx_valid_s1 <= |(cp_valid_i & sel_hit);
      mx_even_s1  <= |(cp_even_i & sel_hit);
      mx_stall_s1 <= |(cp_stall_i & sel_hit);
    end
  end

  // CAPTURE CONTROL
  reg [1:0] cp_state_q;
  reg [CNT_W-1:0] cp_obs_cnt_q;  // observation samples written
  reg [CNT_W-1:0] cp_obs_end_q;  // observation samples to write
  reg [CNT_W-1:0] cp_ref_cnt_q;  // reference words written
  reg cp_ok_q;  // a complete capture is held
  reg cp_full_s1;  // pre-roll complete, one cycle back
  reg cp_full_s2;  // and two cycles back
  reg cp_obs_wr_s1;  // observation written, one cycle back
  reg cp_obs_wr_s2;  // and two cycles back
  reg [FUJ_PHASE_W-1:0] cp_phase_q;
  reg [RTAP_W-1:0] cp_rtap_q;
  wire rg_busy;

  wire cp_go = cp_start & ~slot_clear & (cp_state_q == CP_IDLE) & ~rg_busy;
  wire cp_window = (cp_state_q == CP_PRE) | (cp_state_q == CP_REF);
  wire cp_gap = cp_window & (~mx_adv_s1 | ~mx_valid_s1 | mx_stall_s1);
  // A beat reaches mx_*_s1 two cycles after the cycle in which it was at
  // the capture tap, so the start and h are decided on the count and the
  // write of that earlier cycle.
  wire cp_ref_begin = (cp_state_q == CP_PRE) & ~cp_gap & mx_even_s1 & cp_full_s2;
  wire cp_ref_wr = ((cp_state_q == CP_REF) | cp_ref_begin) & ~cp_gap & ~slot_clear;
  wire cp_ref_last = cp_ref_wr & (cp_ref_cnt_q == REF_LAST);
  wire cp_obs_on = (cp_state_q != CP_IDLE) & (cp_obs_cnt_q != cp_obs_end_q);
  wire cp_obs_wr = cp_obs_on & cp_obs_valid_i & ~cp_gap & ~slot_clear;
  wire cp_finish = (cp_state_q == CP_POST) & ~cp_obs_on;

  // Observation length from address 0, clamped to the buffer
  wire [DELAY_W-1:0] cp_delay = cp_ac_i[FUJ_AC_NOM_DELAY+:DELAY_W];
  wire [CNT_W:0] cp_obs_end_raw = {{(CNT_W + 1 - DELAY_W) {1'b0}}, cp_delay} +
      {1'b0, PRE_SAMPLES} + {1'b0, POST_SAMPLES};
  wire [CNT_W-1:0] cp_obs_end = (cp_obs_end_raw > {1'b0, OBS_MAX}) ? OBS_MAX :
      cp_obs_end_raw[CNT_W-1:0];

  assign cp_obs_active_o = cp_obs_on;
  assign cp_ref_end_o = cp_ref_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_state_q   <= CP_IDLE;
      cp_obs_cnt_q <= {CNT_W{1'b0}};
      cp_obs_end_q <= {CNT_W{1'b0}};
      cp_ref_cnt_q <= {CNT_W{1'b0}};
      cp_ok_q      <= 1'b0;
      cp_half_o    <= 1'b0;
      cp_done      <= 1'b0;
      cp_outcome   <= FUJ_OUT_UPDATE;
    end else if (slot_clear) begin
      cp_state_q <= CP_IDLE;
      cp_obs_end_q <= {CNT_W{1'b0}};
      cp_ok_q <= 1'b0;
      cp_done <= 1'b0;
    end else begin
      cp_done <= 1'b0;

      if (cp_go) begin
        cp_state_q   <= CP_PRE;
        cp_obs_cnt_q <= {CNT_W{1'b0}};
        cp_obs_end_q <= cp_obs_end;
        cp_ref_cnt_q <= {CNT_W{1'b0}};
        cp_ok_q      <= 1'b0;
      end else if (cp_gap) begin
        cp_state_q <= CP_IDLE;
        cp_obs_end_q <= {CNT_W{1'b0}};
        cp_done <= 1'b1;
        cp_outcome <= FUJ_OUT_STREAM_GAP;
      end else begin
        if (cp_obs_wr) cp_obs_cnt_q <= cp_obs_cnt_q + 1'b1;
        if (cp_ref_wr) cp_ref_cnt_q <= cp_ref_cnt_q + 1'b1;

        if (cp_ref_begin) begin
          cp_state_q <= CP_REF;
          cp_half_o  <= ~cp_obs_wr_s2;
        end

        if (cp_ref_last) cp_state_q <= CP_POST;

        if (cp_finish) begin
          cp_state_q <= CP_IDLE;
          cp_ok_q <= 1'b1;
          cp_done <= 1'b1;
          cp_outcome <= FUJ_OUT_UPDATE;
        end
      end
    end
  end

  // TAP CYCLE VIEW
  // Cleared at the start, so that no count of an earlier capture is seen.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_full_s1   <= 1'b0;
      cp_full_s2   <= 1'b0;
      cp_obs_wr_s1 <= 1'b0;
      cp_obs_wr_s2 <= 1'b0;
    end else if (slot_clear || cp_go) begin
      cp_full_s1   <= 1'b0;
      cp_full_s2   <= 1'b0;
      cp_obs_wr_s1 <= 1'b0;
      cp_obs_wr_s2 <= 1'b0;
    end else begin
      cp_full_s1   <= cp_obs_cnt_q >= PRE_SAMPLES;
      cp_full_s2   <= cp_full_s1;
      cp_obs_wr_s1 <= cp_obs_wr;
      cp_obs_wr_s2 <= cp_obs_wr_s1;
    end
  end

  // NCO PHASE OF THE REFERENCE START
  always @(posedge clk) begin
    if (cp_ref_begin) cp_phase_q <= mx_phase_s1;
    if (cp_go) cp_rtap_q <= cp_ac_i[FUJ_AC_RTAP+pair*RTAP_W+:RTAP_W];
  end

  // REPLAY START
  wire rg_run_done;
  wire rg_go = rg_start & ~slot_clear & (cp_state_q == CP_IDLE) & ~rg_busy;
  wire rg_run = rg_go & cp_ok_q;
  reg rg_refuse_q;  // replay asked for without a complete capture
  reg [AW-1:0] rg_offset_q;
  reg [AW-1:0] rg_warm_q;
  reg [AW-1:0] rg_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_refuse_q <= 1'b0;
      rg_offset_q <= {AW{1'b0}};
      rg_warm_q <= {AW{1'b0}};
      rg_len_q <= {AW{1'b0}};
    end else begin
      rg_refuse_q <= rg_go & ~cp_ok_q;

      // The pre-roll keeps the sum positive down to a delay of -40.
      if (rg_run) begin
        rg_offset_q <= PRE_SAMPLES[AW-1:0] + rg_delay_i;
        rg_warm_q <= rg_warm_i;
        rg_len_q <= rg_len_i;
      end
    end
  end

  assign rg_done = rg_run_done | rg_refuse_q;
  assign rg_outcome = rg_refuse_q ? FUJ_OUT_STREAM_GAP : FUJ_OUT_UPDATE;

  // REFERENCE SRAM
  wire rg_ref_rd;
  wire [AW-1:0] rg_ref_addr;
  wire [FUJ_BEAT_W-1:0] ref_rdata;

  fuj_ram_sp #(
      .DEPTH(FUJ_CAP_REF_DEPTH),
      .WIDTH(FUJ_BEAT_W)
  ) u_ref_ram (
      .clk       (clk),
      .rm_en_i   (cp_ref_wr | rg_ref_rd),
      .rm_we_i   (cp_ref_wr),
      .rm_addr_i (cp_ref_wr ? cp_ref_cnt_q[AW-1:0] : rg_ref_addr),
      .rm_wdata_i(mx_beat_s1),
      .rm_rdata_o(ref_rdata)
  );

  // OBSERVATION SRAM
  wire rg_obs_rd;
  wire [AW-1:0] rg_obs_addr;
  wire [FUJ_ORX_W-1:0] obs_rdata;

  fuj_ram_sp #(
      .DEPTH(FUJ_CAP_OBS_DEPTH),
      .WIDTH(FUJ_ORX_W)
  ) u_obs_ram (
      .clk       (clk),
      .rm_en_i   (cp_obs_wr | rg_obs_rd),
      .rm_we_i   (cp_obs_wr),
      .rm_addr_i (cp_obs_wr ? cp_obs_cnt_q[AW-1:0] : rg_obs_addr),
      .rm_wdata_i(cp_obs_data_i),
      .rm_rdata_o(obs_rdata)
  );

  // REPLAY
  wire [FUJ_PHASE_W-1:0] rg_freq = cp_fc_i[FUJ_FC_NCO3+pair*FUJ_PHASE_W+:FUJ_PHASE_W];
  wire [SB_TAP_W-1:0] rg_tap_l = cp_fc_i[FUJ_FC_XTAP+(2*pair)*SB_TAP_W+:SB_TAP_W];
  wire [SB_TAP_W-1:0] rg_tap_u = cp_fc_i[FUJ_FC_XTAP+(2*pair+1)*SB_TAP_W+:SB_TAP_W];

  fuj_regen u_regen (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_clear   (slot_clear),
      .rg_start_i   (rg_run),
      .rg_upper_i   (cp_sb_i[0]),
      .rg_freq_i    (rg_freq),
      .rg_tap_l_i   (rg_tap_l),
      .rg_tap_u_i   (rg_tap_u),
      .rg_rtap_i    (cp_rtap_q),
      .rg_phase_i   (cp_phase_q),
      .rg_offset_i  (rg_offset_q),
      .rg_warm_i    (rg_warm_q),
      .rg_len_i     (rg_len_q),
      .rg_busy_o    (rg_busy),
      .rg_done_o    (rg_run_done),
      .rg_ref_rd_o  (rg_ref_rd),
      .rg_ref_addr_o(rg_ref_addr),
      .rg_ref_data_i(ref_rdata),
      .rg_obs_rd_o  (rg_obs_rd),
      .rg_obs_addr_o(rg_obs_addr),
      .rg_obs_data_i(obs_rdata),
      .ca_valid     (ca_valid),
      .ca_ready     (ca_ready),
      .ca_phi       (ca_phi),
      .ca_err       (ca_err),
      .ca_last      (ca_last)
  );
endmodule
