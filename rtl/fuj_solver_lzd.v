// Position of the highest set bit, used for the solver's exponents.
module fuj_solver_lzd (
    lz_in_i,
    lz_pos_o,
    lz_zero_o
);

  parameter integer W = 80;
  parameter integer PW = 7;

  input wire [W-1:0] lz_in_i;
  output reg [PW-1:0] lz_pos_o;
  output wire lz_zero_o;

  integer b;

  // PRIORITY ENCODER
  always @(*) begin
    lz_pos_o = {PW{1'b0}};
    for (b = 0; b < W; b = b + 1) begin
      if (lz_in_i[b]) lz_pos_o = b[PW-1:0];
    end
  end

  assign lz_zero_o = ~|lz_in_i;

endmodule
