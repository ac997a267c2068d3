// Rollback check: compares res_new E_old with (1 + margin) res_old E_new by 16-bit digits.
module fuj_sched_resid (
    clk,
    rst_n,
    rc_clear_i,
    rc_start_i,
    rc_res_new_i,
    rc_energy_new_i,
    rc_res_old_i,
    rc_energy_old_i,
    rc_margin_i,
    rc_done_o,
    rc_grown_o
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer RES_W = FUJ_RES_W;
  localparam integer DIG_W = 16;
  localparam integer HALF_W = 8;
  localparam integer PART_W = DIG_W + HALF_W;  // 16x8 partial product
  localparam integer PROD_W = 2 * RES_W;  // 96 bits, six digits
  localparam integer COL_W = 36;  // column sum of three products and a carry
  localparam integer DIFF_W = 40;  // signed column sum of the final compare
  localparam integer STEP_W = 5;
  localparam integer COL_IDX_W = 3;

  // step schedule
  localparam [STEP_W-1:0] STEP_FLUSH = 5'd9;  // last column carry of res_new E_old and res_old E_new
  localparam [STEP_W-1:0] STEP_CMP0 = 5'd12;  // first digit of the margin product
  localparam [STEP_W-1:0] STEP_CMP_LAST = 5'd18;
  localparam [STEP_W-1:0] STEP_DONE = 5'd21;

  input wire clk;
  input wire rst_n;
  input wire rc_clear_i;
  input wire rc_start_i;
  input wire [RES_W-1:0] rc_res_new_i;
  input wire [RES_W-1:0] rc_energy_new_i;
  input wire [RES_W-1:0] rc_res_old_i;
  input wire [RES_W-1:0] rc_energy_old_i;
  input wire [FUJ_RB_MARGIN_W-1:0] rc_margin_i;
  output wire rc_done_o;
  output wire rc_grown_o;

  // OPERANDS
  // X = res_new E_old and Y = res_old E_new are formed column by column, then
  // W = Y (2^16 + margin) - X 2^16 digit by digit. The residual grew when W
  // is negative.
  reg [RES_W-1:0] rc_a_q;  // res_new
  reg [RES_W-1:0] rc_b_q;  // E_old
  reg [RES_W-1:0] rc_c_q;  // res_old
  reg [RES_W-1:0] rc_d_q;  // E_new
  reg [DIG_W-1:0] rc_m_q;
  reg rc_busy_q;
  reg [STEP_W-1:0] rc_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_a_q <= {RES_W{1'b0}};
      rc_b_q <= {RES_W{1'b0}};
      rc_c_q <= {RES_W{1'b0}};
      rc_d_q <= {RES_W{1'b0}};
      rc_m_q <= {DIG_W{1'b0}};
      rc_busy_q <= 1'b0;
      rc_step_q <= {STEP_W{1'b0}};
    end else if (rc_clear_i) begin
      rc_busy_q <= 1'b0;
      rc_step_q <= {STEP_W{1'b0}};
    end else if (rc_start_i) begin
      rc_a_q <= rc_res_new_i;
      rc_b_q <= rc_energy_old_i;
      rc_c_q <= rc_res_old_i;
      rc_d_q <= rc_energy_new_i;
      rc_m_q <= rc_margin_i;
      rc_busy_q <= 1'b1;
      rc_step_q <= {STEP_W{1'b0}};
    end else if (rc_busy_q) begin
      rc_busy_q <= rc_step_q != STEP_DONE;
      rc_step_q <= rc_step_q + 1'b1;
    end
  end

  // ISSUE
  reg [1:0] rc_i;
  reg [1:0] rc_j;
  reg rc_col_last;
  reg rc_mul_on;

  always @(*) begin
    rc_i = 2'd0;
    rc_j = 2'd0;
    rc_col_last = 1'b0;
    rc_mul_on = 1'b1;
    case (rc_step_q)
      5'd0: rc_col_last = 1'b1;
      5'd1: rc_j = 2'd1;
      5'd2: begin
        rc_i = 2'd1;
        rc_col_last = 1'b1;
      end
      5'd3: rc_j = 2'd2;
      5'd4: begin
        rc_i = 2'd1;
        rc_j = 2'd1;
      end
      5'd5: begin
        rc_i = 2'd2;
        rc_col_last = 1'b1;
      end
      5'd6: begin
        rc_i = 2'd1;
        rc_j = 2'd2;
      end
      5'd7: begin
        rc_i = 2'd2;
        rc_j = 2'd1;
        rc_col_last = 1'b1;
      end
      5'd8: begin
        rc_i = 2'd2;
        rc_j = 2'd2;
        rc_col_last = 1'b1;
      end
      default: begin
        rc_col_last = 1'b1;
        rc_mul_on   = 1'b0;
      end
    endcase
  end

  wire rc_p1_issue = rc_busy_q & (rc_step_q <= STEP_FLUSH);
  wire rc_p2_issue = rc_busy_q & (rc_step_q >= STEP_CMP0) & (rc_step_q <= STEP_CMP_LAST);
  // operands padded to four digits so that every select stays in range
  wire [4*DIG_W-1:0] rc_a_pad = {{DIG_W{1'b0}}, rc_a_q};
  wire [4*DIG_W-1:0] rc_b_pad = {{DIG_W{1'b0}}, rc_b_q};
  wire [4*DIG_W-1:0] rc_c_pad = {{DIG_W{1'b0}}, rc_c_q};
  wire [4*DIG_W-1:0] rc_d_pad = {{DIG_W{1'b0}}, rc_d_q};
  wire [DIG_W-1:0] rc_a_dig = rc_mul_on ? rc_a_pad[DIG_W*rc_i+:DIG_W] : {DIG_W{1'b0}};
  wire [DIG_W-1:0] rc_b_dig = rc_b_pad[DIG_W*rc_j+:DIG_W];
  wire [DIG_W-1:0] rc_c_dig = rc_mul_on ? rc_c_pad[DIG_W*rc_i+:DIG_W] : {DIG_W{1'b0}};
  wire [DIG_W-1:0] rc_d_dig = rc_d_pad[DIG_W*rc_j+:DIG_W];

  // digit k of the compare pass, with the digits k - 1 of X and Y
  wire [COL_IDX_W-1:0] rc_k = rc_step_q[COL_IDX_W-1:0] - STEP_CMP0[COL_IDX_W-1:0];
  reg [PROD_W-1:0] rc_x_q;
  reg [PROD_W-1:0] rc_y_q;
  wire [PROD_W+2*DIG_W-1:0] rc_y_ext = {{2 * DIG_W{1'b0}}, rc_y_q};
  wire [PROD_W+2*DIG_W-1:0] rc_y_up = {{DIG_W{1'b0}}, rc_y_q, {DIG_W{1'b0}}};
  wire [PROD_W+2*DIG_W-1:0] rc_x_up = {{DIG_W{1'b0}}, rc_x_q, {DIG_W{1'b0}}};
  wire [DIG_W-1:0] rc_y_k = rc_y_ext[DIG_W*rc_k+:DIG_W];
  wire [DIG_W-1:0] rc_y_prev = rc_y_up[DIG_W*rc_k+:DIG_W];
  wire [DIG_W-1:0] rc_x_prev = rc_x_up[DIG_W*rc_k+:DIG_W];

  // MULTIPLY, STAGE 1
  reg rc_p1_s1;
  reg rc_p2_s1;
  reg rc_last_s1;
  reg [PART_W-1:0] rc_x_hi_s1;
  reg [PART_W-1:0] rc_x_lo_s1;
  reg [PART_W-1:0] rc_y_hi_s1;
  reg [PART_W-1:0] rc_y_lo_s1;
  reg [DIG_W-1:0] rc_y_prev_s1;
  reg [DIG_W-1:0] rc_x_prev_s1;

  wire [DIG_W-1:0] rc_x_mul = rc_p2_issue ? rc_y_k : rc_a_dig;
  wire [DIG_W-1:0] rc_x_by = rc_p2_issue ? rc_m_q : rc_b_dig;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_p1_s1 <= 1'b0;
      rc_p2_s1 <= 1'b0;
      rc_last_s1 <= 1'b0;
      rc_x_hi_s1 <= {PART_W{1'b0}};
      rc_x_lo_s1 <= {PART_W{1'b0}};
      rc_y_hi_s1 <= {PART_W{1'b0}};
      rc_y_lo_s1 <= {PART_W{1'b0}};
      rc_y_prev_s1 <= {DIG_W{1'b0}};
      rc_x_prev_s1 <= {DIG_W{1'b0}};
    end else begin
      rc_p1_s1 <= rc_p1_issue & ~rc_clear_i;
      rc_p2_s1 <= rc_p2_issue & ~rc_clear_i;
      rc_last_s1 <= rc_col_last;
      rc_x_hi_s1 <= rc_x_mul * rc_x_by[DIG_W-1:HALF_W];
      rc_x_lo_s1 <= rc_x_mul * rc_x_by[HALF_W-1:0];
      rc_y_hi_s1 <= rc_c_dig * rc_d_dig[DIG_W-1:HALF_W];
      rc_y_lo_s1 <= rc_c_dig * rc_d_dig[HALF_W-1:0];
      rc_y_prev_s1 <= rc_y_prev;
      rc_x_prev_s1 <= rc_x_prev;
    end
  end

  // COLUMN SUMS, STAGE 2
  integer d;
  reg [COL_W-1:0] rc_xacc_q;
  reg [COL_W-1:0] rc_yacc_q;
  reg [COL_IDX_W-1:0] rc_col_q;
  reg signed [DIFF_W-1:0] rc_wacc_q;

  localparam integer COL_PAD = COL_W - PART_W - HALF_W;
  wire [COL_W-1:0] rc_xsum = rc_xacc_q + {{COL_PAD{1'b0}}, rc_x_hi_s1, {HALF_W{1'b0}}} +
      {{(COL_PAD + HALF_W) {1'b0}}, rc_x_lo_s1};
  wire [COL_W-1:0] rc_ysum = rc_yacc_q + {{COL_PAD{1'b0}}, rc_y_hi_s1, {HALF_W{1'b0}}} +
      {{(COL_PAD + HALF_W) {1'b0}}, rc_y_lo_s1};
  wire signed [DIFF_W-1:0] rc_wsum = rc_wacc_q + $signed(
      {{(DIFF_W - PART_W - HALF_W) {1'b0}}, rc_x_hi_s1, {HALF_W{1'b0}}}
  ) + $signed(
      {{(DIFF_W - PART_W) {1'b0}}, rc_x_lo_s1}
  ) + $signed(
      {{(DIFF_W - DIG_W) {1'b0}}, rc_y_prev_s1}
  ) - $signed(
      {{(DIFF_W - DIG_W) {1'b0}}, rc_x_prev_s1}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_xacc_q <= {COL_W{1'b0}};
      rc_yacc_q <= {COL_W{1'b0}};
      rc_col_q <= {COL_IDX_W{1'b0}};
      rc_wacc_q <= {DIFF_W{1'b0}};
      rc_x_q <= {PROD_W{1'b0}};
      rc_y_q <= {PROD_W{1'b0}};
    end else if (rc_start_i || rc_clear_i) begin
      rc_xacc_q <= {COL_W{1'b0}};
      rc_yacc_q <= {COL_W{1'b0}};
      rc_col_q  <= {COL_IDX_W{1'b0}};
      rc_wacc_q <= {DIFF_W{1'b0}};
    end else if (rc_p1_s1) begin
      if (rc_last_s1) begin
        for (d = 0; d < PROD_W / DIG_W; d = d + 1) begin
          if (rc_col_q == d[COL_IDX_W-1:0]) begin
            rc_x_q[DIG_W*d+:DIG_W] <= rc_xsum[DIG_W-1:0];
            rc_y_q[DIG_W*d+:DIG_W] <= rc_ysum[DIG_W-1:0];
          end
        end
        rc_xacc_q <= rc_xsum >> DIG_W;
        rc_yacc_q <= rc_ysum >> DIG_W;
        rc_col_q  <= rc_col_q + 1'b1;
      end else begin
        rc_xacc_q <= rc_xsum;
        rc_yacc_q <= rc_ysum;
      end
    end else if (rc_p2_s1) begin
      rc_wacc_q <= rc_wsum >>> DIG_W;
    end
  end

  assign rc_done_o  = rc_busy_q & (rc_step_q == STEP_DONE);
  assign rc_grown_o = rc_wacc_q[DIFF_W-1];
endmodule
