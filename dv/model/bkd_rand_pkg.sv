// ============================================================================
// bkd_rand_pkg.sv : named random streams of the testbench
// ============================================================================

package bkd_rand_pkg;

  // ==========================================================================
  // Seeds
  // ==========================================================================
  localparam int unsigned FNV_BASIS = 32'h811C_9DC5;
  localparam int unsigned FNV_PRIME = 32'h0100_0193;

  function automatic int unsigned bkd_line_seed();
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    return seed;
  endfunction

  // FNV-1a over "<seed>:<source>", then the 32-bit finalizer of MurmurHash3
  // so that names that differ in one letter start far apart
  function automatic int unsigned bkd_seed(input string source);
    string       text;
    int unsigned hash;
    text = $sformatf("%0d:%s", bkd_line_seed(), source);
    hash = FNV_BASIS;
    for (int i = 0; i < text.len(); i++) begin
      hash = hash ^ int'(text[i]);
      hash = hash * FNV_PRIME;
    end
    hash = hash ^ (hash >> 16);
    hash = hash * 32'h85EB_CA6B;
    hash = hash ^ (hash >> 13);
    hash = hash * 32'hC2B2_AE35;
    hash = hash ^ (hash >> 16);
    return (hash == 0) ? 32'h6D2B_79F5 : hash;
  endfunction

  // ==========================================================================
  // Draws
  // ==========================================================================
  // xorshift32, whose state never reaches 0 from a non-zero seed
  function automatic int unsigned bkd_next(inout int unsigned state);
    if (state == 0) state = 32'h6D2B_79F5;
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // The high word of draw * span, so every value of [lo, hi] is hit within
  // one part in 2^32 of 1/span
  function automatic int unsigned bkd_range(inout int unsigned state, input int unsigned hi,
                                            input int unsigned lo);
    longint unsigned span;
    longint unsigned draw;
    draw = 64'(bkd_next(state));
    if (hi < lo) return lo;
    span = 64'(hi) - 64'(lo) + 1;
    return lo + 32'((draw * span) >> 32);
  endfunction

endpackage
