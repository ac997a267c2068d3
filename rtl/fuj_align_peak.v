// Peak tracking, quality test and eighth-sample estimate of the alignment search.
module fuj_align_peak (
    clk,
    rst_n,
    pk_clear_i,
    pk_valid_i,
    pk_pw_i,
    pk_eo_i,
    pk_lag_i,
    pk_ea_i,
    pk_q_i,
    pk_mul_load_o,
    pk_mul_x_o,
    pk_mul_y_o,
    pk_mul_ready_i,
    pk_prod_valid_i,
    pk_prod_i,
    pk_done_o,
    pk_quality_o,
    pk_lag_o,
    pk_k_o
);

  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer PW_W = 84;
  localparam integer HALF_PW = PW_W / 2;
  localparam integer E_W = 42;
  localparam integer LAG_W = 7;
  localparam integer ALU_W = 90;
  localparam integer ALU_HALF = ALU_W / 2;
  localparam integer A_W = PW_W + 1;
  localparam integer CNT_W = 7;
  localparam [CNT_W-1:0] NLAGS = 7'd65;
  localparam signed [LAG_W-1:0] LAG_MIN = -7'sd32;
  localparam signed [LAG_W-1:0] LAG_MAX = 7'sd32;

  // sequencer states
  localparam [2:0] PK_IDLE = 3'd0;
  localparam [2:0] PK_TRACK = 3'd1;
  localparam [2:0] PK_REQ = 3'd2;  // energy product asked for
  localparam [2:0] PK_WAIT = 3'd3;
  localparam [2:0] PK_OPS = 3'd4;

  // wide operations, three cycles each
  localparam [3:0] OP_QUAL = 4'd0;  // Pw(l*) - ceil(Ea Eo / 2^q)
  localparam [3:0] OP_D1 = 4'd1;  // Pw(l*) - Pw(l*-1)
  localparam [3:0] OP_D2 = 4'd2;  // Pw(l*) - Pw(l*+1)
  localparam [3:0] OP_A = 4'd3;  // A = D1 + D2
  localparam [3:0] OP_B = 4'd4;  // sign of B = D1 - D2
  localparam [3:0] OP_BABS = 4'd5;  // abs(B)
  localparam [3:0] OP_N = 4'd6;  // 8 abs(B) + A
  localparam [3:0] OP_R2 = 4'd7;  // restoring steps against 8A, 4A and 2A
  localparam [3:0] OP_R1 = 4'd8;
  localparam [3:0] OP_R0 = 4'd9;

  input wire clk;
  input wire rst_n;
  input wire pk_clear_i;
  input wire pk_valid_i;
  input wire [PW_W-1:0] pk_pw_i;
  input wire [E_W-1:0] pk_eo_i;
  input wire [LAG_W-1:0] pk_lag_i;
  input wire [E_W-1:0] pk_ea_i;
  input wire [FUJ_ALIGN_Q_W-1:0] pk_q_i;
  output wire pk_mul_load_o;
  output wire [E_W-1:0] pk_mul_x_o;
  output wire [E_W-1:0] pk_mul_y_o;
  input wire pk_mul_ready_i;
  input wire pk_prod_valid_i;
  input wire [PW_W-1:0] pk_prod_i;
  output reg pk_done_o;
  output reg pk_quality_o;
  output wire [LAG_W-1:0] pk_lag_o;
  output wire [3:0] pk_k_o;

  // SEQUENCER
  reg [2:0] pk_state_q;
  reg [CNT_W-1:0] pk_count_q;  // lag results taken
  reg [3:0] pk_op_q;
  reg [1:0] pk_ph_q;
  wire pk_op_end = (pk_state_q == PK_OPS) & (pk_ph_q == 2'd2);
  reg pk_in_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_state_q <= PK_IDLE;
      pk_op_q <= OP_QUAL;
      pk_ph_q <= 2'd0;
      pk_done_o <= 1'b0;
    end else if (pk_clear_i) begin
      pk_state_q <= PK_TRACK;
      pk_op_q <= OP_QUAL;
      pk_ph_q <= 2'd0;
      pk_done_o <= 1'b0;
    end else begin
      pk_done_o <= 1'b0;
      case (pk_state_q)
        PK_TRACK: begin
          if ((pk_count_q == NLAGS) && !pk_in_valid_q) pk_state_q <= PK_REQ;
        end
        PK_REQ: begin
          if (pk_mul_ready_i) pk_state_q <= PK_WAIT;
        end
        PK_WAIT: begin
          if (pk_prod_valid_i) pk_state_q <= PK_OPS;
        end
        PK_OPS: begin
          if (pk_ph_q == 2'd2) begin
            pk_ph_q <= 2'd0;
            pk_op_q <= pk_op_q + 4'd1;
            if (pk_op_q == OP_R0) begin
              pk_state_q <= PK_IDLE;
              pk_done_o  <= 1'b1;
            end
          end else begin
            pk_ph_q <= pk_ph_q + 2'd1;
          end
        end
        default: pk_state_q <= PK_IDLE;
      endcase
    end
  end

  // PEAK TRACKING
  // Lags arrive in increasing order at most every nine cycles, so the halves
  // of the comparison are formed in the cycle before the update.
  reg [PW_W-1:0] pk_in_pw_q;
  reg [E_W-1:0] pk_in_eo_q;
  reg [LAG_W-1:0] pk_in_lag_q;
  reg pk_gt_hi_q;
  reg pk_eq_hi_q;
  reg pk_gt_lo_q;
  reg pk_have_q;  // a peak has been seen
  reg pk_right_pend_q;  // the next lag is the right neighbour of the peak
  reg [PW_W-1:0] pk_best_q;
  reg [PW_W-1:0] pk_left_q;
  reg [PW_W-1:0] pk_right_q;
  reg [PW_W-1:0] pk_prev_q;
  reg [E_W-1:0] pk_eo_q;
  reg [LAG_W-1:0] pk_lag_q;
  wire pk_greater = pk_gt_hi_q | (pk_eq_hi_q & pk_gt_lo_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_in_valid_q <= 1'b0;
      pk_count_q <= {CNT_W{1'b0}};
      pk_have_q <= 1'b0;
      pk_right_pend_q <= 1'b0;
    end else if (pk_clear_i) begin
      pk_in_valid_q <= 1'b0;
      pk_count_q <= {CNT_W{1'b0}};
      pk_have_q <= 1'b0;
      pk_right_pend_q <= 1'b0;
    end else begin
      pk_in_valid_q <= pk_valid_i & (pk_state_q == PK_TRACK);
      if (pk_in_valid_q) begin
        pk_count_q <= pk_count_q + 1'b1;
        pk_right_pend_q <= ~pk_have_q | pk_greater;
        pk_have_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pk_valid_i) begin
      pk_in_pw_q  <= pk_pw_i;
      pk_in_eo_q  <= pk_eo_i;
      pk_in_lag_q <= pk_lag_i;
      pk_gt_hi_q  <= pk_pw_i[PW_W-1:HALF_PW] > pk_best_q[PW_W-1:HALF_PW];
      pk_eq_hi_q  <= pk_pw_i[PW_W-1:HALF_PW] == pk_best_q[PW_W-1:HALF_PW];
      pk_gt_lo_q  <= pk_pw_i[HALF_PW-1:0] > pk_best_q[HALF_PW-1:0];
    end

    if (pk_in_valid_q) begin
      pk_prev_q <= pk_in_pw_q;
      if (pk_right_pend_q) pk_right_q <= pk_in_pw_q;
      if (!pk_have_q || pk_greater) begin
        pk_best_q <= pk_in_pw_q;
        pk_left_q <= pk_prev_q;
        pk_eo_q   <= pk_in_eo_q;
        pk_lag_q  <= pk_in_lag_q;
      end
    end
  end

  assign pk_lag_o = pk_lag_q;

  // ENERGY PRODUCT
  assign pk_mul_load_o = pk_state_q == PK_REQ;
  assign pk_mul_x_o = pk_ea_i;
  assign pk_mul_y_o = pk_eo_q;

  // Pw 2^q >= P is tested as Pw >= floor(P / 2^q) + sticky, which keeps the
  // operands within the ALU width for every q.
  reg [PW_W-1:0] pk_shifted_q;
  reg pk_sticky_q;
  wire [PW_W-1:0] pk_low_mask = ~({PW_W{1'b1}} << pk_q_i);

  always @(posedge clk) begin
    if (pk_prod_valid_i && (pk_state_q == PK_WAIT)) begin
      pk_shifted_q <= pk_prod_i >> pk_q_i;
      pk_sticky_q  <= |(pk_prod_i & pk_low_mask);
    end
  end

  // WIDE ALU
  // Operands are registered in phase 0, the lower half is added in phase 1
  // and the upper half with its carry in phase 2.
  reg [PW_W-1:0] pk_d1_q;
  reg [PW_W-1:0] pk_d2_q;
  reg [A_W-1:0] pk_a_q;
  reg [ALU_W-1:0] pk_n_q;
  reg pk_neg_q;
  reg pk_a_zero_q;
  reg [2:0] pk_count_k_q;
  reg [ALU_W-1:0] pk_x_q;
  reg [ALU_W-1:0] pk_y_q;
  reg pk_cin_q;
  reg [ALU_HALF-1:0] pk_lo_q;
  reg pk_carry_q;

  localparam integer EXT_W = ALU_W - PW_W;
  wire [ALU_W-1:0] best_ext = {{EXT_W{1'b0}}, pk_best_q};
  wire [ALU_W-1:0] shifted_ext = {{EXT_W{1'b0}}, pk_shifted_q};
  wire [ALU_W-1:0] left_ext = {{EXT_W{1'b0}}, pk_left_q};
  wire [ALU_W-1:0] right_ext = {{EXT_W{1'b0}}, pk_right_q};
  wire [ALU_W-1:0] d1_ext = {{EXT_W{1'b0}}, pk_d1_q};
  wire [ALU_W-1:0] d2_ext = {{EXT_W{1'b0}}, pk_d2_q};
  wire [ALU_W-1:0] a_ext = {{(ALU_W - A_W) {1'b0}}, pk_a_q};
  reg [ALU_W-1:0] pk_x_sel;
  reg [ALU_W-1:0] pk_y_sel;
  reg pk_sub_sel;
  reg pk_cin_sel;

  always @(*) begin
    pk_x_sel   = pk_n_q;
    pk_y_sel   = a_ext << 1;
    pk_sub_sel = 1'b1;
    pk_cin_sel = 1'b1;
    case (pk_op_q)
      OP_QUAL: begin
        pk_x_sel   = best_ext;
        pk_y_sel   = shifted_ext;
        pk_cin_sel = ~pk_sticky_q;
      end
      OP_D1: begin
        pk_x_sel = best_ext;
        pk_y_sel = left_ext;
      end
      OP_D2: begin
        pk_x_sel = best_ext;
        pk_y_sel = right_ext;
      end
      OP_A: begin
        pk_x_sel   = d1_ext;
        pk_y_sel   = d2_ext;
        pk_sub_sel = 1'b0;
        pk_cin_sel = 1'b0;
      end
      OP_B: begin
        pk_x_sel = d1_ext;
        pk_y_sel = d2_ext;
      end
      OP_BABS: begin
        pk_x_sel = pk_neg_q ? d2_ext : d1_ext;
        pk_y_sel = pk_neg_q ? d1_ext : d2_ext;
      end
      OP_N: begin
        pk_x_sel   = pk_n_q << 3;
        pk_y_sel   = a_ext;
        pk_sub_sel = 1'b0;
        pk_cin_sel = 1'b0;
      end
      OP_R2:   pk_y_sel = a_ext << 3;
      OP_R1:   pk_y_sel = a_ext << 2;
      default: pk_y_sel = a_ext << 1;
    endcase
  end

  wire [ALU_HALF:0] pk_lo_sum = {1'b0, pk_x_q[ALU_HALF-1:0]} + {1'b0, pk_y_q[ALU_HALF-1:0]} +
      {{ALU_HALF{1'b0}}, pk_cin_q};
  wire [ALU_HALF-1:0] pk_hi_sum = pk_x_q[ALU_W-1:ALU_HALF] + pk_y_q[ALU_W-1:ALU_HALF] +
      {{(ALU_HALF - 1) {1'b0}}, pk_carry_q};
  wire [ALU_W-1:0] pk_res = {pk_hi_sum, pk_lo_q};
  wire pk_res_neg = pk_res[ALU_W-1];

  always @(posedge clk) begin
    if (pk_state_q == PK_OPS) begin
      case (pk_ph_q)
        2'd0: begin
          pk_x_q   <= pk_x_sel;
          pk_y_q   <= pk_sub_sel ? ~pk_y_sel : pk_y_sel;
          pk_cin_q <= pk_cin_sel;
        end
        2'd1: begin
          pk_lo_q <= pk_lo_sum[ALU_HALF-1:0];
          pk_carry_q <= pk_lo_sum[ALU_HALF];
        end
        default: begin
          case (pk_op_q)
            OP_D1: pk_d1_q <= pk_res[PW_W-1:0];
            OP_D2: pk_d2_q <= pk_res[PW_W-1:0];
            OP_A: begin
              pk_a_q <= pk_res[A_W-1:0];
              pk_a_zero_q <= pk_res[A_W-1:0] == {A_W{1'b0}};
            end
            OP_B: pk_neg_q <= pk_res_neg;
            OP_BABS, OP_N: pk_n_q <= pk_res;
            OP_R2, OP_R1, OP_R0: begin
              if (!pk_res_neg) pk_n_q <= pk_res;
              pk_count_k_q <= {pk_count_k_q[1:0], ~pk_res_neg};
            end
            default: ;
          endcase
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_quality_o <= 1'b0;
    end else if (pk_clear_i) begin
      pk_quality_o <= 1'b0;
    end else if (pk_op_end && (pk_op_q == OP_QUAL)) begin
      pk_quality_o <= ~pk_res_neg & (|pk_best_q);  // no correlation never passes
    end
  end

  // EIGHTHS
  // k is 4 B / A rounded half away from zero, the quotient of 8 abs(B) + A
  // by 2A, with the sign of B. It is formed in every build, because a build
  // without the Farrow stage still rounds the delay to the nearest sample.
  wire pk_edge = (pk_lag_q == LAG_MIN) | (pk_lag_q == LAG_MAX);
  wire [3:0] pk_k_mag = {1'b0, pk_count_k_q};
  wire [3:0] pk_k_signed = pk_neg_q ? (4'd0 - pk_k_mag) : pk_k_mag;

  assign pk_k_o = (pk_edge | pk_a_zero_q) ? 4'd0 : pk_k_signed;
endmodule
