// Fixed-seed pseudorandom numbers for the agc_loop benches (xorshift64*): per-clock stimulus
// needs far more draws than randomize() gives, and a bench seed makes every run repeatable.

package agc_tb_rand_pkg;

  class agc_tb_rand;
    local longint unsigned state;

    // A zero state would stay zero; it is mapped to a fixed non-zero one.
    function new(longint unsigned seed);
      state = (seed == 0) ? 64'h9E37_79B9_7F4A_7C15 : seed;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // 0 .. bound-1
    function int unsigned below(int unsigned bound);
      longint unsigned draw = next64() >> 16;
      return int'(draw % longint'(bound));
    endfunction

    // low .. high inclusive, signed
    function int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    // true with probability 1/inverse
    function bit one_in(int unsigned inverse);
      return below(inverse) == 0;
    endfunction

    // [0, 1)
    function real unit_real();
      return real'(next64() >> 11) / 9007199254740992.0;
    endfunction
  endclass

endpackage
