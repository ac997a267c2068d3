// Unsigned 32x32 multiplier of the reciprocal square root, four stages.
module fuj_rsqrt_mul (
    clk,
    rm_a_i,
    rm_b_i,
    rm_p_o
);

  localparam integer W = 32;
  localparam integer HW = 16;
  localparam integer BW = 8;
  localparam integer QW = HW + BW;  // 16 x 8 product
  localparam integer PW = 2 * HW;  // 16 x 16 product

  input wire clk;
  input wire [W-1:0] rm_a_i;
  input wire [W-1:0] rm_b_i;
  output wire [2*W-1:0] rm_p_o;

  wire [HW-1:0] rm_ah = rm_a_i[31:16];
  wire [HW-1:0] rm_al = rm_a_i[15:0];
  wire [QW-1:0] rm_b3 = {16'd0, rm_b_i[31:24]};
  wire [QW-1:0] rm_b2 = {16'd0, rm_b_i[23:16]};
  wire [QW-1:0] rm_b1 = {16'd0, rm_b_i[15:8]};
  wire [QW-1:0] rm_b0 = {16'd0, rm_b_i[7:0]};
  wire [QW-1:0] rm_ahx = {8'd0, rm_ah};
  wire [QW-1:0] rm_alx = {8'd0, rm_al};

  // STAGE 1, 16 X 8 PRODUCTS
  reg  [QW-1:0] rm_hh_hi_s1;
  reg  [QW-1:0] rm_hh_lo_s1;
  reg  [QW-1:0] rm_hl_hi_s1;
  reg  [QW-1:0] rm_hl_lo_s1;
  reg  [QW-1:0] rm_lh_hi_s1;
  reg  [QW-1:0] rm_lh_lo_s1;
  reg  [QW-1:0] rm_ll_hi_s1;
  reg  [QW-1:0] rm_ll_lo_s1;

  always @(posedge clk) begin
    rm_hh_hi_s1 <= rm_ahx * rm_b3;
    rm_hh_lo_s1 <= rm_ahx * rm_b2;
    rm_hl_hi_s1 <= rm_ahx * rm_b1;
    rm_hl_lo_s1 <= rm_ahx * rm_b0;
    rm_lh_hi_s1 <= rm_alx * rm_b3;
    rm_lh_lo_s1 <= rm_alx * rm_b2;
    rm_ll_hi_s1 <= rm_alx * rm_b1;
    rm_ll_lo_s1 <= rm_alx * rm_b0;
  end

  // STAGE 2, 16 X 16 PRODUCTS
  reg [PW-1:0] rm_hh_s2;
  reg [PW-1:0] rm_hl_s2;
  reg [PW-1:0] rm_lh_s2;
  reg [PW-1:0] rm_ll_s2;

  always @(posedge clk) begin
    rm_hh_s2 <= {rm_hh_hi_s1, 8'd0} + {8'd0, rm_hh_lo_s1};
    rm_hl_s2 <= {rm_hl_hi_s1, 8'd0} + {8'd0, rm_hl_lo_s1};
    rm_lh_s2 <= {rm_lh_hi_s1, 8'd0} + {8'd0, rm_lh_lo_s1};
    rm_ll_s2 <= {rm_ll_hi_s1, 8'd0} + {8'd0, rm_ll_lo_s1};
  end

  // STAGE 3, LOW WORD
  wire [W+1:0] rm_lo_sum = {2'd0, rm_ll_s2} + {2'd0, rm_hl_s2[15:0], 16'd0} +
      {2'd0, rm_lh_s2[15:0], 16'd0};
  reg [W-1:0] rm_lo_s3;
  reg [1:0] rm_carry_s3;
  reg [HW-1:0] rm_hl_hi_s3;
  reg [HW-1:0] rm_lh_hi_s3;
  reg [PW-1:0] rm_hh_s3;

  always @(posedge clk) begin
    rm_lo_s3 <= rm_lo_sum[W-1:0];
    rm_carry_s3 <= rm_lo_sum[W+1:W];
    rm_hl_hi_s3 <= rm_hl_s2[PW-1:HW];
    rm_lh_hi_s3 <= rm_lh_s2[PW-1:HW];
    rm_hh_s3 <= rm_hh_s2;
  end

  // STAGE 4, HIGH WORD
  reg [W-1:0] rm_hi_s4;
  reg [W-1:0] rm_lo_s4;

  always @(posedge clk) begin
    rm_hi_s4 <= rm_hh_s3 + {16'd0, rm_hl_hi_s3} + {16'd0, rm_lh_hi_s3} + {30'd0, rm_carry_s3};
    rm_lo_s4 <= rm_lo_s3;
  end

  assign rm_p_o = {rm_hi_s4, rm_lo_s4};

endmodule
