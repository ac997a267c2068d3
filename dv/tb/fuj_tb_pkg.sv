package fuj_tb_pkg;

  // SEEDED GENERATOR
  // xorshift64* with a splitmix64 seed expansion, so every stream of the
  // bench gets its own reproducible sequence from one test seed.
  class fuj_tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed, bit [63:0] stream);
      state = mix(seed ^ (stream * 64'h9e37_79b9_7f4a_7c15));
      if (state == 64'd0) state = 64'd1;
    endfunction

    static function bit [63:0] mix(bit [63:0] value);
      bit [63:0] z;
      z = value + 64'h9e37_79b9_7f4a_7c15;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function bit [63:0] next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // uniform in 0 .. n-1
    function int unsigned below(int unsigned n);
      bit [63:0] r;
      if (n == 0) return 0;
      r = next();
      return int'(r[63:32] % n);
    endfunction

    // uniform in lo .. hi
    function int range(int lo, int hi);
      return lo + int'(below(int'(hi - lo + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit [31:0] word();
      bit [63:0] r;
      r = next();
      return r[63:32];
    endfunction
  endclass

  // APB SCRIPT
  typedef enum {
    OP_WRITE,
    OP_READ,
    OP_WAIT,
    OP_SYNC,
    OP_TIGHT,
    OP_HOLD
  } fuj_tb_op_kind_e;

  typedef struct {
    fuj_tb_op_kind_e kind;
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    longint count;  // WAIT cycles, 1 for TIGHT, or 1 to hold the output of chain addr
    longint start;  // earliest driver edge for an inserted access
    int line;
  } fuj_tb_op_t;

  // Drop a leading 0x and parse the rest as hex; returns 0 on a bad token.
  function automatic bit parse_hex(string token, output bit [31:0] value);
    string body;
    int n;
    body = token;
    if (body.len() > 2 && (body.substr(0, 1) == "0x" || body.substr(0, 1) == "0X"))
      body = body.substr(2, body.len() - 1);
    if (body.len() == 0 || body.len() > 8) return 0;
    for (int i = 0; i < body.len(); i++) begin
      byte ch;
      ch = body[i];
      if (!((ch >= "0" && ch <= "9") || (ch >= "a" && ch <= "f") || (ch >= "A" && ch <= "F")))
        return 0;
    end
    n = $sscanf(body, "%h", value);
    return n == 1;
  endfunction

  function automatic bit parse_dec(string token, output longint value);
    int n;
    if (token.len() == 0) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte ch;
      ch = token[i];
      if (!(ch >= "0" && ch <= "9")) return 0;
    end
    n = $sscanf(token, "%d", value);
    return n == 1;
  endfunction

endpackage
