// =============================================================================
// tb_random.svh : seeded xorshift generator
// =============================================================================
class tb_random;

  local bit [63:0] state;

  // Each model owns one generator, seeded from +SEED and its own salt, so
  // both simulators produce the same stimulus for a seed.
  function new(int unsigned seed, int unsigned salt);
    state = {seed, salt} ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
    repeat (4) void'(next());
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  // Value in [low, high]
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (next() % (high - low + 1));
  endfunction

  // True in percent of calls
  function bit chance(int unsigned percent);
    return (next() % 100) < percent;
  endfunction

endclass
