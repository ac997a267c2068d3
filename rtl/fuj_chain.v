// One chain: input register, forward path, output buffer and settings.
module fuj_chain #(
    parameter integer CFR_EN   = 0,
    parameter integer FIFTH_EN = 1,
    parameter integer CHAIN_ID = 0
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    ch_fwd_cfg_i,
    ch_commit_pend_i,
    ch_commit_done_o,
    ch_reconfig_o,
    ch_closed_o,
    ch_coef_wr_i,
    ch_coef_sb_i,
    ch_coef_bank_i,
    ch_coef_idx_i,
    ch_coef_wdata_i,
    ch_coef_rdata_o,
    ch_hw_wr_i,
    ch_hw_chain_i,
    ch_hw_sb_i,
    ch_hw_idx_i,
    ch_hw_data_i,
    ch_sw_swap_i,
    ch_hw_swap_i,
    ch_rollback_i,
    ch_flip_pend_o,
    ch_bank_sel_o,
    ch_idle_evt_o,
    ch_stall_evt_o,
    ch_sat_evt_o,
    ch_beat_o,
    ch_valid_o,
    ch_even_o,
    ch_phase_o,
    ch_theta_o,
    ch_cfg_o,
    ch_active_o,
    ch_zero_o
);
  `include "fuj_dpd_defs.vh"

  localparam integer LAT_CFR_ON = (CFR_EN != 0) ? FUJ_LAT_CFR : 0;
  localparam integer FWD_LAT = FUJ_LAT_CORE + LAT_CFR_ON - 2;  // input and output register excluded
  localparam integer CORE_CFG_W = FUJ_FC_CFR_CTRL;  // bypass, NCO words and filter taps
  localparam integer PAIR_TAP_W = 2 * FUJ_XTAPS * FUJ_TAP_W;  // L and U taps of one pair

  input wire clk;
  input wire rst_n;

  // chain streams
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [FUJ_BEAT_W-1:0] s_axis_tdata;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [FUJ_BEAT_W-1:0] m_axis_tdata;

  // forward settings
  input wire [FUJ_FC_W-1:0] ch_fwd_cfg_i;  // shadow copy
  input wire ch_commit_pend_i;
  output wire ch_commit_done_o;
  output wire [FUJ_NPAIR-1:0] ch_reconfig_o;
  output wire [FUJ_NPAIR-1:0] ch_closed_o;  // the pending commit reconfigures the pair

  // register file coefficient port, one address for write and read
  input wire ch_coef_wr_i;
  input wire [1:0] ch_coef_sb_i;
  input wire ch_coef_bank_i;
  input wire [3:0] ch_coef_idx_i;
  input wire [FUJ_COEF_W-1:0] ch_coef_wdata_i;
  output wire [FUJ_COEF_W-1:0] ch_coef_rdata_o;

  // solver write bus, decoded in the banks
  input wire ch_hw_wr_i;
  input wire [2:0] ch_hw_chain_i;
  input wire [1:0] ch_hw_sb_i;
  input wire [3:0] ch_hw_idx_i;
  input wire [FUJ_COEF_W-1:0] ch_hw_data_i;

  // flips and status
  input wire [FUJ_NSB-1:0] ch_sw_swap_i;
  input wire [FUJ_NSB-1:0] ch_hw_swap_i;
  input wire [FUJ_NSB-1:0] ch_rollback_i;
  output wire [FUJ_NSB-1:0] ch_flip_pend_o;
  output wire [FUJ_NSB-1:0] ch_bank_sel_o;

  // counter events
  output wire ch_idle_evt_o;
  output wire ch_stall_evt_o;
  output wire ch_sat_evt_o;

  // capture taps, at the CFR output
  output wire [FUJ_BEAT_W-1:0] ch_beat_o;
  output wire ch_valid_o;
  output wire ch_even_o;
  output wire [FUJ_NPAIR*FUJ_PHASE_W-1:0] ch_phase_o;  // pair phases of that beat
  output wire [FUJ_NPAIR*FUJ_PHASE_IDX_W-1:0] ch_theta_o;  // pair phase index of the entering beat
  output wire [FUJ_FC_W-1:0] ch_cfg_o;  // settings of the beat at the CFR output
  output wire [FUJ_NSB*FUJ_BANK_W-1:0] ch_active_o;  // active bank of every sub-band
  output wire [FUJ_NSB-1:0] ch_zero_o;  // active bank all zero

  reg ch_adv_q;
  reg ch_even_next_q;  // the next entered beat has an even index

  // ENTRY AND COMMIT
  wire ch_boundary = ch_adv_q & ch_even_next_q;
  wire ch_set_in_flight;  // a committed set has not reached the core yet
  wire [FUJ_NPAIR-1:0] ch_bank_zero;  // words of the pair are zeroed this cycle
  wire ch_apply = ch_boundary & ch_commit_pend_i & ~ch_set_in_flight;

  reg [FUJ_FC_W-1:0] ch_cfg_q;

  wire ch_nco3_diff = ch_fwd_cfg_i[FUJ_FC_NCO3+:FUJ_PHASE_W] != ch_cfg_q[FUJ_FC_NCO3+:FUJ_PHASE_W];
  wire ch_nco5_diff = ch_fwd_cfg_i[FUJ_FC_NCO5+:FUJ_PHASE_W] != ch_cfg_q[FUJ_FC_NCO5+:FUJ_PHASE_W];
  wire ch_taps3_diff =
      (ch_fwd_cfg_i[FUJ_FC_XTAP+:PAIR_TAP_W] != ch_cfg_q[FUJ_FC_XTAP+:PAIR_TAP_W]) |
      (ch_fwd_cfg_i[FUJ_FC_ITAP+:PAIR_TAP_W] != ch_cfg_q[FUJ_FC_ITAP+:PAIR_TAP_W]);
  wire ch_taps5_diff =
      (ch_fwd_cfg_i[FUJ_FC_XTAP+PAIR_TAP_W+:PAIR_TAP_W] !=
       ch_cfg_q[FUJ_FC_XTAP+PAIR_TAP_W+:PAIR_TAP_W]) |
      (ch_fwd_cfg_i[FUJ_FC_ITAP+PAIR_TAP_W+:PAIR_TAP_W] !=
       ch_cfg_q[FUJ_FC_ITAP+PAIR_TAP_W+:PAIR_TAP_W]);
  wire [FUJ_NPAIR-1:0] ch_pair_diff = {ch_nco5_diff | ch_taps5_diff, ch_nco3_diff | ch_taps3_diff};

  // PENDING RECONFIGURATION
  // Once the pending commit has differed from the active set in a pair, it
  // clears that pair even if a later shadow write restores the old values,
  // because solver writes and flips of the pair were already held back.
  reg [FUJ_NPAIR-1:0] ch_reconf_seen_q;

  wire [FUJ_NPAIR-1:0] ch_reconf_pend = {FUJ_NPAIR{ch_commit_pend_i}} &
      (ch_pair_diff | ch_reconf_seen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ch_reconf_seen_q <= {FUJ_NPAIR{1'b0}};
    else ch_reconf_seen_q <= ch_reconf_pend & ~{FUJ_NPAIR{ch_apply}};
  end

  wire [FUJ_NPAIR-1:0] ch_restart = {FUJ_NPAIR{ch_apply}} & {ch_nco5_diff, ch_nco3_diff};
  assign ch_reconfig_o = {FUJ_NPAIR{ch_apply}} & ch_reconf_pend;
  assign ch_closed_o = ch_reconf_pend;
  assign ch_commit_done_o = ch_apply;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ch_cfg_q <= {FUJ_FC_W{1'b0}};
    else if (ch_apply) ch_cfg_q <= ch_fwd_cfg_i;
  end

  // INPUT REGISTER
  reg [FUJ_BEAT_W-1:0] ch_beat_s0_q;
  reg ch_valid_s0_q;
  reg ch_even_s0_q;
  reg [FUJ_NPAIR-1:0] ch_restart_s0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_even_next_q <= 1'b1;
      ch_beat_s0_q <= {FUJ_BEAT_W{1'b0}};
      ch_valid_s0_q <= 1'b0;
      ch_even_s0_q <= 1'b0;
      ch_restart_s0_q <= {FUJ_NPAIR{1'b0}};
    end else if (ch_adv_q) begin
      ch_even_next_q <= ~ch_even_next_q;
      ch_beat_s0_q <= s_axis_tvalid ? s_axis_tdata : {FUJ_BEAT_W{1'b0}};
      ch_valid_s0_q <= s_axis_tvalid;
      ch_even_s0_q <= ch_even_next_q;
      ch_restart_s0_q <= ch_restart;
    end
  end

  assign s_axis_tready = ch_adv_q;

  // PAIR PHASES
  // The phase of every entering beat is kept beside the input register, so
  // the capture and the ORx retune read it without reaching into the NCOs.
  // A restart at the boundary beat gives that beat phase 0 and the next one
  // twice the new frequency word.
  reg [FUJ_NPAIR*FUJ_PHASE_W-1:0] ch_ph_next_q;  // phase of the next beat to enter

  genvar gp;
  generate
    for (gp = 0; gp < FUJ_NPAIR; gp = gp + 1) begin : g_phase
      // the step is twice the frequency word, so its top bit drops out
      wire [FUJ_PHASE_W-2:0] freq_cur = ch_cfg_q[FUJ_FC_NCO3+gp*FUJ_PHASE_W+:FUJ_PHASE_W-1];
      wire [FUJ_PHASE_W-2:0] freq_new = ch_fwd_cfg_i[FUJ_FC_NCO3+gp*FUJ_PHASE_W+:FUJ_PHASE_W-1];
      wire [FUJ_PHASE_W-1:0] ph_next = ch_ph_next_q[gp*FUJ_PHASE_W+:FUJ_PHASE_W];
      wire [FUJ_PHASE_W-1:0] ph_step = ch_restart[gp] ? {freq_new, 1'b0} : ph_next + {freq_cur, 1'b0};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ch_ph_next_q[gp*FUJ_PHASE_W+:FUJ_PHASE_W] <= {FUJ_PHASE_W{1'b0}};
        else if (ch_adv_q) ch_ph_next_q[gp*FUJ_PHASE_W+:FUJ_PHASE_W] <= ph_step;
      end

      // Without the CFR the capture taps sit at the input register.
      if (CFR_EN == 0) begin : g_phase_s0
        reg [FUJ_PHASE_W-1:0] ph_s0_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) ph_s0_q <= {FUJ_PHASE_W{1'b0}};
          else if (ch_adv_q) ph_s0_q <= ch_restart[gp] ? {FUJ_PHASE_W{1'b0}} : ph_next;
        end

        assign ch_phase_o[gp*FUJ_PHASE_W+:FUJ_PHASE_W] = ph_s0_q;
      end

      // A restart of the pair also ends any slot that would latch this index,
      // so the index ignores it.
      assign ch_theta_o[gp*FUJ_PHASE_IDX_W+:FUJ_PHASE_IDX_W] =
          ph_next[FUJ_PHASE_W-1-:FUJ_PHASE_IDX_W];
    end
  endgenerate

  // VALID DELAY LINE
  reg [FWD_LAT:1] ch_valid_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ch_valid_pipe_q <= {FWD_LAT{1'b0}};
    else if (ch_adv_q) ch_valid_pipe_q <= {ch_valid_pipe_q[FWD_LAT-1:1], ch_valid_s0_q};
  end

  // CORE SETTINGS
  // The CFR takes its settings at the entry of b0, and everything behind it
  // takes the core settings when b0 leaves the CFR, LAT_CFR_ON advances
  // later. A later commit waits until that entry has passed, so one set is
  // in flight.
  wire [FUJ_FC_W-1:0] ch_fp_cfg;
  wire [FUJ_BEAT_W-1:0] ch_fp_x;
  wire ch_valid_x;

  generate
    if (CFR_EN != 0) begin : g_core_late
      reg [LAT_CFR_ON-1:0] ch_apply_q;
      reg [LAT_CFR_ON*FUJ_NPAIR-1:0] ch_restart_q;
      reg [CORE_CFG_W-1:0] ch_core_cfg_q;
      reg [FUJ_NPAIR*FUJ_PHASE_W-1:0] ch_ph_x_next_q;  // phase of the next beat out of the CFR
      reg [FUJ_NPAIR*FUJ_PHASE_W-1:0] ch_ph_x_q;

      wire ch_apply_x = ch_adv_q & ch_apply_q[LAT_CFR_ON-1];
      wire [FUJ_NPAIR-1:0] ch_restart_x = {FUJ_NPAIR{ch_adv_q}} &
          ch_restart_q[(LAT_CFR_ON-1)*FUJ_NPAIR+:FUJ_NPAIR];

      assign ch_set_in_flight = |ch_apply_q;

      // The banks of a reconfigured pair are zeroed when b0 reaches the
      // predistorter. One set is in flight, so its pairs need no delay line.
      reg [FUJ_NPAIR-1:0] ch_zero_pairs_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ch_zero_pairs_q <= {FUJ_NPAIR{1'b0}};
        else if (ch_apply) ch_zero_pairs_q <= ch_reconfig_o;
      end

      assign ch_bank_zero = {FUJ_NPAIR{ch_apply_x}} & ch_zero_pairs_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ch_apply_q   <= {LAT_CFR_ON{1'b0}};
          ch_restart_q <= {(LAT_CFR_ON * FUJ_NPAIR) {1'b0}};
        end else if (ch_adv_q) begin
          ch_apply_q   <= {ch_apply_q[LAT_CFR_ON-2:0], ch_apply};
          ch_restart_q <= {ch_restart_q[(LAT_CFR_ON-1)*FUJ_NPAIR-1:0], ch_restart};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ch_core_cfg_q <= {CORE_CFG_W{1'b0}};
        else if (ch_apply_x) ch_core_cfg_q <= ch_cfg_q[CORE_CFG_W-1:0];
      end

      // pair phases of the beat at the CFR output
      genvar gx;
      for (gx = 0; gx < FUJ_NPAIR; gx = gx + 1) begin : g_phase_x
        wire [FUJ_PHASE_W-2:0] freq_cur = ch_core_cfg_q[FUJ_FC_NCO3+gx*FUJ_PHASE_W+:FUJ_PHASE_W-1];
        wire [FUJ_PHASE_W-2:0] freq_new = ch_cfg_q[FUJ_FC_NCO3+gx*FUJ_PHASE_W+:FUJ_PHASE_W-1];
        wire [FUJ_PHASE_W-1:0] ph_next = ch_ph_x_next_q[gx*FUJ_PHASE_W+:FUJ_PHASE_W];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ch_ph_x_next_q[gx*FUJ_PHASE_W+:FUJ_PHASE_W] <= {FUJ_PHASE_W{1'b0}};
            ch_ph_x_q[gx*FUJ_PHASE_W+:FUJ_PHASE_W] <= {FUJ_PHASE_W{1'b0}};
          end else if (ch_restart_x[gx]) begin
            ch_ph_x_next_q[gx*FUJ_PHASE_W+:FUJ_PHASE_W] <= {freq_new, 1'b0};
            ch_ph_x_q[gx*FUJ_PHASE_W+:FUJ_PHASE_W] <= {FUJ_PHASE_W{1'b0}};
          end else if (ch_adv_q) begin
            ch_ph_x_next_q[gx*FUJ_PHASE_W+:FUJ_PHASE_W] <= ph_next + {freq_cur, 1'b0};
            ch_ph_x_q[gx*FUJ_PHASE_W+:FUJ_PHASE_W] <= ph_next;
          end
        end
      end

      assign ch_fp_cfg  = {ch_cfg_q[FUJ_FC_W-1:CORE_CFG_W], ch_core_cfg_q};
      assign ch_phase_o = ch_ph_x_q;
      assign ch_valid_x = ch_valid_pipe_q[LAT_CFR_ON];
    end else begin : g_core_now
      assign ch_set_in_flight = 1'b0;
      assign ch_bank_zero = ch_reconfig_o;
      assign ch_fp_cfg = ch_cfg_q;
      assign ch_valid_x = ch_valid_s0_q;
    end
  endgenerate

  // The CFR delay is even, so the beat at its output has the parity of the
  // beat in the input register.
  assign ch_beat_o  = ch_fp_x;
  assign ch_valid_o = ch_valid_x;
  assign ch_even_o  = ch_even_s0_q;
  assign ch_cfg_o   = ch_fp_cfg;

  // COEFFICIENT BANKS
  wire [FUJ_NSB*FUJ_BANK_W-1:0] ch_bank0;
  wire [FUJ_NSB*FUJ_BANK_W-1:0] ch_bank1;
  wire [FUJ_NSB-1:0] ch_bank_sel;

  fuj_coef_bank #(
      .FIFTH_EN(FIFTH_EN),
      .CHAIN_ID(CHAIN_ID),
      .CFR_LAT (LAT_CFR_ON)
  ) u_coef_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cb_adv_i(ch_adv_q),
      .cb_even_i(ch_even_next_q),
      .cb_sw_wr_i(ch_coef_wr_i),
      .cb_sw_sb_i(ch_coef_sb_i),
      .cb_sw_bank_i(ch_coef_bank_i),
      .cb_sw_idx_i(ch_coef_idx_i),
      .cb_sw_data_i(ch_coef_wdata_i),
      .cb_bus_valid_i(ch_hw_wr_i),
      .cb_bus_chain_i(ch_hw_chain_i),
      .cb_bus_sb_i(ch_hw_sb_i),
      .cb_bus_idx_i(ch_hw_idx_i),
      .cb_bus_data_i(ch_hw_data_i),
      .cb_sw_swap_i(ch_sw_swap_i),
      .cb_hw_swap_i(ch_hw_swap_i),
      .cb_rollback_i(ch_rollback_i),
      .cb_reconfig_pend_i(ch_reconf_pend),
      .cb_reconfig_i(ch_reconfig_o),
      .cb_zero_i(ch_bank_zero),
      .cb_rd_sb_i(ch_coef_sb_i),
      .cb_rd_bank_i(ch_coef_bank_i),
      .cb_rd_idx_i(ch_coef_idx_i),
      .cb_rd_data_o(ch_coef_rdata_o),
      .cb_bank0_o(ch_bank0),
      .cb_bank1_o(ch_bank1),
      .cb_sel_o(ch_bank_sel),
      .cb_flip_pend_o(ch_flip_pend_o)
  );

  assign ch_bank_sel_o = ch_bank_sel;

  // ACTIVE BANKS
  reg [FUJ_NSB-1:0] ch_zero_q;

  genvar gs;
  generate
    for (gs = 0; gs < FUJ_NSB; gs = gs + 1) begin : g_active
      wire [FUJ_BANK_W-1:0] bank_active = ch_bank_sel[gs] ? ch_bank1[gs*FUJ_BANK_W+:FUJ_BANK_W] :
          ch_bank0[gs*FUJ_BANK_W+:FUJ_BANK_W];

      assign ch_active_o[gs*FUJ_BANK_W+:FUJ_BANK_W] = bank_active;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ch_zero_q[gs] <= 1'b1;
        else ch_zero_q[gs] <= ~|bank_active[FUJ_NCOEF*FUJ_COEF_W-1:0];
      end
    end
  endgenerate

  assign ch_zero_o = ch_zero_q;

  // FORWARD PATH
  wire [FUJ_BEAT_W-1:0] ch_fp_beat;
  wire ch_fp_sat;

  fuj_fwd_path #(
      .CFR_EN  (CFR_EN),
      .FIFTH_EN(FIFTH_EN)
  ) u_fwd_path (
      .clk(clk),
      .rst_n(rst_n),
      .adv(ch_adv_q),
      .fp_beat_i(ch_beat_s0_q),
      .fp_even_i(ch_even_s0_q),
      .fp_restart_i(ch_restart_s0_q),
      .fp_bank_sel_i(ch_bank_sel),
      .fp_cfg_i(ch_fp_cfg),
      .fp_bank0_i(ch_bank0),
      .fp_bank1_i(ch_bank1),
      .fp_x_o(ch_fp_x),
      .fp_beat_o(ch_fp_beat),
      .fp_sat_o(ch_fp_sat)
  );

  // OUTPUT BUFFER
  // The head entry is the output register. adv is a flop, so m_axis_tready
  // reaches the pipeline only through it. An output stall drops adv in the
  // next cycle, and adv rises again only once the buffer has emptied, so a
  // beat never waits behind an earlier one in a cycle with adv high. The
  // tail entry holds the beat that arrives in the first stalled cycle.
  reg ch_head_valid_q;
  reg ch_tail_valid_q;
  reg [FUJ_BEAT_W-1:0] ch_head_q;
  reg [FUJ_BEAT_W-1:0] ch_tail_q;
  reg ch_head_sat_q;
  reg ch_tail_sat_q;

  wire ch_push = ch_adv_q & ch_valid_pipe_q[FWD_LAT];
  wire ch_pop = ch_head_valid_q & m_axis_tready;
  wire ch_stall = ch_head_valid_q & ~m_axis_tready;
  wire ch_head_free = ~ch_head_valid_q | ch_pop;
  wire ch_tail_load = ch_push & ~ch_head_free;
  wire ch_tail_valid_d = ~ch_head_free & (ch_tail_valid_q | ch_push);
  wire ch_head_valid_d = ~ch_head_free | ch_tail_valid_q | ch_push;
  wire ch_adv_d = (ch_adv_q & ~ch_stall) | (~ch_head_valid_d & ~ch_tail_valid_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_adv_q <= 1'b0;
      ch_head_valid_q <= 1'b0;
      ch_tail_valid_q <= 1'b0;
      ch_head_q <= {FUJ_BEAT_W{1'b0}};
      ch_tail_q <= {FUJ_BEAT_W{1'b0}};
      ch_head_sat_q <= 1'b0;
      ch_tail_sat_q <= 1'b0;
    end else begin
      ch_adv_q <= ch_adv_d;
      ch_head_valid_q <= ch_head_valid_d;
      ch_tail_valid_q <= ch_tail_valid_d;
      if (ch_head_free) begin
        if (ch_tail_valid_q) begin
          ch_head_q <= ch_tail_q;
          ch_head_sat_q <= ch_tail_sat_q;
        end else if (ch_push) begin
          ch_head_q <= ch_fp_beat;
          ch_head_sat_q <= ch_fp_sat;
        end
      end
      if (ch_tail_load) begin
        ch_tail_q <= ch_fp_beat;
        ch_tail_sat_q <= ch_fp_sat;
      end
    end
  end

  assign m_axis_tvalid  = ch_head_valid_q;
  assign m_axis_tdata   = ch_head_q;

  // EVENTS
  assign ch_idle_evt_o  = ch_adv_q & ~s_axis_tvalid;
  assign ch_stall_evt_o = ch_stall;
  assign ch_sat_evt_o   = ch_pop & ch_head_sat_q;
endmodule
