// Correlation accumulator: sixteen complex MACs build R, p, residual power and reference energy.
module fuj_corr_acc (
    clk,
    rst_n,
    slot_clear,
    ca_start,
    ca_pair,
    ca_valid,
    ca_ready,
    ca_phi,
    ca_err,
    ca_last,
    ca_done,
    ca_outcome,
    acc_rd_idx,
    acc_rd_data
);

  `include "fuj_dpd_defs.vh"

  localparam integer YW = FUJ_NORD * FUJ_CPLX_W;  // {y3, y2, y1}
  localparam integer AW = 2 * FUJ_ACC_W;  // {imaginary, real}
  localparam integer NLANE = 16;
  localparam integer NPHASE = 6;  // cycles per sample
  localparam integer PH_W = 3;
  localparam [PH_W-1:0] PH_LAST = 3'd5;
  localparam integer NWORD = 1 << FUJ_ACC_IDX_W;  // read port address space
  localparam integer NSRC = FUJ_NCOEF + 2;
  localparam integer SRC_ERR = FUJ_NCOEF;
  localparam integer SRC_REF = FUJ_NCOEF + 1;
  localparam integer BYTE_W = 8;
  localparam integer HALF_W = FUJ_SW + BYTE_W + 1;  // 16-bit operand times one byte
  localparam integer PROD_W = 2 * FUJ_SW + 1;  // sum of two 16x16 products
  localparam integer NHALF = 8;
  localparam [1:0] FILL_FULL = 2'd3;  // lags 1..3 hold samples

  input wire clk;
  input wire rst_n;
  input wire slot_clear;
  input wire ca_start;
  input wire ca_pair;  // 0 third-order pair, 1 fifth-order pair
  input wire ca_valid;
  output wire ca_ready;
  input wire [YW-1:0] ca_phi;
  input wire [FUJ_CPLX_W-1:0] ca_err;
  input wire ca_last;
  output reg ca_done;
  output wire [FUJ_OUT_W-1:0] ca_outcome;
  input wire [FUJ_ACC_IDX_W-1:0] acc_rd_idx;
  output reg [AW-1:0] acc_rd_data;

  // OPERAND TABLE
  // Each accumulator index has a fixed lane (index / 6) and phase (index % 6).
  // Sources 0..11 are phi_i, 12 is e and 13 is the alignment reference a.
  function integer ca_row_start;
    input integer row;
    begin
      ca_row_start = row * FUJ_NCOEF - (row * (row - 1)) / 2;
    end
  endfunction

  function integer ca_src_first;
    input integer idx;
    integer row;
    begin
      ca_src_first = 0;
      if (idx < FUJ_NR) begin
        for (row = 0; row < FUJ_NCOEF; row = row + 1) begin
          if (idx >= ca_row_start(row)) ca_src_first = row;
        end
      end else if (idx < FUJ_ACC_RES) begin
        ca_src_first = idx - FUJ_ACC_P0;
      end else if (idx == FUJ_ACC_RES) begin
        ca_src_first = SRC_ERR;
      end else begin
        ca_src_first = SRC_REF;
      end
    end
  endfunction

  function integer ca_src_second;
    input integer idx;
    integer row;
    begin
      if (idx < FUJ_NR) begin
        row = ca_src_first(idx);
        ca_src_second = row + idx - ca_row_start(row);
      end else if (idx < FUJ_ACC_ENERGY) begin
        ca_src_second = SRC_ERR;
      end else begin
        ca_src_second = SRC_REF;
      end
    end
  endfunction

  // CONTROL
  reg ca_active_q;  // between start and done
  reg ca_last_in_q;  // the last sample has been taken
  reg [1:0] ca_fill_q;
  reg ca_run_q;  // issuing the six phases of one sample
  reg [PH_W-1:0] ca_ph_q;
  reg ca_run_last_q;  // the sample being issued is the last one
  reg ca_pair_q;
  wire ca_clear = ca_start | slot_clear;
  wire ca_slot_free = ~ca_run_q | (ca_ph_q == PH_LAST);
  wire ca_take = ca_valid & ca_ready;
  wire ca_take_run = ca_take & (ca_fill_q == FILL_FULL);
  wire ca_short_end = ca_take & ca_last & (ca_fill_q != FILL_FULL);
  wire ca_issue_end = ca_run_q & (ca_ph_q == PH_LAST) & ca_run_last_q;
  reg ca_end_s1;
  reg ca_end_s2;
  reg ca_end_s3;

  assign ca_ready   = ca_active_q & ~ca_last_in_q & ca_slot_free & ~ca_clear;
  assign ca_outcome = FUJ_OUT_UPDATE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_active_q <= 1'b0;
      ca_last_in_q <= 1'b0;
      ca_fill_q <= 2'd0;
      ca_run_q <= 1'b0;
      ca_ph_q <= {PH_W{1'b0}};
      ca_run_last_q <= 1'b0;
      ca_pair_q <= 1'b0;
    end else if (ca_clear) begin
      ca_active_q <= ~slot_clear;
      ca_last_in_q <= 1'b0;
      ca_fill_q <= 2'd0;
      ca_run_q <= 1'b0;
      ca_ph_q <= {PH_W{1'b0}};
      ca_run_last_q <= 1'b0;
      if (ca_start) ca_pair_q <= ca_pair;
    end else begin
      if (ca_end_s3) ca_active_q <= 1'b0;

      if (ca_take) begin
        ca_last_in_q <= ca_last;
        if (ca_fill_q != FILL_FULL) ca_fill_q <= ca_fill_q + 2'd1;
      end

      if (ca_take_run) begin
        ca_run_q <= 1'b1;
        ca_ph_q <= {PH_W{1'b0}};
        ca_run_last_q <= ca_last;
      end else if (ca_run_q) begin
        if (ca_ph_q == PH_LAST) begin
          ca_run_q <= 1'b0;
          ca_ph_q  <= {PH_W{1'b0}};
        end else begin
          ca_ph_q <= ca_ph_q + 3'd1;
        end
      end
    end
  end

  // SAMPLE HISTORY
  // Only samples of the current stream are ever issued, because issue starts
  // with the fourth sample, so the history needs no clear.
  reg [FUJ_NMEM*YW-1:0] ca_hist_q;  // lag d at bits [d*YW +: YW]
  reg [ FUJ_CPLX_W-1:0] ca_err_q;

  always @(posedge clk) begin
    if (ca_take) begin
      ca_hist_q <= {ca_hist_q[(FUJ_NMEM-1)*YW-1:0], ca_phi};
      ca_err_q  <= ca_err;
    end
  end

  wire [NSRC*FUJ_CPLX_W-1:0] ca_src;

  genvar gk;
  genvar gd;
  generate
    for (gk = 0; gk < FUJ_NORD; gk = gk + 1) begin : g_term
      for (gd = 0; gd < FUJ_NMEM; gd = gd + 1) begin : g_lag
        assign ca_src[(gk*FUJ_NMEM+gd)*FUJ_CPLX_W+:FUJ_CPLX_W] =
            ca_hist_q[gd*YW+gk*FUJ_CPLX_W+:FUJ_CPLX_W];
      end
    end
  endgenerate

  assign ca_src[SRC_ERR*FUJ_CPLX_W+:FUJ_CPLX_W] = ca_err_q;
  assign ca_src[SRC_REF*FUJ_CPLX_W+:FUJ_CPLX_W] = ca_pair_q ?
      ca_hist_q[FUJ_CPLX_W+:FUJ_CPLX_W] : ca_hist_q[0+:FUJ_CPLX_W];

  // STAGE TAGS
  reg ca_valid_s1;
  reg ca_valid_s2;
  reg [PH_W-1:0] ca_ph_s1;
  reg [PH_W-1:0] ca_ph_s2;
  reg [NPHASE-1:0] ca_we_s3;  // one-hot phase of the accumulate stage

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_valid_s1 <= 1'b0;
      ca_valid_s2 <= 1'b0;
      ca_ph_s1 <= {PH_W{1'b0}};
      ca_ph_s2 <= {PH_W{1'b0}};
      ca_we_s3 <= {NPHASE{1'b0}};
      ca_end_s1 <= 1'b0;
      ca_end_s2 <= 1'b0;
      ca_end_s3 <= 1'b0;
      ca_done <= 1'b0;
    end else begin
      ca_valid_s1 <= ca_run_q & ~ca_clear;
      ca_valid_s2 <= ca_valid_s1 & ~ca_clear;
      ca_ph_s1 <= ca_ph_q;
      ca_ph_s2 <= ca_ph_s1;
      ca_we_s3 <= (ca_valid_s2 & ~ca_clear) ? ({{(NPHASE - 1) {1'b0}}, 1'b1} << ca_ph_s2) :
          {NPHASE{1'b0}};
      ca_end_s1 <= (ca_issue_end | ca_short_end) & ~ca_clear;
      ca_end_s2 <= ca_end_s1 & ~ca_clear;
      ca_end_s3 <= ca_end_s2 & ~ca_clear;
      ca_done <= ca_end_s3 & ~ca_clear;
    end
  end

  // LANES
  // Accumulator idx sits at bits [idx*AW +: AW]. Indices 92 to 127 read zero.
  wire [NWORD*AW-1:0] ca_acc_flat;

  assign ca_acc_flat[NWORD*AW-1:FUJ_NACC*AW] = {((NWORD - FUJ_NACC) * AW) {1'b0}};

  genvar gl;
  genvar gp;
  genvar gh;
  generate
    for (gl = 0; gl < NLANE; gl = gl + 1) begin : g_lane
      wire [NPHASE*FUJ_CPLX_W-1:0] first_all;
      wire [NPHASE*FUJ_CPLX_W-1:0] second_all;
      reg [FUJ_CPLX_W-1:0] first_s1;
      reg [FUJ_CPLX_W-1:0] second_s1;
      reg [NHALF*HALF_W-1:0] half_s2;
      reg [PROD_W-1:0] re_s3;
      reg [PROD_W-1:0] im_s3;
      reg [AW-1:0] old_s3;

      for (gp = 0; gp < NPHASE; gp = gp + 1) begin : g_src
        localparam integer IDX = gl * NPHASE + gp;
        localparam integer SA = (IDX < FUJ_NACC) ? ca_src_first(IDX) : 0;
        localparam integer SB = (IDX < FUJ_NACC) ? ca_src_second(IDX) : 0;
        assign first_all[gp*FUJ_CPLX_W+:FUJ_CPLX_W]  = ca_src[SA*FUJ_CPLX_W+:FUJ_CPLX_W];
        assign second_all[gp*FUJ_CPLX_W+:FUJ_CPLX_W] = ca_src[SB*FUJ_CPLX_W+:FUJ_CPLX_W];
      end

      // STAGE 1, OPERANDS
      always @(posedge clk) begin
        if (ca_run_q) begin
          case (ca_ph_q)
            3'd0: begin
              first_s1  <= first_all[0*FUJ_CPLX_W+:FUJ_CPLX_W];
              second_s1 <= second_all[0*FUJ_CPLX_W+:FUJ_CPLX_W];
            end
            3'd1: begin
              first_s1  <= first_all[1*FUJ_CPLX_W+:FUJ_CPLX_W];
              second_s1 <= second_all[1*FUJ_CPLX_W+:FUJ_CPLX_W];
            end
            3'd2: begin
              first_s1  <= first_all[2*FUJ_CPLX_W+:FUJ_CPLX_W];
              second_s1 <= second_all[2*FUJ_CPLX_W+:FUJ_CPLX_W];
            end
            3'd3: begin
              first_s1  <= first_all[3*FUJ_CPLX_W+:FUJ_CPLX_W];
              second_s1 <= second_all[3*FUJ_CPLX_W+:FUJ_CPLX_W];
            end
            3'd4: begin
              first_s1  <= first_all[4*FUJ_CPLX_W+:FUJ_CPLX_W];
              second_s1 <= second_all[4*FUJ_CPLX_W+:FUJ_CPLX_W];
            end
            default: begin
              first_s1  <= first_all[5*FUJ_CPLX_W+:FUJ_CPLX_W];
              second_s1 <= second_all[5*FUJ_CPLX_W+:FUJ_CPLX_W];
            end
          endcase
        end
      end

      // STAGE 2, HALF PRODUCTS
      // conj(a) b = (aI bI + aQ bQ) + j (aI bQ - aQ bI), with b split on its
      // byte boundary so that each 16x16 product spans this stage and the next.
      wire signed [FUJ_SW-1:0] a_i = first_s1[FUJ_SW-1:0];
      wire signed [FUJ_SW-1:0] a_q = first_s1[FUJ_CPLX_W-1:FUJ_SW];
      wire signed [BYTE_W-1:0] bi_hi = second_s1[FUJ_SW-1:BYTE_W];
      wire signed [  BYTE_W:0] bi_lo = {1'b0, second_s1[BYTE_W-1:0]};
      wire signed [BYTE_W-1:0] bq_hi = second_s1[FUJ_CPLX_W-1:FUJ_SW+BYTE_W];
      wire signed [  BYTE_W:0] bq_lo = {1'b0, second_s1[FUJ_SW+BYTE_W-1:FUJ_SW]};
      wire signed [HALF_W-1:0] ii_hi = a_i * bi_hi;
      wire signed [HALF_W-1:0] ii_lo = a_i * bi_lo;
      wire signed [HALF_W-1:0] qq_hi = a_q * bq_hi;
      wire signed [HALF_W-1:0] qq_lo = a_q * bq_lo;
      wire signed [HALF_W-1:0] iq_hi = a_i * bq_hi;
      wire signed [HALF_W-1:0] iq_lo = a_i * bq_lo;
      wire signed [HALF_W-1:0] qi_hi = a_q * bi_hi;
      wire signed [HALF_W-1:0] qi_lo = a_q * bi_lo;

      always @(posedge clk) begin
        if (ca_valid_s1) begin
          half_s2 <= {qi_lo, qi_hi, iq_lo, iq_hi, qq_lo, qq_hi, ii_lo, ii_hi};
        end
      end

      // STAGE 3, PRODUCT SUMS AND ACCUMULATOR READ
      // The accumulator of a phase is read one cycle ahead. Its previous write
      // was six cycles earlier, so the early read never misses an update.
      wire [PROD_W-1:0] hi[0:NHALF-1];
      wire [PROD_W-1:0] lo[0:NHALF-1];

      for (gh = 0; gh < NHALF; gh = gh + 1) begin : g_half
        wire [HALF_W-1:0] half = half_s2[gh*HALF_W+:HALF_W];
        assign hi[gh] = {{(PROD_W - HALF_W - BYTE_W) {half[HALF_W-1]}}, half, {BYTE_W{1'b0}}};
        assign lo[gh] = {{(PROD_W - HALF_W) {half[HALF_W-1]}}, half};
      end

      always @(posedge clk) begin
        if (ca_valid_s2) begin
          re_s3 <= hi[0] + lo[1] + hi[2] + lo[3];
          im_s3 <= hi[4] + lo[5] - hi[6] - lo[7];
          case (ca_ph_s2)
            3'd0: old_s3 <= ca_acc_flat[(gl*NPHASE+0)*AW+:AW];
            3'd1: old_s3 <= ca_acc_flat[(gl*NPHASE+1)*AW+:AW];
            3'd2: old_s3 <= ca_acc_flat[(gl*NPHASE+2)*AW+:AW];
            3'd3: old_s3 <= ca_acc_flat[(gl*NPHASE+3)*AW+:AW];
            3'd4: old_s3 <= ca_acc_flat[(gl*NPHASE+4)*AW+:AW];
            default: old_s3 <= ca_acc_flat[(gl*NPHASE+5)*AW+:AW];
          endcase
        end
      end

      // STAGE 4, ACCUMULATE
      wire [FUJ_ACC_W-1:0] sum_re = old_s3[FUJ_ACC_W-1:0] +
          {{(FUJ_ACC_W - PROD_W) {re_s3[PROD_W-1]}}, re_s3};
      // The last lane holds only real sums, so its imaginary path is left to
      // synthesis to remove.
      // verilator lint_off UNUSEDSIGNAL
      wire [FUJ_ACC_W-1:0] sum_im = old_s3[AW-1:FUJ_ACC_W] +
          {{(FUJ_ACC_W - PROD_W) {im_s3[PROD_W-1]}}, im_s3};
      // verilator lint_on UNUSEDSIGNAL

      for (gp = 0; gp < NPHASE; gp = gp + 1) begin : g_acc
        localparam integer IDX = gl * NPHASE + gp;
        if (IDX < FUJ_NACC) begin : g_word
          localparam integer SA = ca_src_first(IDX);
          localparam integer SB = ca_src_second(IDX);
          reg [FUJ_ACC_W-1:0] acc_re_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              acc_re_q <= {FUJ_ACC_W{1'b0}};
            end else if (ca_clear) begin
              acc_re_q <= {FUJ_ACC_W{1'b0}};
            end else if (ca_we_s3[gp]) begin
              acc_re_q <= sum_re;
            end
          end

          // A product of a source with itself is real, so no imaginary part is kept.
          if (SA == SB) begin : g_real
            assign ca_acc_flat[IDX*AW+:AW] = {{FUJ_ACC_W{1'b0}}, acc_re_q};
          end else begin : g_cplx
            reg [FUJ_ACC_W-1:0] acc_im_q;

            always @(posedge clk or negedge rst_n) begin
              if (!rst_n) begin
                acc_im_q <= {FUJ_ACC_W{1'b0}};
              end else if (ca_clear) begin
                acc_im_q <= {FUJ_ACC_W{1'b0}};
              end else if (ca_we_s3[gp]) begin
                acc_im_q <= sum_im;
              end
            end

            assign ca_acc_flat[IDX*AW+:AW] = {acc_im_q, acc_re_q};
          end
        end
      end
    end
  endgenerate

  // READ PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_rd_data <= {AW{1'b0}};
    end else begin
      acc_rd_data <= ca_acc_flat[acc_rd_idx*AW+:AW];
    end
  end

endmodule
