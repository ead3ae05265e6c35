// Testbench random numbers

// verilator coverage_off
package tb_rand_pkg;

  // Each process keeps its own xorshift state, so that a seed gives the same
  // draws in both simulators whatever order they run processes in.
  function automatic longint unsigned rng_init(longint unsigned salt);
    longint unsigned seed;
    longint unsigned state;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    state = (seed ^ (salt << 32)) * 64'hD134_2543_DE82_EF95 + 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    return state;
  endfunction

  function automatic longint unsigned rand64(ref longint unsigned state);
    longint unsigned x;
    x = state;
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    state = x;
    return x * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rand_range(ref longint unsigned state, input int unsigned lo,
                                             input int unsigned hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'((rand64(state) >> 16) % span);
  endfunction

  function automatic bit chance(ref longint unsigned state, input int unsigned percent);
    return rand_range(state, 0, 99) < percent;
  endfunction

endpackage
