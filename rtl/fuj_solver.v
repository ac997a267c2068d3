// Block-floating-point solver: regularized complex Cholesky and damped coefficient update.
module fuj_solver (
    clk,
    rst_n,
    slot_clear,
    sv_start,
    sv_chain,
    sv_sb,
    sv_lambda,
    sv_mu,
    sv_norm_bound,
    sv_c_old,
    sv_done,
    sv_outcome,
    acc_rd_idx,
    acc_rd_data,
    coef_wr_valid,
    coef_wr_chain,
    coef_wr_sb,
    coef_wr_idx,
    coef_wr_data
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_solver_defs.vh"
  `include "fuj_solver_rnd.vh"

  localparam integer AW = 2 * FUJ_ACC_W;  // {imag, real} of one accumulator
  localparam integer HW = 6;  // bit position in a 47-bit magnitude
  localparam integer LDW = 33;  // loaded mantissa and rounding bit
  localparam integer MACC_W = 80;
  localparam [HW-1:0] LD_TOP = 6'd46;
  localparam integer NORM_BOUND_W = 36;  // squared-mantissa sums stay below 2^35
  localparam integer BOUND_SH_W = 32 + 2 * (FUJ_SV_NEXP - 1);

  input wire clk;
  input wire rst_n;
  input wire slot_clear;
  input wire sv_start;
  input wire [2:0] sv_chain;
  input wire [1:0] sv_sb;
  input wire [15:0] sv_lambda;  // LSB 2^-20
  input wire [15:0] sv_mu;  // Q1.15
  input wire [31:0] sv_norm_bound;  // LSB 2^-24
  input wire [FUJ_BANK_W-1:0] sv_c_old;  // active bank, mantissas and shift
  output reg sv_done;
  output reg [FUJ_OUT_W-1:0] sv_outcome;
  output wire [FUJ_ACC_IDX_W-1:0] acc_rd_idx;
  input wire [AW-1:0] acc_rd_data;
  output reg coef_wr_valid;
  output reg [2:0] coef_wr_chain;
  output reg [1:0] coef_wr_sb;
  output reg [3:0] coef_wr_idx;
  output reg [FUJ_COEF_W-1:0] coef_wr_data;

  // SEQUENCER
  wire sq_ld_valid;
  wire sq_ld_scan;
  wire [FUJ_SV_IDX_W-1:0] sq_ld_idx;
  wire sq_expo;
  wire sq_iss_valid;
  wire sq_iss_first;
  wire sq_iss_last;
  wire [1:0] sq_iss_a_src;
  wire [FUJ_SV_IDX_W-1:0] sq_iss_a_idx;
  wire sq_iss_a_conj;
  wire sq_iss_neg;
  wire sq_iss_doff;
  wire [2:0] sq_iss_b_src;
  wire [FUJ_SV_IDX_W-1:0] sq_iss_b_idx;
  wire sq_iss_b_conj;
  wire sq_iss_mul;
  wire [FUJ_SV_XW-1:0] sq_iss_eacc;
  wire [FUJ_SV_MODE_W-1:0] sq_iss_mode;
  wire [1:0] sq_iss_class;
  wire [FUJ_SV_IDX_W-1:0] sq_iss_dest;
  wire sq_wr_valid;
  wire [3:0] sq_wr_idx;
  wire sq_epick;
  wire sq_done;
  wire sq_active;
  wire sv_busy;
  wire rs_busy;
  wire sv_accept = sv_start & ~sq_active & ~slot_clear;
  reg [FUJ_EXP_W-1:0] sv_exp_q;

  fuj_solver_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .sq_clear_i     (slot_clear),
      .sq_start_i     (sv_accept),
      .sq_busy_i      (sv_busy),
      .sq_rsq_busy_i  (rs_busy),
      .sq_exp_i       (sv_exp_q),
      .sq_ld_valid_o  (sq_ld_valid),
      .sq_ld_scan_o   (sq_ld_scan),
      .sq_ld_idx_o    (sq_ld_idx),
      .sq_expo_o      (sq_expo),
      .sq_iss_valid_o (sq_iss_valid),
      .sq_iss_first_o (sq_iss_first),
      .sq_iss_last_o  (sq_iss_last),
      .sq_iss_a_src_o (sq_iss_a_src),
      .sq_iss_a_idx_o (sq_iss_a_idx),
      .sq_iss_a_conj_o(sq_iss_a_conj),
      .sq_iss_neg_o   (sq_iss_neg),
      .sq_iss_doff_o  (sq_iss_doff),
      .sq_iss_b_src_o (sq_iss_b_src),
      .sq_iss_b_idx_o (sq_iss_b_idx),
      .sq_iss_b_conj_o(sq_iss_b_conj),
      .sq_iss_mul_o   (sq_iss_mul),
      .sq_iss_eacc_o  (sq_iss_eacc),
      .sq_iss_mode_o  (sq_iss_mode),
      .sq_iss_class_o (sq_iss_class),
      .sq_iss_dest_o  (sq_iss_dest),
      .sq_wr_valid_o  (sq_wr_valid),
      .sq_wr_idx_o    (sq_wr_idx),
      .sq_epick_o     (sq_epick),
      .sq_done_o      (sq_done),
      .sq_active_o    (sq_active)
  );

  assign acc_rd_idx = sq_ld_idx;

  // OWNER
  reg [2:0] sv_chain_q;
  reg [1:0] sv_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_chain_q <= 3'd0;
      sv_sb_q <= 2'd0;
    end else if (sv_accept) begin
      sv_chain_q <= sv_chain;
      sv_sb_q <= sv_sb;
    end
  end

  // SHIFT OF C_NEW
  // The scan pass ANDs the shifts at which each coefficient fits. The masks
  // are thermometer codes, so E is the highest bit still set.
  wire pp_fit_valid;
  wire [FUJ_SV_NEXP-1:0] pp_fit_mask;
  reg [FUJ_SV_NEXP-1:0] sv_fit_q;
  reg [FUJ_EXP_W-1:0] sv_exp_pick;
  reg [NORM_BOUND_W:0] sv_bound_q;
  integer ei;

  always @(*) begin
    sv_exp_pick = {FUJ_EXP_W{1'b0}};
    for (ei = 1; ei < FUJ_SV_NEXP; ei = ei + 1) begin
      if (sv_fit_q[ei]) sv_exp_pick = ei[FUJ_EXP_W-1:0];
    end
  end

  // NORM_BOUND 2^(4 + 2E) against the integer sum of the squared mantissas
  wire [BOUND_SH_W-1:0] sv_bound_sh = {{(BOUND_SH_W - 32) {1'b0}}, sv_norm_bound} << {sv_exp_q, 1'b0};
  wire sv_bound_huge = |sv_bound_sh[BOUND_SH_W-1:NORM_BOUND_W-4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_fit_q   <= {FUJ_SV_NEXP{1'b1}};
      sv_exp_q   <= {FUJ_EXP_W{1'b0}};
      sv_bound_q <= {(NORM_BOUND_W + 1) {1'b0}};
    end else begin
      if (sv_accept) sv_fit_q <= {FUJ_SV_NEXP{1'b1}};
      else if (pp_fit_valid) sv_fit_q <= sv_fit_q & pp_fit_mask;
      if (sv_accept) sv_exp_q <= {FUJ_EXP_W{1'b0}};
      else if (sq_epick) sv_exp_q <= sv_exp_pick;
      sv_bound_q <= sv_bound_huge ? {(NORM_BOUND_W + 1) {1'b1}} :
          {1'b0, sv_bound_sh[NORM_BOUND_W-5:0], 4'd0};
    end
  end

  // LOAD, SCAN PASS
  // The first pass finds the highest significant bit of R and of p, the
  // second shifts every entry so that this bit lands on bit 30.
  reg ld_valid_q1;
  reg ld_scan_q1;
  reg [FUJ_SV_IDX_W-1:0] ld_idx_q1;
  reg [FUJ_ACC_W-2:0] ld_or_r_q;
  reg [FUJ_ACC_W-2:0] ld_or_p_q;
  wire [FUJ_ACC_W-1:0] ld_re = acc_rd_data[FUJ_ACC_W-1:0];
  wire [FUJ_ACC_W-1:0] ld_im = acc_rd_data[AW-1:FUJ_ACC_W];
  wire [FUJ_ACC_W-2:0] ld_mag = (ld_re[FUJ_ACC_W-2:0] ^ {(FUJ_ACC_W - 1) {ld_re[FUJ_ACC_W-1]}}) |
                                (ld_im[FUJ_ACC_W-2:0] ^ {(FUJ_ACC_W - 1) {ld_im[FUJ_ACC_W-1]}});
  wire ld_is_r = ld_idx_q1 < FUJ_ACC_P0[FUJ_SV_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_q1 <= 1'b0;
      ld_scan_q1  <= 1'b0;
      ld_idx_q1   <= {FUJ_SV_IDX_W{1'b0}};
      ld_or_r_q   <= {(FUJ_ACC_W - 1) {1'b0}};
      ld_or_p_q   <= {(FUJ_ACC_W - 1) {1'b0}};
    end else begin
      ld_valid_q1 <= sq_ld_valid & ~slot_clear;
      ld_scan_q1  <= sq_ld_scan;
      ld_idx_q1   <= sq_ld_idx;
      if (sv_accept) begin
        ld_or_r_q <= {(FUJ_ACC_W - 1) {1'b0}};
        ld_or_p_q <= {(FUJ_ACC_W - 1) {1'b0}};
      end else if (ld_valid_q1 && ld_scan_q1) begin
        if (ld_is_r) ld_or_r_q <= ld_or_r_q | ld_mag;
        else ld_or_p_q <= ld_or_p_q | ld_mag;
      end
    end
  end

  // EXPONENTS
  wire [HW-1:0] ld_h_r;
  wire [HW-1:0] ld_h_p;
  wire ld_zero_r;
  wire ld_zero_p;

  fuj_solver_lzd #(
      .W (FUJ_ACC_W - 1),
      .PW(HW)
  ) u_lzd_r (
      .lz_in_i  (ld_or_r_q),
      .lz_pos_o (ld_h_r),
      .lz_zero_o(ld_zero_r)
  );

  fuj_solver_lzd #(
      .W (FUJ_ACC_W - 1),
      .PW(HW)
  ) u_lzd_p (
      .lz_in_i  (ld_or_p_q),
      .lz_pos_o (ld_h_p),
      .lz_zero_o(ld_zero_p)
  );

  reg [HW-1:0] sv_h_r_q;
  reg [HW-1:0] sv_h_p_q;
  reg signed [FUJ_SV_XW-1:0] sv_doff_q;
  wire sv_in_bad = ld_zero_r || (ld_h_r > FUJ_SV_H_IN_MAX) ||
                   (!ld_zero_p && ld_h_p > FUJ_SV_H_IN_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_h_r_q  <= {HW{1'b0}};
      sv_h_p_q  <= {HW{1'b0}};
      sv_doff_q <= {FUJ_SV_XW{1'b0}};
    end else if (sq_expo) begin
      sv_h_r_q <= ld_h_r;
      sv_h_p_q <= ld_h_p;
      sv_doff_q <= $signed(
          {{FUJ_SV_XW - HW{1'b0}}, ld_h_p}
      ) - $signed(
          {{FUJ_SV_XW - HW{1'b0}}, ld_h_r}
      );
    end
  end

  // LOAD, STORE PASS
  wire [HW-1:0] ld_h = ld_is_r ? sv_h_r_q : sv_h_p_q;
  wire [HW-1:0] ld_lsh = LD_TOP - ld_h;
  // The bits below the rounding bit are dropped after the shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [FUJ_ACC_W-1:0] ld_re_sh = ld_re << ld_lsh;
  wire [FUJ_ACC_W-1:0] ld_im_sh = ld_im << ld_lsh;
  // verilator lint_on UNUSEDSIGNAL
  reg ld_valid_q2;
  reg [FUJ_SV_IDX_W-1:0] ld_idx_q2;
  reg [LDW-1:0] ld_re_q2;
  reg [LDW-1:0] ld_im_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_q2 <= 1'b0;
      ld_idx_q2   <= {FUJ_SV_IDX_W{1'b0}};
    end else begin
      ld_valid_q2 <= ld_valid_q1 & ~ld_scan_q1 & ~slot_clear;
      ld_idx_q2   <= ld_idx_q1;
    end
  end

  always @(posedge clk) begin
    ld_re_q2 <= ld_re_sh[FUJ_ACC_W-1:FUJ_ACC_W-LDW];
    ld_im_q2 <= ld_im_sh[FUJ_ACC_W-1:FUJ_ACC_W-LDW];
  end

  // STORE
  wire pp_st_we;
  wire [FUJ_SV_IDX_W-1:0] pp_st_idx;
  wire [FUJ_SV_ST_W-1:0] pp_st_data;
  wire st_we = ld_valid_q2 | pp_st_we;
  wire [FUJ_SV_IDX_W-1:0] st_widx = ld_valid_q2 ? ld_idx_q2 : pp_st_idx;
  wire [FUJ_SV_ST_W-1:0] st_wdata = ld_valid_q2 ? {{FUJ_SV_EW{1'b0}}, fuj_sv_rnd_mant(
      ld_im_q2
  ), fuj_sv_rnd_mant(
      ld_re_q2
  )} : pp_st_data;
  wire [FUJ_SV_ST_W-1:0] st_rdata_a;
  wire [FUJ_SV_ST_W-1:0] st_rdata_b;

  fuj_solver_store #(
      .DEPTH(FUJ_SV_DEPTH),
      .AW   (FUJ_SV_IDX_W),
      .DW   (FUJ_SV_ST_W)
  ) u_store (
      .clk         (clk),
      .st_we_i     (st_we),
      .st_widx_i   (st_widx),
      .st_wdata_i  (st_wdata),
      .st_ridx_a_i (sq_iss_a_idx),
      .st_rdata_a_o(st_rdata_a),
      .st_ridx_b_i (sq_iss_b_idx),
      .st_rdata_b_o(st_rdata_b)
  );

  // ROOTS AND NEW COEFFICIENTS
  wire pp_piv_valid;
  wire [30:0] pp_piv_m;
  wire [FUJ_SV_EW-1:0] pp_piv_e;
  wire [3:0] pp_piv_idx;
  wire rs_valid;
  wire [3:0] rs_idx;
  wire [FUJ_SV_MW-1:0] rs_m;
  wire [FUJ_SV_EW-1:0] rs_e;
  wire pp_cn_we;
  wire [3:0] pp_cn_idx;
  wire [FUJ_COEF_W-1:0] pp_cn_data;
  wire [FUJ_SV_EW+FUJ_SV_MW-1:0] sv_rsq[0:15];
  wire [FUJ_COEF_W-1:0] sv_cnew[0:15];
  wire [FUJ_COEF_W-1:0] sv_cold[0:15];

  fuj_rsqrt u_rsqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .rs_clear_i(slot_clear),
      .rs_valid_i(pp_piv_valid),
      .rs_m_i    (pp_piv_m),
      .rs_e_i    (pp_piv_e),
      .rs_idx_i  (pp_piv_idx),
      .rs_busy_o (rs_busy),
      .rs_valid_o(rs_valid),
      .rs_idx_o  (rs_idx),
      .rs_m_o    (rs_m),
      .rs_e_o    (rs_e)
  );

  genvar gn;
  generate
    for (gn = 0; gn < 16; gn = gn + 1) begin : g_vec
      if (gn < FUJ_SV_N) begin : g_used
        reg [FUJ_SV_EW+FUJ_SV_MW-1:0] rsq_q;
        reg [FUJ_COEF_W-1:0] cnew_q;

        always @(posedge clk) begin
          if (rs_valid && rs_idx == gn) rsq_q <= {rs_e, rs_m};
          if (pp_cn_we && pp_cn_idx == gn) cnew_q <= pp_cn_data;
        end

        assign sv_rsq[gn]  = rsq_q;
        assign sv_cnew[gn] = cnew_q;
        assign sv_cold[gn] = sv_c_old[gn*FUJ_COEF_W+:FUJ_COEF_W];
      end else begin : g_none
        assign sv_rsq[gn]  = {(FUJ_SV_EW + FUJ_SV_MW) {1'b0}};
        assign sv_cnew[gn] = {FUJ_COEF_W{1'b0}};
        assign sv_cold[gn] = {FUJ_COEF_W{1'b0}};
      end
    end
  endgenerate

  // OPERAND STAGE
  reg [FUJ_SV_MW-1:0] op_a_re;
  reg [FUJ_SV_MW-1:0] op_a_im;
  reg signed [FUJ_SV_XW-1:0] op_a_e;
  reg [FUJ_SV_MW-1:0] op_b_re;
  reg [FUJ_SV_MW-1:0] op_b_im;
  reg signed [FUJ_SV_XW-1:0] op_b_e;
  wire [FUJ_COEF_W-1:0] op_cold = sv_cold[sq_iss_a_idx[3:0]];
  wire [FUJ_EXP_W-1:0] op_cold_exp = sv_c_old[FUJ_BANK_EXP+:FUJ_EXP_W];
  wire [FUJ_COEF_W-1:0] op_cnew_a = sv_cnew[sq_iss_a_idx[3:0]];
  wire [FUJ_COEF_W-1:0] op_cnew_b = sv_cnew[sq_iss_b_idx[3:0]];
  wire [FUJ_SV_EW+FUJ_SV_MW-1:0] op_rsq = sv_rsq[sq_iss_b_idx[3:0]];

  always @(*) begin
    case (sq_iss_a_src)
      FUJ_SV_A_COLD: begin
        op_a_re = {{16{op_cold[15]}}, op_cold[15:0]};
        op_a_im = {{16{op_cold[31]}}, op_cold[31:16]};
        op_a_e  = FUJ_SV_E_COEF - {{(FUJ_SV_XW - FUJ_EXP_W) {1'b0}}, op_cold_exp};
      end
      FUJ_SV_A_CNEW: begin
        op_a_re = {{16{op_cnew_a[15]}}, op_cnew_a[15:0]};
        op_a_im = {{16{op_cnew_a[31]}}, op_cnew_a[31:16]};
        op_a_e  = FUJ_SV_E_COEF;
      end
      FUJ_SV_A_LAMBDA: begin
        op_a_re = {16'd0, sv_lambda};
        op_a_im = {FUJ_SV_MW{1'b0}};
        op_a_e  = FUJ_SV_E_LAMBDA;
      end
      default: begin
        op_a_re = st_rdata_a[FUJ_SV_MW-1:0];
        op_a_im = st_rdata_a[2*FUJ_SV_MW-1:FUJ_SV_MW];
        op_a_e  = {st_rdata_a[FUJ_SV_ST_W-1], st_rdata_a[FUJ_SV_ST_W-1:2*FUJ_SV_MW]};
      end
    endcase
    case (sq_iss_b_src)
      FUJ_SV_B_RSQ: begin
        op_b_re = op_rsq[FUJ_SV_MW-1:0];
        op_b_im = {FUJ_SV_MW{1'b0}};
        op_b_e  = {op_rsq[FUJ_SV_EW+FUJ_SV_MW-1], op_rsq[FUJ_SV_EW+FUJ_SV_MW-1:FUJ_SV_MW]};
      end
      FUJ_SV_B_ONE: begin
        op_b_re = FUJ_SV_M_ONE;
        op_b_im = {FUJ_SV_MW{1'b0}};
        op_b_e  = FUJ_SV_E_ONE;
      end
      FUJ_SV_B_MU: begin
        op_b_re = {16'd0, sv_mu};
        op_b_im = {FUJ_SV_MW{1'b0}};
        op_b_e  = FUJ_SV_E_MU;
      end
      FUJ_SV_B_K12: begin
        op_b_re = FUJ_SV_M_K12;
        op_b_im = {FUJ_SV_MW{1'b0}};
        op_b_e  = FUJ_SV_E_K12;
      end
      FUJ_SV_B_CNEW: begin
        op_b_re = {{16{op_cnew_b[15]}}, op_cnew_b[15:0]};
        op_b_im = {{16{op_cnew_b[31]}}, op_cnew_b[31:16]};
        op_b_e  = FUJ_SV_E_COEF;
      end
      default: begin
        op_b_re = st_rdata_b[FUJ_SV_MW-1:0];
        op_b_im = st_rdata_b[2*FUJ_SV_MW-1:FUJ_SV_MW];
        op_b_e  = {st_rdata_b[FUJ_SV_ST_W-1], st_rdata_b[FUJ_SV_ST_W-1:2*FUJ_SV_MW]};
      end
    endcase
  end

  // Conjugation and negation become signs of the four real products.
  wire [3:0] op_neg = {
    sq_iss_a_conj ^ sq_iss_neg,
    sq_iss_b_conj ^ sq_iss_neg,
    ~(sq_iss_a_conj ^ sq_iss_b_conj ^ sq_iss_neg),
    sq_iss_neg
  };
  wire signed [FUJ_SV_XW-1:0] op_esum = op_a_e + op_b_e + (sq_iss_doff ? sv_doff_q : {FUJ_SV_XW{1'b0}});
  wire signed [FUJ_SV_XW-1:0] op_eacc = $signed(sq_iss_eacc);
  wire signed [FUJ_SV_XW-1:0] op_shift = sq_iss_mul ? {FUJ_SV_XW{1'b0}} : op_esum - op_eacc;
  wire signed [FUJ_SV_XW-1:0] op_etag = sq_iss_mul ? op_esum : op_eacc;

  reg x1_valid_q;
  reg x1_first_q;
  reg x1_last_q;
  reg [FUJ_SV_TAG_W-1:0] x1_tag_q;
  reg [2*FUJ_SV_MW-1:0] x1_a_q;
  reg [2*FUJ_SV_MW-1:0] x1_b_q;
  reg [3:0] x1_neg_q;
  reg [FUJ_SV_XW-1:0] x1_shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
      x1_first_q <= 1'b0;
      x1_last_q  <= 1'b0;
      x1_tag_q   <= {FUJ_SV_TAG_W{1'b0}};
    end else begin
      x1_valid_q <= sq_iss_valid & ~slot_clear;
      x1_first_q <= sq_iss_first;
      x1_last_q  <= sq_iss_last;
      x1_tag_q   <= {sq_iss_mode, sq_iss_class, sq_iss_dest, op_etag};
    end
  end

  always @(posedge clk) begin
    x1_a_q <= {op_a_im, op_a_re};
    x1_b_q <= {op_b_im, op_b_re};
    x1_neg_q <= op_neg;
    x1_shift_q <= op_shift;
  end

  // MULTIPLY-ACCUMULATE
  wire mac_valid;
  wire [FUJ_SV_TAG_W-1:0] mac_tag;
  wire [2*MACC_W-1:0] mac_acc;
  wire mac_busy;

  fuj_solver_mac #(
      .TAG_W(FUJ_SV_TAG_W)
  ) u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .mac_clear_i(slot_clear),
      .mac_valid_i(x1_valid_q),
      .mac_first_i(x1_first_q),
      .mac_last_i (x1_last_q),
      .mac_tag_i  (x1_tag_q),
      .mac_a_i    (x1_a_q),
      .mac_b_i    (x1_b_q),
      .mac_neg_i  (x1_neg_q),
      .mac_shift_i(x1_shift_q),
      .mac_valid_o(mac_valid),
      .mac_tag_o  (mac_tag),
      .mac_acc_o  (mac_acc),
      .mac_busy_o (mac_busy)
  );

  // RESULTS
  wire pp_fail;
  wire pp_norm_over;
  wire pp_busy;

  fuj_solver_post u_post (
      .clk           (clk),
      .rst_n         (rst_n),
      .pp_clear_i    (slot_clear),
      .pp_valid_i    (mac_valid),
      .pp_tag_i      (mac_tag),
      .pp_acc_i      (mac_acc),
      .pp_doff_i     (sv_doff_q),
      .pp_bound_i    (sv_bound_q),
      .pp_st_we_o    (pp_st_we),
      .pp_st_idx_o   (pp_st_idx),
      .pp_st_data_o  (pp_st_data),
      .pp_cn_we_o    (pp_cn_we),
      .pp_cn_idx_o   (pp_cn_idx),
      .pp_cn_data_o  (pp_cn_data),
      .pp_fit_valid_o(pp_fit_valid),
      .pp_fit_mask_o (pp_fit_mask),
      .pp_piv_valid_o(pp_piv_valid),
      .pp_piv_m_o    (pp_piv_m),
      .pp_piv_e_o    (pp_piv_e),
      .pp_piv_idx_o  (pp_piv_idx),
      .pp_fail_o     (pp_fail),
      .pp_norm_over_o(pp_norm_over),
      .pp_busy_o     (pp_busy)
  );

  assign sv_busy = sq_iss_valid | x1_valid_q | mac_busy | pp_busy |
                   sq_ld_valid | ld_valid_q1 | ld_valid_q2;

  // OUTCOME
  reg  sv_fail_q;
  reg  sv_norm_over_q;
  wire sv_ok = ~sv_fail_q & ~sv_norm_over_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_fail_q <= 1'b0;
      sv_norm_over_q <= 1'b0;
    end else if (sv_accept) begin
      sv_fail_q <= 1'b0;
      sv_norm_over_q <= 1'b0;
    end else begin
      // A set that does not fit 16 bits even at E = 0 is refused, so a
      // saturated set is never written.
      if (pp_fail || (sq_expo && sv_in_bad) || (sq_epick && !sv_fit_q[0])) sv_fail_q <= 1'b1;
      if (pp_norm_over) sv_norm_over_q <= 1'b1;
    end
  end

  // COEFFICIENT WRITE AND DONE
  // Word 12 of the bank carries the shift.
  wire [FUJ_COEF_W-1:0] sv_wr_word = (sq_wr_idx == FUJ_NCOEF[3:0]) ?
      {{(FUJ_COEF_W - FUJ_EXP_W) {1'b0}}, sv_exp_q} : sv_cnew[sq_wr_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_wr_valid <= 1'b0;
      coef_wr_chain <= 3'd0;
      coef_wr_sb <= 2'd0;
      coef_wr_idx <= 4'd0;
      coef_wr_data <= {FUJ_COEF_W{1'b0}};
      sv_done <= 1'b0;
      sv_outcome <= FUJ_OUT_UPDATE;
    end else begin
      coef_wr_valid <= sq_wr_valid & sv_ok & ~slot_clear;
      coef_wr_chain <= sv_chain_q;
      coef_wr_sb <= sv_sb_q;
      coef_wr_idx <= sq_wr_idx;
      coef_wr_data <= sv_wr_word;
      sv_done <= sq_done & ~slot_clear;
      if (sq_done) begin
        sv_outcome <= sv_fail_q ? FUJ_OUT_SOLVE_FAIL :
                      sv_norm_over_q ? FUJ_OUT_NORM_FAIL : FUJ_OUT_UPDATE;
      end
    end
  end

endmodule
