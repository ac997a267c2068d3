// Rounding of a solver mantissa from FUJ_SV_MW + 1 bits to FUJ_SV_MW.

// MANTISSA ROUNDING
// Round half up. The range is kept symmetric, so -2^31 becomes -(2^31 - 1).
function automatic [FUJ_SV_MW-1:0] fuj_sv_rnd_mant;
  input [FUJ_SV_MW:0] y;
  reg [FUJ_SV_MW:0] sum;
  begin
    sum = {y[FUJ_SV_MW], y[FUJ_SV_MW:1]} + {{FUJ_SV_MW{1'b0}}, y[0]};
    if (sum[FUJ_SV_MW] != sum[FUJ_SV_MW-1]) fuj_sv_rnd_mant = 32'h7fff_ffff;
    else if (sum[FUJ_SV_MW-1:0] == 32'h8000_0000) fuj_sv_rnd_mant = 32'h8000_0001;
    else fuj_sv_rnd_mant = sum[FUJ_SV_MW-1:0];
  end
endfunction
