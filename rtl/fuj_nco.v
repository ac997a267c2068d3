// Pair NCO with two phases per beat and a quarter-wave table lookup.
module fuj_nco (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        adv,
    input  wire        nc_restart_i,
    input  wire        nc_load_i,
    input  wire [31:0] nc_load_phase_i,
    input  wire [31:0] nc_freq_i,
    output wire [31:0] nc_phase_o,
    output wire [23:0] nc_k_o,
    output wire [31:0] nc_s_mag_o,
    output wire [ 1:0] nc_s_neg_o,
    output wire [31:0] nc_c_mag_o,
    output wire [ 1:0] nc_c_neg_o
);
  `include "fuj_dpd_defs.vh"

  localparam integer IDX_LSB = FUJ_PHASE_W - FUJ_PHASE_IDX_W;

  reg  [FUJ_PHASE_W-1:0] nc_phase0_q;  // sample 0 of the beat at the input
  reg  [FUJ_PHASE_W-1:0] nc_phase1_q;  // sample 1, always phase0 + F
  reg                    nc_start_q;

  wire                   nc_restart;
  wire [FUJ_PHASE_W-1:0] nc_phase0;
  wire [FUJ_PHASE_W-1:0] nc_phase1;
  wire [FUJ_PHASE_W-1:0] nc_step;

  // PHASE ACCUMULATORS
  // The first beat after reset counts as a restart so that sample 1 starts at F.
  // A load sets the phase of sample 0 of the beat at the input, as the
  // reference regeneration needs. The chain ties it low.
  assign nc_restart = nc_restart_i | nc_start_q;
  assign nc_phase0 = nc_load_i ? nc_load_phase_i : nc_restart ? {FUJ_PHASE_W{1'b0}} : nc_phase0_q;
  assign nc_phase1 = nc_load_i ? nc_load_phase_i + nc_freq_i : nc_restart ? nc_freq_i : nc_phase1_q;
  assign nc_step = {nc_freq_i[FUJ_PHASE_W-2:0], 1'b0};
  assign nc_phase_o = nc_phase0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nc_phase0_q <= {FUJ_PHASE_W{1'b0}};
      nc_phase1_q <= {FUJ_PHASE_W{1'b0}};
      nc_start_q  <= 1'b1;
    end else if (adv) begin
      nc_phase0_q <= nc_phase0 + nc_step;
      nc_phase1_q <= nc_phase1 + nc_step;
      nc_start_q  <= 1'b0;
    end
  end

  assign nc_k_o = {nc_phase1[FUJ_PHASE_W-1:IDX_LSB], nc_phase0[FUJ_PHASE_W-1:IDX_LSB]};

  // QUADRANT MAPPING
  // Only magnitudes leave the table. The signs are applied after the first
  // multiply stage so that no incrementer sits between table and multiplier.
  genvar smp;
  generate
    for (smp = 0; smp < 2; smp = smp + 1) begin : g_smp
      wire [FUJ_PHASE_IDX_W-1:0] nc_k;
      wire [    FUJ_QTBL_AW-1:0] nc_s_addr;

      assign nc_k = nc_k_o[smp*FUJ_PHASE_IDX_W+:FUJ_PHASE_IDX_W];
      assign nc_s_addr = nc_k[FUJ_QTBL_AW-1:0] ^ {FUJ_QTBL_AW{nc_k[FUJ_QTBL_AW]}};
      assign nc_s_neg_o[smp] = nc_k[FUJ_QTBL_AW+1];
      assign nc_c_neg_o[smp] = nc_k[FUJ_QTBL_AW+1] ^ nc_k[FUJ_QTBL_AW];

      fuj_qwave_rom u_sin (
          .qw_addr_i(nc_s_addr),
          .qw_data_o(nc_s_mag_o[smp*FUJ_TRIG_W+:FUJ_TRIG_W])
      );

      fuj_qwave_rom u_cos (
          .qw_addr_i(~nc_s_addr),
          .qw_data_o(nc_c_mag_o[smp*FUJ_TRIG_W+:FUJ_TRIG_W])
      );
    end
  endgenerate
endmodule
