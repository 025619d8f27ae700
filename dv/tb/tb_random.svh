// =============================================================================
// tb_random.svh : seeded random source for one model
// =============================================================================

// Each model owns its own generator, so a change in one model's draws leaves
// the stimulus of the others unchanged for the same seed.
class tb_random;

  logic [63:0] state;

  function new(int unsigned seed, int unsigned stream);
    state = {32'(seed), 32'(stream)} ^ 64'h2545_f491_4f6c_dd1d;
    if (state == '0) state = 64'd1;
    repeat (4) void'(next());
  endfunction

  // xorshift64*
  function logic [63:0] next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + int'(next() % (64'(high) - 64'(low) + 64'd1));
  endfunction

  function bit chance(int unsigned pct);
    return range(0, 99) < pct;
  endfunction

  function bit chance_permille(int unsigned permille);
    return range(0, 999) < permille;
  endfunction

endclass
