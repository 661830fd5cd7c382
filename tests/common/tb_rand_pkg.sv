// Fixed-seed pseudorandom generator shared by the benches: xorshift64*, fast and
// reproducible, since randomize() is too slow for per-clock stimulus.

package tb_rand_pkg;

  class tb_rand;
    local longint unsigned state;

    // A zero seed stays zero in xorshift; benches that take a seed from the command
    // line map it to a non-zero value before constructing.
    function new(longint unsigned seed);
      state = seed;
    endfunction

    // One xorshift64* step: the full 64-bit scrambled output.
    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // The upper half of one output; the multiplier scrambles the high bits best.
    function int unsigned next32();
      return 32'(next64() >> 32);
    endfunction

    // 0 .. bound-1 from bits 63:16 of one output.
    function int unsigned below(int unsigned bound);
      longint unsigned draw = next64() >> 16;
      return int'(draw % longint'(bound));
    endfunction

    // low .. high inclusive, from the upper 32 bits (32-bit arithmetic).
    function int unsigned range(int unsigned low, int unsigned high);
      return low + (next32() % (high - low + 1));
    endfunction

    // lo .. hi inclusive, signed, from bits 63:1 of one output.
    function longint range_long(longint lo, longint hi);
      longint unsigned span = longint'(hi - lo) + 1;
      return lo + longint'((next64() >> 1) % span);
    endfunction

    // [0, 1) from the upper 53 bits, the resolution of a double.
    function real unit_real();
      return real'(next64() >> 11) / 9007199254740992.0;
    endfunction

    // Log-uniform between 2**lo_log2 and 2**hi_log2: even coverage of every magnitude.
    function real log_uniform(real lo_log2, real hi_log2);
      return 2.0 ** (lo_log2 + (hi_log2 - lo_log2) * unit_real());
    endfunction
  endclass

endpackage
