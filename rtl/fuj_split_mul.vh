// Split 16x16 products, formed as two partial products and joined a stage later.

// The including module declares HI_W and LO_W, the widths it keeps for the
// two partial products, before this file. They must be at least FUJ_SW + 8
// and FUJ_SW + 9, and fuj_rnd_sat.vh must be included first.

// PARTIAL PRODUCTS
// a times the signed upper byte of b
function [HI_W-1:0] fuj_mul_hi;
  input [FUJ_SW-1:0] a;
  input [7:0] b_hi;
  begin
    fuj_mul_hi = $signed(a) * $signed(b_hi);
  end
endfunction

// a times the unsigned lower byte of b
function [LO_W-1:0] fuj_mul_lo;
  input [FUJ_SW-1:0] a;
  input [7:0] b_lo;
  begin
    fuj_mul_lo = $signed(a) * $signed({1'b0, b_lo});
  end
endfunction

// SUMMANDS
// A negated product enters its sum with both halves inverted, and the caller
// adds 2 for it, which completes both two's complements.
function [FUJ_RND_W-1:0] fuj_half_hi;
  input [HI_W-1:0] hi;
  input neg;
  begin
    fuj_half_hi = {{(FUJ_RND_W - HI_W - 8) {hi[HI_W-1]}}, hi, 8'd0} ^ {FUJ_RND_W{neg}};
  end
endfunction

function [FUJ_RND_W-1:0] fuj_half_lo;
  input [LO_W-1:0] lo;
  input neg;
  begin
    fuj_half_lo = {{(FUJ_RND_W - LO_W) {lo[LO_W-1]}}, lo} ^ {FUJ_RND_W{neg}};
  end
endfunction

function [FUJ_RND_W-1:0] fuj_term;
  input [HI_W-1:0] hi;
  input [LO_W-1:0] lo;
  input neg;
  begin
    fuj_term = fuj_half_hi(hi, neg) + fuj_half_lo(lo, neg);
  end
endfunction

// JOIN
function [FUJ_RND_W-1:0] fuj_join;
  input [HI_W-1:0] hi;
  input [LO_W-1:0] lo;
  begin
    fuj_join = fuj_term(hi, lo, 1'b0);
  end
endfunction
