// Round half up and 16-bit saturation of the datapath arithmetic.

// Every value is passed sign-extended to this width. Callers extend each
// summand rather than a finished sum, so that synthesis folds the rounding
// half into the same carry-save tree.
localparam integer FUJ_RND_W = 48;

// RANGE CHECK
function fuj_ovf;
  input [FUJ_RND_W-1:0] value;
  begin
    fuj_ovf = value[FUJ_RND_W-1:FUJ_SW-1] != {(FUJ_RND_W - FUJ_SW + 1) {value[FUJ_RND_W-1]}};
  end
endfunction

// SATURATION
function [FUJ_SW-1:0] fuj_sat;
  input [FUJ_RND_W-1:0] value;
  begin
    if (fuj_ovf(value)) fuj_sat = {value[FUJ_RND_W-1], {(FUJ_SW - 1) {~value[FUJ_RND_W-1]}}};
    else fuj_sat = value[FUJ_SW-1:0];
  end
endfunction

// Only magnitudes are clamped unsigned, and they are never negative, so the
// lower bound of zero is not checked.
function [FUJ_SW-1:0] fuj_satu;
  input [FUJ_RND_W-1:0] value;
  begin
    if (|value[FUJ_RND_W-1:FUJ_SW-1]) fuj_satu = {1'b0, {(FUJ_SW - 1) {1'b1}}};
    else fuj_satu = value[FUJ_SW-1:0];
  end
endfunction

// ROUNDING
// floor((value + 2^(shift - 1)) / 2^shift) for a shift of 1 or more
function [FUJ_RND_W-1:0] fuj_rnd;
  input [FUJ_RND_W-1:0] value;
  input integer shift;
  reg [FUJ_RND_W-1:0] sum;
  begin
    sum = value + ({{(FUJ_RND_W - 1) {1'b0}}, 1'b1} << (shift - 1));
    fuj_rnd = $signed(sum) >>> shift;
  end
endfunction

function [FUJ_SW-1:0] fuj_rnd_sat;
  input [FUJ_RND_W-1:0] value;
  input integer shift;
  begin
    fuj_rnd_sat = fuj_sat(fuj_rnd(value, shift));
  end
endfunction

function [FUJ_SW-1:0] fuj_rnd_satu;
  input [FUJ_RND_W-1:0] value;
  input integer shift;
  begin
    fuj_rnd_satu = fuj_satu(fuj_rnd(value, shift));
  end
endfunction
