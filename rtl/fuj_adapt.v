// Shared adaptation engine: observation front, capture, Farrow stage, correlation accumulator and solver.
module fuj_adapt #(
    parameter integer N_CHAIN   = 8,
    parameter integer FARROW_EN = 1
) (
    clk_dp,
    rst_dp_n,
    clk_obs,
    rst_obs_n,
    s_axis_orx_tvalid,
    s_axis_orx_tready,
    s_axis_orx_tdata,
    s_axis_orx_tuser,
    slot_clear,
    ad_owner_chain_i,
    ad_owner_sb_i,
    ad_retune_i,
    ad_orx_lost_o,
    ad_cap_start_i,
    ad_cap_done_o,
    ad_cap_outcome_o,
    ad_al_start_i,
    ad_al_done_o,
    ad_al_outcome_o,
    ad_al_energy_o,
    ad_ca_start_i,
    ad_ca_done_o,
    ad_ca_outcome_o,
    ad_ca_res_o,
    ad_ca_energy_o,
    ad_sv_start_i,
    ad_sv_done_o,
    ad_sv_outcome_o,
    ad_wr_en_i,
    ad_beat_i,
    ad_valid_i,
    ad_even_i,
    ad_adv_i,
    ad_stall_i,
    ad_phase_i,
    ad_theta_i,
    ad_fc_i,
    ad_ac_i,
    ad_active_i,
    ad_zero_i,
    coef_wr_valid,
    coef_wr_chain,
    coef_wr_sb,
    coef_wr_idx,
    coef_wr_data,
    al_start,
    al_chain,
    al_sb,
    al_nom_delay,
    al_align_q,
    al_zero,
    al_half,
    al_done,
    al_outcome,
    al_delay_int,
    al_delay_frac,
    al_energy,
    al_rp_start,
    al_rp_delay,
    al_rp_len,
    al_rp_done,
    al_ready,
    ca_valid,
    ca_phi,
    ca_err,
    ca_last
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer CHAIN_W = 3;
  localparam integer TAG_W = 5;
  localparam integer LAG_W = 12;
  localparam integer LEN_W = 12;
  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;
  localparam integer ACC_RD_W = 2 * FUJ_ACC_W;
  localparam integer WAIT_W = 18;
  localparam [LEN_W-1:0] ALIGN_WARM = 12'd8;  // extractor transient
  localparam [LEN_W-1:0] CORR_WARM = 12'd103;  // and the region filter's 95-sample history
  localparam [LEN_W-1:0] CORR_LEN = 12'd1945;  // j = 103 to 2,047
  localparam [FUJ_ACC_IDX_W-1:0] IDX_RES = FUJ_ACC_RES[FUJ_ACC_IDX_W-1:0];
  localparam [FUJ_ACC_IDX_W-1:0] IDX_ENERGY = FUJ_ACC_ENERGY[FUJ_ACC_IDX_W-1:0];

  localparam [WAIT_W-1:0] TAG_PAD = 18'd65;  // the 64 cycles allowed, and the flag's own cycle

  // A sample accepted on the clk_obs edge that starts cycle a leaves the
  // front in cycle a + 9, and the tuning edge starts cycle t0 + 2, so the
  // first sample accepted orx_settle + 1 edges after it leaves in cycle
  // t0 + 2 orx_settle + 13.
  localparam [WAIT_W-1:0] SETTLED_PAD = 18'd13;

  // The last reference beat is written one cycle after it sits at the tap,
  // which is 43 cycles before m_axis in both builds. The fourth beat after it
  // is presented 46 cycles after the write, and its stall is seen one cycle
  // later.
  localparam integer SW_TAIL_W = 6;
  localparam [SW_TAIL_W-1:0] SW_TAIL = 6'd47;

  // capture phase states
  localparam [1:0] CW_IDLE = 2'd0;
  localparam [1:0] CW_TAG = 2'd1;  // waiting for the expected tag
  localparam [1:0] CW_RUN = 2'd2;

  input wire clk_dp;
  input wire rst_dp_n;
  input wire clk_obs;
  input wire rst_obs_n;

  // OBSERVATION
  input wire s_axis_orx_tvalid;
  output wire s_axis_orx_tready;
  input wire [FUJ_ORX_W-1:0] s_axis_orx_tdata;
  input wire [TAG_W-1:0] s_axis_orx_tuser;

  // SCHEDULER
  input wire slot_clear;
  input wire [CHAIN_W-1:0] ad_owner_chain_i;
  input wire [1:0] ad_owner_sb_i;
  input wire ad_retune_i;  // orx_retune, two cycles
  output wire ad_orx_lost_o;
  input wire ad_cap_start_i;
  output reg ad_cap_done_o;
  output reg [FUJ_OUT_W-1:0] ad_cap_outcome_o;
  input wire ad_al_start_i;
  output wire ad_al_done_o;
  output wire [FUJ_OUT_W-1:0] ad_al_outcome_o;
  output wire [FUJ_ACC_W-1:0] ad_al_energy_o;
  input wire ad_ca_start_i;
  output reg ad_ca_done_o;
  output reg [FUJ_OUT_W-1:0] ad_ca_outcome_o;
  output reg [FUJ_ACC_W-1:0] ad_ca_res_o;
  output reg [FUJ_ACC_W-1:0] ad_ca_energy_o;
  input wire ad_sv_start_i;
  output wire ad_sv_done_o;
  output wire [FUJ_OUT_W-1:0] ad_sv_outcome_o;
  input wire ad_wr_en_i;  // the scheduler's solve phase is still running

  // CHAINS
  input wire [N_CHAIN*FUJ_BEAT_W-1:0] ad_beat_i;
  input wire [N_CHAIN-1:0] ad_valid_i;
  input wire [N_CHAIN-1:0] ad_even_i;
  input wire [N_CHAIN-1:0] ad_adv_i;
  input wire [N_CHAIN-1:0] ad_stall_i;
  input wire [N_CHAIN*FUJ_NPAIR*FUJ_PHASE_W-1:0] ad_phase_i;
  input wire [N_CHAIN*FUJ_NPAIR*FUJ_PHASE_IDX_W-1:0] ad_theta_i;
  input wire [N_CHAIN*FUJ_FC_W-1:0] ad_fc_i;  // active forward settings
  input wire [N_CHAIN*FUJ_AC_W-1:0] ad_ac_i;  // active adaptation settings
  input wire [N_CHAIN*FUJ_NSB*FUJ_BANK_W-1:0] ad_active_i;
  input wire [N_CHAIN*FUJ_NSB-1:0] ad_zero_i;

  // COEFFICIENT WRITE BUS
  output wire coef_wr_valid;
  output wire [CHAIN_W-1:0] coef_wr_chain;
  output wire [1:0] coef_wr_sb;
  output wire [3:0] coef_wr_idx;
  output wire [FUJ_COEF_W-1:0] coef_wr_data;

  // ALIGNMENT
  output wire al_start;
  output wire [CHAIN_W-1:0] al_chain;
  output wire [1:0] al_sb;
  output wire [FUJ_NOM_DELAY_W-1:0] al_nom_delay;
  output wire [FUJ_ALIGN_Q_W-1:0] al_align_q;
  output wire al_zero;  // the slot's active bank is all zero
  output wire al_half;  // the reference start fell between two observation samples
  input wire al_done;
  input wire [FUJ_OUT_W-1:0] al_outcome;
  input wire [LAG_W-1:0] al_delay_int;  // signed, from the reference start
  input wire [2:0] al_delay_frac;
  input wire [FUJ_ACC_W-1:0] al_energy;  // reference energy over the window
  input wire al_rp_start;
  input wire [LAG_W-1:0] al_rp_delay;
  input wire [LEN_W-1:0] al_rp_len;
  output wire al_rp_done;  // the replay has fed its last sample, or was refused
  input wire al_ready;
  output wire ca_valid;
  output wire [YW-1:0] ca_phi;
  output wire [FUJ_CPLX_W-1:0] ca_err;
  output wire ca_last;

  integer c;

  // OWNER VIEWS
  // The settings are taken into registers in the slot clear and the banks
  // every cycle. The owner is stable from the slot clear on, so the bank's
  // cycle of lag is harmless.
  reg [FUJ_BANK_W-1:0] ow_bank_q;
  reg ow_zero_q;
  reg [FUJ_FC_W-1:0] ow_fc;
  reg [FUJ_AC_W-1:0] ow_ac;
  reg [FUJ_NSB*FUJ_BANK_W-1:0] ow_banks;
  reg [FUJ_NSB-1:0] ow_zeros;
  reg [FUJ_NPAIR*FUJ_PHASE_IDX_W-1:0] ow_thetas;
  reg [N_CHAIN-1:0] ow_sel;

  always @(*) begin
    ow_sel = {N_CHAIN{1'b0}};
    ow_fc = {FUJ_FC_W{1'b0}};
    ow_ac = {FUJ_AC_W{1'b0}};
    ow_banks = {(FUJ_NSB * FUJ_BANK_W) {1'b0}};
    ow_zeros = {FUJ_NSB{1'b0}};
    ow_thetas = {(FUJ_NPAIR * FUJ_PHASE_IDX_W) {1'b0}};
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      if (ad_owner_chain_i == c[CHAIN_W-1:0]) begin
        ow_sel[c] = 1'b1;
        ow_fc = ad_fc_i[c*FUJ_FC_W+:FUJ_FC_W];
        ow_ac = ad_ac_i[c*FUJ_AC_W+:FUJ_AC_W];
        ow_banks = ad_active_i[c*FUJ_NSB*FUJ_BANK_W+:FUJ_NSB*FUJ_BANK_W];
        ow_zeros = ad_zero_i[c*FUJ_NSB+:FUJ_NSB];
        ow_thetas = ad_theta_i[c*FUJ_NPAIR*FUJ_PHASE_IDX_W+:FUJ_NPAIR*FUJ_PHASE_IDX_W];
      end
    end
  end

  always @(posedge clk_dp) begin
    ow_bank_q <= ow_banks[ad_owner_sb_i*FUJ_BANK_W+:FUJ_BANK_W];
    ow_zero_q <= ow_zeros[ad_owner_sb_i];
  end

  wire [FUJ_PHASE_IDX_W-1:0] ow_theta =
      ow_thetas[ad_owner_sb_i[1]*FUJ_PHASE_IDX_W+:FUJ_PHASE_IDX_W];

  // SLOT SETTINGS
  // Every unit, the front included, takes the owner's settings in the slot
  // clear, where the scheduler takes orx_tune and orx_settle, so a commit
  // applied before the retune cannot set the ORx and the front apart.
  reg ad_retune_q;
  reg [FUJ_FC_W-1:0] sl_fc_q;
  reg [FUJ_AC_W-1:0] sl_ac_q;

  wire ad_retune_first = ad_retune_i & ~ad_retune_q;

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) ad_retune_q <= 1'b0;
    else ad_retune_q <= ad_retune_i;
  end

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      sl_fc_q <= {FUJ_FC_W{1'b0}};
      sl_ac_q <= {FUJ_AC_W{1'b0}};
    end else if (slot_clear) begin
      sl_fc_q <= ow_fc;
      sl_ac_q <= ow_ac;
    end
  end

  // OBSERVATION FRONT
  wire of_valid;
  wire [FUJ_ORX_W-1:0] of_data;
  wire cp_obs_active;
  wire of_tag_changed;
  wire of_clip_over;
  wire of_stalled;
  // The capture stores every output, and the clip of each sample reaches
  // the slot through the status flags.
  wire [TAG_W-1:0] of_tag;
  // verilator lint_off UNUSEDSIGNAL
  wire of_tag_seen;
  wire of_clip;
  // verilator lint_on UNUSEDSIGNAL

  fuj_obs_front u_obs_front (
      .clk_obs          (clk_obs),
      .rst_obs_n        (rst_obs_n),
      .s_axis_orx_tvalid(s_axis_orx_tvalid),
      .s_axis_orx_tready(s_axis_orx_tready),
      .s_axis_orx_tdata (s_axis_orx_tdata),
      .s_axis_orx_tuser (s_axis_orx_tuser),
      .clk_dp           (clk_dp),
      .rst_dp_n         (rst_dp_n),
      .of_slot_clear_i  (slot_clear),
      .of_retune_i      (ad_retune_first),
      .of_theta_i       (ow_theta),
      .of_chain_i       (ad_owner_chain_i),
      .of_sb_i          (ad_owner_sb_i),
      .of_ac_i          (sl_ac_q),
      .of_capture_i     (cp_obs_active),
      .of_valid_o       (of_valid),
      .of_data_o        (of_data),
      .of_tag_o         (of_tag),
      .of_clip_o        (of_clip),
      .of_tag_seen_o    (of_tag_seen),
      .of_tag_changed_o (of_tag_changed),
      .of_clip_over_o   (of_clip_over),
      .of_stalled_o     (of_stalled),
      .of_orx_lost_o    (ad_orx_lost_o)
  );

  // STREAM WATCH
  // The owner's stream is checked from the retune and not from the capture
  // start, because a beat lost in the settle wait moves the chain's NCO
  // against the ORx mixer that was zeroed at the retune. Stalls count until
  // the fourth beat after the last reference beat has left m_axis, because
  // the Farrow stage reads its observation. Idle beats count at the capture
  // tap from the beat that leaves the CFR in the cycle after the retune's
  // first, which the chain entered with the CFR's latency before it.
  reg sw_stall_s1;  // the owner stalled or entered no beat in the cycle before
  reg sw_idle_s1;  // the owner's beat at the capture tap was idle in the cycle before
  reg sw_on_q;  // stalls are watched
  reg sw_ref_q;  // idle beats are watched
  reg [SW_TAIL_W-1:0] sw_tail_q;  // cycles of the stall watch after the last reference beat
  reg sw_gap_q;
  wire cp_ref_end;

  wire sw_gap = sw_on_q & (sw_stall_s1 | (sw_ref_q & sw_idle_s1));

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      sw_stall_s1 <= 1'b0;
      sw_idle_s1  <= 1'b0;
    end else begin
      sw_stall_s1 <= |(ow_sel & (~ad_adv_i | ad_stall_i));
      sw_idle_s1  <= |(ow_sel & ad_adv_i & ~ad_valid_i);
    end
  end

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      sw_on_q   <= 1'b0;
      sw_ref_q  <= 1'b0;
      sw_tail_q <= {SW_TAIL_W{1'b0}};
      sw_gap_q  <= 1'b0;
    end else if (slot_clear) begin
      sw_on_q   <= 1'b0;
      sw_ref_q  <= 1'b0;
      sw_tail_q <= {SW_TAIL_W{1'b0}};
      sw_gap_q  <= 1'b0;
    end else begin
      if (sw_gap) sw_gap_q <= 1'b1;

      if (ad_retune_first) begin
        sw_on_q <= 1'b1;
      end else if (sw_gap || (sw_tail_q == {{(SW_TAIL_W - 1) {1'b0}}, 1'b1})) begin
        sw_on_q <= 1'b0;
      end

      if (ad_retune_i && ad_retune_q) sw_ref_q <= 1'b1;
      else if (cp_ref_end || sw_gap) sw_ref_q <= 1'b0;

      if (cp_ref_end) sw_tail_q <= SW_TAIL;
      else if (sw_tail_q != {SW_TAIL_W{1'b0}}) sw_tail_q <= sw_tail_q - 1'b1;
    end
  end

  // CAPTURE PHASE
  // The phase opens with the settle wait. The capture unit starts once the
  // front has seen the expected tag, which must happen within twice the
  // settle count plus TAG_PAD cycles of the retune's first cycle. From then
  // on the front's flags end the phase, and the capture unit itself watches
  // the owner's stream.
  reg [1:0] cw_state_q;
  reg [WAIT_W-1:0] cw_wait_q;  // cycles since the retune's first cycle
  wire cp_done;
  wire [FUJ_OUT_W-1:0] cp_outcome;

  wire [WAIT_W-1:0] cw_limit = {1'b0, sl_ac_q[FUJ_AC_SETTLE+:FUJ_SETTLE_W], 1'b0} + TAG_PAD;
  wire cw_start = ad_cap_start_i & ~slot_clear;

  // SETTLED TAG
  // Outputs of samples taken inside the settle count are never accepted,
  // even with the expected tag. A retune to the chain and sub-band of the
  // slot before finds that tag on samples the ORx contract leaves undefined.
  reg cw_tag_q;  // a settled output carried the expected tag
  wire [WAIT_W-1:0] cw_settled_at = {1'b0, sl_ac_q[FUJ_AC_SETTLE+:FUJ_SETTLE_W], 1'b0} + SETTLED_PAD;
  wire cw_tag_ok = of_valid & (of_tag == {ad_owner_sb_i, ad_owner_chain_i}) &
      (cw_wait_q >= cw_settled_at);

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) cw_tag_q <= 1'b0;
    else if (slot_clear || ad_retune_first) cw_tag_q <= 1'b0;
    else if (cw_tag_ok) cw_tag_q <= 1'b1;
  end

  wire cw_timeout = (cw_state_q == CW_TAG) & ~cw_tag_q & (cw_wait_q == cw_limit);
  wire cw_go = (cw_state_q == CW_TAG) & cw_tag_q;

  reg cw_end;
  reg [FUJ_OUT_W-1:0] cw_code;

  always @(*) begin
    cw_end  = 1'b1;
    cw_code = FUJ_OUT_UPDATE;
    if (cw_state_q == CW_IDLE) cw_end = 1'b0;
    else if (sw_gap_q) cw_code = FUJ_OUT_STREAM_GAP;
    else if (cw_timeout) cw_code = FUJ_OUT_ORX_TIMEOUT;
    else if (cw_state_q != CW_RUN) cw_end = 1'b0;
    else if (cp_done && cp_outcome != FUJ_OUT_UPDATE) cw_code = cp_outcome;
    else if (of_stalled) cw_code = FUJ_OUT_ORX_TIMEOUT;
    else if (of_tag_changed) cw_code = FUJ_OUT_ORX_TAG;
    else if (of_clip_over) cw_code = FUJ_OUT_ORX_CLIP;
    else if (!cp_done) cw_end = 1'b0;
  end

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      cw_state_q <= CW_IDLE;
      cw_wait_q <= {WAIT_W{1'b0}};
      ad_cap_done_o <= 1'b0;
      ad_cap_outcome_o <= FUJ_OUT_UPDATE;
    end else if (slot_clear) begin
      cw_state_q <= CW_IDLE;
      ad_cap_done_o <= 1'b0;
    end else begin
      ad_cap_done_o <= cw_end;
      if (cw_end) ad_cap_outcome_o <= cw_code;

      if (ad_retune_first) cw_wait_q <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      else if (cw_wait_q != {WAIT_W{1'b1}}) cw_wait_q <= cw_wait_q + 1'b1;

      if (cw_start) cw_state_q <= CW_TAG;
      else if (cw_end) cw_state_q <= CW_IDLE;
      else if (cw_go) cw_state_q <= CW_RUN;
    end
  end

  // CAPTURE AND REPLAY
  // The correlation replay starts two samples late, because the Farrow
  // stage reads o[j + di - 1] to o[j + di + 2] and its input of sample j is
  // the newest of them.
  localparam [LAG_W-1:0] FA_LEAD = 12'd2;

  reg rp_acc_q;  // the replay stream feeds the accumulator
  reg [LAG_W-1:0] rp_delay_q;
  reg [2:0] rp_mu_q;
  wire rp_corr = ad_ca_start_i & ~slot_clear;
  wire rp_start = rp_corr | al_rp_start;
  wire [LAG_W-1:0] rp_delay = al_rp_start ? al_rp_delay : rp_delay_q;
  wire [LEN_W-1:0] rp_warm = al_rp_start ? ALIGN_WARM : CORR_WARM;
  wire [LEN_W-1:0] rp_len = al_rp_start ? al_rp_len : CORR_LEN;
  wire rg_done;
  wire [FUJ_OUT_W-1:0] rg_outcome;
  wire cap_ca_ready;
  wire cap_ca_valid;
  wire [YW-1:0] cap_ca_phi;
  wire [FUJ_CPLX_W-1:0] cap_ca_err;
  wire cap_ca_last;
  wire fa_ready;

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      rp_acc_q   <= 1'b0;
      rp_delay_q <= {LAG_W{1'b0}};
      rp_mu_q    <= 3'd0;
    end else if (slot_clear) begin
      rp_acc_q   <= 1'b0;
      rp_delay_q <= {LAG_W{1'b0}};
      rp_mu_q    <= 3'd0;
    end else begin
      if (rp_corr) rp_acc_q <= 1'b1;
      else if (al_rp_start) rp_acc_q <= 1'b0;
      if (al_done) begin
        rp_delay_q <= al_delay_int + FA_LEAD;
        rp_mu_q    <= al_delay_frac;
      end
    end
  end

  assign cap_ca_ready = rp_acc_q ? fa_ready : al_ready;

  fuj_capture #(
      .N_CHAIN(N_CHAIN)
  ) u_capture (
      .clk            (clk_dp),
      .rst_n          (rst_dp_n),
      .slot_clear     (slot_clear),
      .cp_chain_i     (ad_owner_chain_i),
      .cp_sb_i        (ad_owner_sb_i),
      .cp_fc_i        (sl_fc_q),
      .cp_ac_i        (sl_ac_q),
      .cp_beat_i      (ad_beat_i),
      .cp_valid_i     (ad_valid_i),
      .cp_even_i      (ad_even_i),
      .cp_adv_i       (ad_adv_i),
      .cp_stall_i     (ad_stall_i),
      .cp_phase_i     (ad_phase_i),
      .cp_obs_valid_i (of_valid),
      .cp_obs_data_i  (of_data),
      .cp_start       (cw_go),
      .cp_done        (cp_done),
      .cp_outcome     (cp_outcome),
      .cp_obs_active_o(cp_obs_active),
      .cp_ref_end_o   (cp_ref_end),
      .cp_half_o      (al_half),
      .rg_start       (rp_start),
      .rg_delay_i     (rp_delay),
      .rg_warm_i      (rp_warm),
      .rg_len_i       (rp_len),
      .rg_done        (rg_done),
      .rg_outcome     (rg_outcome),
      .ca_valid       (cap_ca_valid),
      .ca_ready       (cap_ca_ready),
      .ca_phi         (cap_ca_phi),
      .ca_err         (cap_ca_err),
      .ca_last        (cap_ca_last)
  );

  // FRACTIONAL DELAY
  wire fa_valid;
  wire [YW-1:0] fa_phi;
  wire [FUJ_CPLX_W-1:0] fa_err;
  wire fa_last;
  wire acc_ready;

  fuj_farrow #(
      .FARROW_EN(FARROW_EN)
  ) u_farrow (
      .clk       (clk_dp),
      .rst_n     (rst_dp_n),
      .slot_clear(slot_clear),
      .fa_mu_i   (rp_mu_q),
      .fa_valid_i(cap_ca_valid & rp_acc_q),
      .fa_ready_o(fa_ready),
      .fa_phi_i  (cap_ca_phi),
      .fa_err_i  (cap_ca_err),
      .fa_last_i (cap_ca_last),
      .fa_valid_o(fa_valid),
      .fa_ready_i(acc_ready),
      .fa_phi_o  (fa_phi),
      .fa_err_o  (fa_err),
      .fa_last_o (fa_last)
  );

  // CORRELATION
  // Residual power and reference energy are read back before done, so the
  // scheduler sees them with it. A replay refused for want of a capture ends
  // the phase at once.
  wire acc_done;
  wire [FUJ_OUT_W-1:0] acc_outcome;
  wire [FUJ_ACC_IDX_W-1:0] sv_rd_idx;
  wire [ACC_RD_W-1:0] acc_rd_data;
  reg [1:0] rb_step_q;  // readback of the residual, then the energy
  reg rb_res_valid_q;
  reg rb_energy_valid_q;
  reg [FUJ_OUT_W-1:0] rb_outcome_q;

  wire rp_refused = rp_acc_q & rg_done & (rg_outcome != FUJ_OUT_UPDATE);
  wire [FUJ_ACC_IDX_W-1:0] acc_rd_idx = (rb_step_q == 2'd1) ? IDX_RES :
      (rb_step_q == 2'd2) ? IDX_ENERGY : sv_rd_idx;

  fuj_corr_acc u_corr_acc (
      .clk        (clk_dp),
      .rst_n      (rst_dp_n),
      .slot_clear (slot_clear),
      .ca_start   (rp_corr),
      .ca_pair    (ad_owner_sb_i[1]),
      .ca_valid   (fa_valid),
      .ca_ready   (acc_ready),
      .ca_phi     (fa_phi),
      .ca_err     (fa_err),
      .ca_last    (fa_last),
      .ca_done    (acc_done),
      .ca_outcome (acc_outcome),
      .acc_rd_idx (acc_rd_idx),
      .acc_rd_data(acc_rd_data)
  );

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      rb_step_q <= 2'd0;
      rb_res_valid_q <= 1'b0;
      rb_energy_valid_q <= 1'b0;
      rb_outcome_q <= FUJ_OUT_UPDATE;
      ad_ca_done_o <= 1'b0;
      ad_ca_outcome_o <= FUJ_OUT_UPDATE;
      ad_ca_res_o <= {FUJ_ACC_W{1'b0}};
      ad_ca_energy_o <= {FUJ_ACC_W{1'b0}};
    end else if (slot_clear) begin
      rb_step_q <= 2'd0;
      rb_res_valid_q <= 1'b0;
      rb_energy_valid_q <= 1'b0;
      ad_ca_done_o <= 1'b0;
    end else begin
      rb_res_valid_q <= rb_step_q == 2'd1;
      rb_energy_valid_q <= rb_step_q == 2'd2;
      ad_ca_done_o <= rb_energy_valid_q | rp_refused;

      if (acc_done) begin
        rb_step_q <= 2'd1;
        rb_outcome_q <= acc_outcome;
      end else if (rb_step_q == 2'd1) begin
        rb_step_q <= 2'd2;
      end else begin
        rb_step_q <= 2'd0;
      end

      if (rb_res_valid_q) ad_ca_res_o <= acc_rd_data[FUJ_ACC_W-1:0];
      if (rb_energy_valid_q) ad_ca_energy_o <= acc_rd_data[FUJ_ACC_W-1:0];
      if (rp_refused) ad_ca_outcome_o <= rg_outcome;
      else if (rb_energy_valid_q) ad_ca_outcome_o <= rb_outcome_q;
    end
  end

  // SOLVER ABORT
  // The scheduler drops the write enable in the cycle after it decides the
  // slot's outcome. A solve still running then has its writes and done
  // masked at once and is cleared in the next cycle, so none of its words is
  // presented once the slot has ended.
  reg  sv_busy_q;  // started and not yet answered
  reg  sv_abort_q;
  wire sv_done;
  wire sv_wr_valid;

  wire sv_abort = sv_busy_q & ~ad_wr_en_i;
  wire sv_mask = sv_abort | sv_abort_q;
  wire sv_clear = slot_clear | sv_abort_q;

  always @(posedge clk_dp or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      sv_busy_q  <= 1'b0;
      sv_abort_q <= 1'b0;
    end else begin
      sv_abort_q <= sv_abort;
      if (slot_clear || sv_abort || sv_done) sv_busy_q <= 1'b0;
      else if (ad_sv_start_i) sv_busy_q <= 1'b1;
    end
  end

  assign ad_sv_done_o  = sv_done & ~sv_mask;
  assign coef_wr_valid = sv_wr_valid & ~sv_mask;

  // SOLVER
  fuj_solver u_solver (
      .clk          (clk_dp),
      .rst_n        (rst_dp_n),
      .slot_clear   (sv_clear),
      .sv_start     (ad_sv_start_i),
      .sv_chain     (ad_owner_chain_i),
      .sv_sb        (ad_owner_sb_i),
      .sv_lambda    (sl_ac_q[FUJ_AC_LAMBDA+:FUJ_LAMBDA_W]),
      .sv_mu        (sl_ac_q[FUJ_AC_MU+:FUJ_MU_W]),
      .sv_norm_bound(sl_ac_q[FUJ_AC_NORM_BOUND+:FUJ_NORM_BOUND_W]),
      .sv_c_old     (ow_bank_q),
      .sv_done      (sv_done),
      .sv_outcome   (ad_sv_outcome_o),
      .acc_rd_idx   (sv_rd_idx),
      .acc_rd_data  (acc_rd_data),
      .coef_wr_valid(sv_wr_valid),
      .coef_wr_chain(coef_wr_chain),
      .coef_wr_sb   (coef_wr_sb),
      .coef_wr_idx  (coef_wr_idx),
      .coef_wr_data (coef_wr_data)
  );

  // ALIGNMENT PORTS
  assign al_start = ad_al_start_i;
  assign ad_al_done_o = al_done;
  assign ad_al_outcome_o = al_outcome;
  assign ad_al_energy_o = al_energy;
  assign ca_valid = cap_ca_valid & ~rp_acc_q;
  assign ca_phi = cap_ca_phi;
  assign ca_err = cap_ca_err;
  assign ca_last = cap_ca_last;
  assign al_rp_done = rg_done & ~rp_acc_q;
  assign al_chain = ad_owner_chain_i;
  assign al_sb = ad_owner_sb_i;
  assign al_nom_delay = sl_ac_q[FUJ_AC_NOM_DELAY+:FUJ_NOM_DELAY_W];
  assign al_align_q = sl_ac_q[FUJ_AC_ALIGN_Q+:FUJ_ALIGN_Q_W];
  assign al_zero = ow_zero_q;
endmodule
