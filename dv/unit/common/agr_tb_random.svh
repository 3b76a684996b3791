// ============================================================================
// agr_tb_random.svh: seeded random numbers for unit testbenches
// ============================================================================

// Included inside a testbench module, so it carries no include guard: a guard
// would leave the second module of one compilation without these functions.
int unsigned rng_state;

// seed from +seed=N, 1 by default
function automatic void seed_random();
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  rng_state = 32'h9E37_79B9 ^ seed;

  // a zero state would stay zero
  if (rng_state == 0) rng_state = 1;
endfunction

function automatic int unsigned next_random();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

function automatic int pick(int low, int high);
  return low + int'(next_random() % unsigned'(high - low + 1));
endfunction
