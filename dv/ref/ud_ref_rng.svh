// Deterministic random source

class ud_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
    void'(next64());
  endfunction

  // Step xorshift64*
  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next();
    longint unsigned value;
    value = next64();
    return value[63:32];
  endfunction

  // Uniform in lo..hi inclusive
  function int unsigned range(int unsigned lo, int unsigned hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = 64'(hi - lo) + 64'd1;
    return lo + 32'(64'(next()) % span);
  endfunction

  // Signed variant of range
  function int irange(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(range(0, 32'(hi - lo)));
  endfunction

  function bit chance(int unsigned percent);
    return range(0, 99) < percent;
  endfunction

  function byte unsigned next_byte();
    int unsigned value;
    value = next();
    return value[31:24];
  endfunction
endclass
