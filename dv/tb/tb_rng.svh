// =============================================================================
// tb_rng.svh : seeded xorshift generator for plant stimulus
// =============================================================================

// The plant draws from its own generator so that fixed seeds give the same
// mismatches whatever seed the simulator itself runs with.
class tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = (seed + 1) * 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    void'(next());
    void'(next());
  endfunction

  function longint unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform in [0, 1)
  function real uniform();
    longint unsigned bits;
    bits = next() >> 11;
    return real'(bits) / 9007199254740992.0;
  endfunction

  function real range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  function int unsigned below(int unsigned count);
    return int'(next() % longint'(count));
  endfunction
endclass
