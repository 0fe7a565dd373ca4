// Stimulus seed of the unit testbenches
//
// This file is included inside the testbench module. Call seed_random at the
// start of the main initial block, before the first random draw.

// Take the seed from +seed=<n>, or the testbench's own fixed default.
//
// The simulator keeps one generator for always blocks and plain initial
// blocks, and a separate one for every process that forks, disables or calls
// process::self, so we seed both.
function automatic void seed_random(input int unsigned fallback);
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = fallback;
  $display("seed %0d", seed);
  void'($urandom(seed));
  process::self().srandom(seed);
endfunction
