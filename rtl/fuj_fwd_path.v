// Forward datapath of one chain from the input register to the output buffer.
module fuj_fwd_path #(
    parameter integer CFR_EN   = 0,
    parameter integer FIFTH_EN = 1
) (
    clk,
    rst_n,
    adv,
    fp_beat_i,
    fp_even_i,
    fp_restart_i,
    fp_bank_sel_i,
    fp_cfg_i,
    fp_bank0_i,
    fp_bank1_i,
    fp_x_o,
    fp_beat_o,
    fp_sat_o
);

  `include "fuj_dpd_defs.vh"

  localparam integer NPAIR_ON = (FIFTH_EN != 0) ? FUJ_NPAIR : 1;
  localparam integer NSB_ON = 2 * NPAIR_ON;
  localparam integer NSMP = 2;
  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;
  localparam integer PAIR_K_W = NSMP * FUJ_PHASE_IDX_W;
  localparam integer SB_TAP_W = FUJ_XTAPS * FUJ_TAP_W;
  localparam integer PAIR_TAP_W = 2 * SB_TAP_W;
  localparam integer PAIR_BANK_W = 2 * FUJ_BANK_W;
  localparam integer LAT_BASIS = 6;  // beat in to basis terms out
  localparam integer SEL_DELAY = 13;  // held select to the predistorter input
  localparam integer K_DELAY = 31;  // extractor input to the up-shift input
  localparam integer LAT_CFR_ON = (CFR_EN != 0) ? FUJ_LAT_CFR : 0;
  localparam integer CTL_DELAY = LAT_CFR_ON + LAT_BASIS;
  localparam integer SEL_CFR_DELAY = LAT_CFR_ON + SEL_DELAY;

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire [FUJ_BEAT_W-1:0] fp_beat_i;
  input wire fp_even_i;
  input wire [FUJ_NPAIR-1:0] fp_restart_i;
  input wire [FUJ_NSB-1:0] fp_bank_sel_i;
  input wire [FUJ_FC_W-1:0] fp_cfg_i;
  input wire [FUJ_NSB*FUJ_BANK_W-1:0] fp_bank0_i;
  input wire [FUJ_NSB*FUJ_BANK_W-1:0] fp_bank1_i;
  output wire [FUJ_BEAT_W-1:0] fp_x_o;  // CFR output, the basis generator input
  output wire [FUJ_BEAT_W-1:0] fp_beat_o;
  output wire fp_sat_o;

  // CFR
  reg fp_first_q;  // beat -1, the input register's reset value, is entering
  wire [FUJ_BEAT_W-1:0] fp_x;

  generate
    if (CFR_EN != 0) begin : g_cfr
      // Valid bits travel in the chain's own delay line.
      // verilator lint_off UNUSEDSIGNAL
      wire fp_unused_cfr_valid;
      // verilator lint_on UNUSEDSIGNAL

      fuj_cfr u_cfr (
          .clk        (clk),
          .rst_n      (rst_n),
          .cf_adv_i   (adv),
          .cf_beat_i  (fp_beat_i),
          .cf_valid_i (1'b0),
          .cf_live_i  (~fp_first_q),
          .cf_ctrl_i  (fp_cfg_i[FUJ_FC_CFR_CTRL+:FUJ_CFR_NSTAGE]),
          .cf_thresh_i(fp_cfg_i[FUJ_FC_CFR_THRESH+:FUJ_CFR_NSTAGE*FUJ_SW]),
          .cf_pulse_i (fp_cfg_i[FUJ_FC_CFR_PULSE+:FUJ_CFR_PULSE_W]),
          .cf_beat_o  (fp_x),
          .cf_valid_o (fp_unused_cfr_valid)
      );
    end else begin : g_no_cfr
      wire fp_unused_cfr = ^fp_cfg_i[FUJ_FC_CFR_CTRL+:FUJ_FC_W-FUJ_FC_CFR_CTRL];

      assign fp_x = fp_beat_i;
    end
  endgenerate

  assign fp_x_o = fp_x;

  // BASIS TERMS
  wire [FUJ_BEAT_W-1:0] fp_b1;
  wire [FUJ_BEAT_W-1:0] fp_b2;
  wire [FUJ_BEAT_W-1:0] fp_b3;

  fuj_basis_gen u_basis (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .bg_beat_i(fp_x),
      .bg_b1_o  (fp_b1),
      .bg_b2_o  (fp_b2),
      .bg_b3_o  (fp_b3)
  );

  // BOUNDARY AND RESTART ALONGSIDE THE CFR AND THE BASIS
  // Beat 0 after reset restarts both NCOs. The extractor sees it after the
  // CFR and the basis generator, so the restart travels with the beat instead
  // of being taken from the first cycle out of reset.
  localparam integer CTL_W = 1 + NPAIR_ON;

  reg [CTL_DELAY*CTL_W-1:0] fp_ctl_q;
  wire [       NPAIR_ON-1:0] fp_restart = (fp_restart_i[NPAIR_ON-1:0] | {NPAIR_ON{fp_first_q}}) &
                                          {NPAIR_ON{fp_even_i}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_first_q <= 1'b1;
      fp_ctl_q   <= {(CTL_DELAY * CTL_W) {1'b0}};
    end else if (adv) begin
      fp_first_q <= 1'b0;
      fp_ctl_q   <= {fp_ctl_q[(CTL_DELAY-1)*CTL_W-1:0], fp_restart, fp_even_i};
    end
  end

  wire                            fp_even_x = fp_ctl_q[(CTL_DELAY-1)*CTL_W];
  wire [            NPAIR_ON-1:0] fp_restart_x = fp_ctl_q[(CTL_DELAY-1)*CTL_W+1+:NPAIR_ON];

  // BANK SELECT
  // The select given with beat 2m is held for beats 2m and 2m+1 and reaches
  // the predistorter with y_L[m] and y_U[m].
  reg  [              NSB_ON-1:0] fp_sel_hold_q;
  reg  [SEL_CFR_DELAY*NSB_ON-1:0] fp_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_sel_hold_q <= {NSB_ON{1'b0}};
      fp_sel_q      <= {(SEL_CFR_DELAY * NSB_ON) {1'b0}};
    end else if (adv) begin
      if (fp_even_i) begin
        fp_sel_hold_q <= fp_bank_sel_i[NSB_ON-1:0];
      end
      fp_sel_q <= {fp_sel_q[(SEL_CFR_DELAY-1)*NSB_ON-1:0], fp_sel_hold_q};
    end
  end

  wire [NSB_ON-1:0] fp_sel_pd = fp_sel_q[(SEL_CFR_DELAY-1)*NSB_ON+:NSB_ON];

  // EXTRACTION AND PREDISTORTION PER PAIR
  wire [NPAIR_ON*FUJ_CPLX_W-1:0] fp_z;
  wire [NPAIR_ON-1:0] fp_z_upper;
  wire [NPAIR_ON*PAIR_K_W-1:0] fp_k_us;
  wire [NPAIR_ON*PAIR_TAP_W-1:0] fp_itap = fp_cfg_i[FUJ_FC_ITAP+:NPAIR_ON*PAIR_TAP_W];

  genvar gp;
  generate
    for (gp = 0; gp < NPAIR_ON; gp = gp + 1) begin : g_pair
      wire [        PAIR_K_W-1:0] k;
      wire [              YW-1:0] y;
      wire                        y_upper;
      reg  [K_DELAY*PAIR_K_W-1:0] k_q;
      // verilator lint_off UNUSEDSIGNAL
      // The capture unit latches this phase once it is wired to the chains.
      wire [     FUJ_PHASE_W-1:0] nco_phase;
      // verilator lint_on UNUSEDSIGNAL

      fuj_sb_extract #(
          .PAIR(gp)
      ) u_extract (
          .clk            (clk),
          .rst_n          (rst_n),
          .adv            (adv),
          .xt_even_i      (fp_even_x),
          .xt_restart_i   (fp_restart_x[gp]),
          .xt_load_i      (1'b0),
          .xt_load_phase_i({FUJ_PHASE_W{1'b0}}),
          .xt_phase_o     (nco_phase),
          .xt_b1_i        (fp_b1),
          .xt_b2_i        (fp_b2),
          .xt_b3_i        (fp_b3),
          .xt_freq_i      (fp_cfg_i[FUJ_FC_NCO3+gp*FUJ_PHASE_W+:FUJ_PHASE_W]),
          .xt_tap_l_i     (fp_cfg_i[FUJ_FC_XTAP+gp*PAIR_TAP_W+:SB_TAP_W]),
          .xt_tap_u_i     (fp_cfg_i[FUJ_FC_XTAP+gp*PAIR_TAP_W+SB_TAP_W+:SB_TAP_W]),
          .xt_ph_o        (k),
          .xt_y_o         (y),
          .xt_y_upper_o   (y_upper)
      );

      fuj_sb_pd u_pd (
          .clk        (clk),
          .rst_n      (rst_n),
          .adv        (adv),
          .pd_y_i     (y),
          .pd_upper_i (y_upper),
          .pd_sel_i   (fp_sel_pd[2*gp+:2]),
          .pd_bank0_i (fp_bank0_i[gp*PAIR_BANK_W+:PAIR_BANK_W]),
          .pd_bank1_i (fp_bank1_i[gp*PAIR_BANK_W+:PAIR_BANK_W]),
          .pd_bypass_i(fp_cfg_i[FUJ_FC_BYPASS]),
          .pd_z_o     (fp_z[gp*FUJ_CPLX_W+:FUJ_CPLX_W]),
          .pd_upper_o (fp_z_upper[gp])
      );

      // Phase indexes wait for the interpolated correction of their beat.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          k_q <= {(K_DELAY * PAIR_K_W) {1'b0}};
        end else if (adv) begin
          k_q <= {k_q[(K_DELAY-1)*PAIR_K_W-1:0], k};
        end
      end

      assign fp_k_us[gp*PAIR_K_W+:PAIR_K_W] = k_q[(K_DELAY-1)*PAIR_K_W+:PAIR_K_W];
    end

    if (FIFTH_EN == 0) begin : g_no_fifth
      wire fp_unused_fifth = ^{
        fp_restart_i[FUJ_PAIR5],
        fp_cfg_i[FUJ_FC_NCO5+:FUJ_PHASE_W],
        fp_cfg_i[FUJ_FC_XTAP+PAIR_TAP_W+:PAIR_TAP_W],
        fp_cfg_i[FUJ_FC_ITAP+PAIR_TAP_W+:PAIR_TAP_W],
        fp_bank0_i[PAIR_BANK_W+:PAIR_BANK_W],
        fp_bank1_i[PAIR_BANK_W+:PAIR_BANK_W],
        fp_bank_sel_i[FUJ_NSB-1:NSB_ON]
      };
    end
  endgenerate

  // INTERPOLATION AND SUM
  fuj_interp_comb #(
      .FIFTH_EN(FIFTH_EN)
  ) u_interp_comb (
      .clk         (clk),
      .rst_n       (rst_n),
      .adv         (adv),
      .ic_x_i      (fp_x),
      .ic_z_i      (fp_z),
      .ic_z_upper_i(fp_z_upper),
      .ic_k_i      (fp_k_us),
      .ic_itap_i   (fp_itap),
      .ic_beat_o   (fp_beat_o),
      .ic_sat_o    (fp_sat_o)
  );

endmodule
