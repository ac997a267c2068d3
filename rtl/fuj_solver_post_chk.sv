// Bound checker of the solver's post stage: mantissa rounding.
module fuj_solver_post_chk (
    input logic clk,
    input logic rst_n,
    input logic pp_zero_q2,
    input logic [32:0] pp_re_q2,
    input logic [32:0] pp_im_q2,
    input logic [31:0] pp_m_re,
    input logic [31:0] pp_m_im
);

  localparam longint M_MAX = 64'sd2147483647;

  // Half up by one bit, then clipped to the symmetric range.
  function automatic logic [31:0] round_half_up(input logic [32:0] y);
    longint r;
    r = (longint'($signed(y)) + 1) >>> 1;
    if (r > M_MAX) r = M_MAX;
    if (r < -M_MAX) r = -M_MAX;
    return r[31:0];
  endfunction

  // MANTISSA ROUNDING
  wire [31:0] re_expected = round_half_up(pp_re_q2);
  wire [31:0] im_expected = round_half_up(pp_im_q2);

  a_round_re :
  assert property (@(posedge clk) disable iff (!rst_n) !pp_zero_q2 |-> pp_m_re == re_expected)
  else $error("solver post: real mantissa %08x is not %09x rounded", pp_m_re, pp_re_q2);

  a_round_im :
  assert property (@(posedge clk) disable iff (!rst_n) !pp_zero_q2 |-> pp_m_im == im_expected)
  else $error("solver post: imaginary mantissa %08x is not %09x rounded", pp_m_im, pp_im_q2);
endmodule
