// Reciprocal square root of a pivot, table seed and two Newton steps.
module fuj_rsqrt (
    clk,
    rst_n,
    rs_clear_i,
    rs_valid_i,
    rs_m_i,
    rs_e_i,
    rs_idx_i,
    rs_busy_o,
    rs_valid_o,
    rs_idx_o,
    rs_m_o,
    rs_e_o
);

  localparam integer W = 32;
  localparam integer EW = 10;
  localparam integer IW = 4;
  localparam integer CW = 6;
  localparam integer STEP = 6;  // multiplier latency plus the operand register
  localparam integer NMUL = 6;  // three products per Newton step
  localparam [CW-1:0] CNT_OUT = 6'd37;  // STEP NMUL + 1
  localparam [W-1:0] THREE = 32'hc000_0000;  // 3.0 in Q2.30
  localparam [W-1:0] MANT_MAX = 32'h7fff_ffff;

  input wire clk;
  input wire rst_n;
  input wire rs_clear_i;
  input wire rs_valid_i;
  input wire [W-2:0] rs_m_i;  // normalized, bit 30 set
  input wire [EW-1:0] rs_e_i;
  input wire [IW-1:0] rs_idx_i;
  output wire rs_busy_o;
  output reg rs_valid_o;
  output reg [IW-1:0] rs_idx_o;
  output reg [W-1:0] rs_m_o;
  output reg [EW-1:0] rs_e_o;

  // CONTROL
  reg rs_busy_q;
  reg [CW-1:0] rs_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_busy_q  <= 1'b0;
      rs_cnt_q   <= {CW{1'b0}};
      rs_valid_o <= 1'b0;
    end else if (rs_clear_i) begin
      rs_busy_q  <= 1'b0;
      rs_cnt_q   <= {CW{1'b0}};
      rs_valid_o <= 1'b0;
    end else begin
      rs_valid_o <= rs_busy_q && rs_cnt_q == CNT_OUT;
      if (rs_valid_i) begin
        rs_busy_q <= 1'b1;
        rs_cnt_q  <= {{CW - 1{1'b0}}, 1'b1};
      end else if (rs_busy_q) begin
        if (rs_cnt_q == CNT_OUT) rs_busy_q <= 1'b0;
        rs_cnt_q <= rs_cnt_q + 1'b1;
      end
    end
  end

  assign rs_busy_o = rs_busy_q | rs_valid_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_idx_o <= {IW{1'b0}};
    else if (rs_valid_i) rs_idx_o <= rs_idx_i;
  end

  // ARGUMENT AND SEED
  // An odd exponent halves the argument so that the result exponent is an
  // integer, which leaves z in [0.25, 1) as Q0.32.
  wire [6:0] rs_seed_addr = {rs_e_i[0], rs_m_i[29:24]};
  wire [15:0] rs_seed;
  reg [W-1:0] rs_z_q;
  reg [W-1:0] rs_y_q;  // Q2.30
  reg [W-1:0] rs_t_q;
  reg [EW-1:0] rs_e_q;

  fuj_rsqrt_seed u_seed (
      .rs_addr_i(rs_seed_addr),
      .rs_data_o(rs_seed)
  );

  // NEWTON STEPS
  // Product k enters the multiplier at count 1 + STEP k and is taken
  // STEP - 1 counts later: y*y, z*y*y, then y*(3 - z*y*y), twice. The
  // result is halved by taking the product of Q2.30 values at bit 31.
  reg [W-1:0] rs_ma_q;
  reg [W-1:0] rs_mb_q;
  // Every product is below 2^63, and bits below 2^30 only round.
  // verilator lint_off UNUSEDSIGNAL
  wire [2*W-1:0] rs_prod;
  wire [W+1:0] rs_round = {1'b0, rs_prod[2*W-2:W-2]} + {{W + 1{1'b0}}, 1'b1};
  // verilator lint_on UNUSEDSIGNAL
  wire [W:0] rs_scaled = rs_round[W+1:1];  // product >> 31, rounded
  wire [W-1:0] rs_res = rs_scaled[W] ? {W{1'b1}} : rs_scaled[W-1:0];

  fuj_rsqrt_mul u_mul (
      .clk(clk),
      .rm_a_i(rs_ma_q),
      .rm_b_i(rs_mb_q),
      .rm_p_o(rs_prod)
  );

  reg [2:0] rs_op;
  reg rs_issue;
  reg rs_take;

  integer k;

  always @(*) begin
    rs_op = 3'd0;
    rs_issue = 1'b0;
    rs_take = 1'b0;
    for (k = 0; k < NMUL; k = k + 1) begin
      if ({26'd0, rs_cnt_q} == 1 + STEP * k) begin
        rs_op = k[2:0];
        rs_issue = 1'b1;
      end
      if ({26'd0, rs_cnt_q} == STEP * (k + 1)) begin
        rs_op   = k[2:0];
        rs_take = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rs_valid_i) begin
      rs_z_q <= rs_e_i[0] ? {1'b0, rs_m_i} : {rs_m_i, 1'b0};
      rs_y_q <= {rs_seed, 16'd0};
      rs_e_q <= rs_e_i;
    end else begin
      if (rs_issue) begin
        case (rs_op)
          3'd0, 3'd3: begin
            rs_ma_q <= rs_y_q;
            rs_mb_q <= rs_y_q;
          end
          3'd1, 3'd4: begin
            rs_ma_q <= rs_z_q;
            rs_mb_q <= rs_t_q;
          end
          default: begin
            rs_ma_q <= rs_y_q;
            rs_mb_q <= THREE - rs_t_q;
          end
        endcase
      end
      if (rs_take) begin
        case (rs_op)
          3'd0, 3'd1, 3'd3, 3'd4: rs_t_q <= rs_res;
          default: rs_y_q <= rs_res;
        endcase
      end
    end
  end

  // RESULT
  // y is in (1, 2] as Q2.30, so the mantissa saturates only at exactly 2.
  wire [EW-1:0] rs_e_even = rs_e_q + {{EW - 1{1'b0}}, rs_e_q[0]};
  wire [EW-1:0] rs_e_res = {{EW - 1{1'b0}}, 1'b1} - {rs_e_even[EW-1], rs_e_even[EW-1:1]};

  always @(posedge clk) begin
    if (rs_busy_q && rs_cnt_q == CNT_OUT) begin
      rs_m_o <= rs_y_q[W-1] ? MANT_MAX : rs_y_q;
      rs_e_o <= rs_e_res;
    end
  end

endmodule
