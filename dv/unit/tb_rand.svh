// Random numbers for the DDMTD benches: xorshift64 on rng_state, which the
// including module declares with its seed

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic real rnd_unit();
    return (real'(rnd64() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic int rnd_int(int n);
    return int'(rnd64() % 64'(n));
  endfunction

  function automatic real rnd_gauss();
    return $sqrt(-2.0 * $ln(rnd_unit())) * $cos(6.283185307179586 * rnd_unit());
  endfunction

  function automatic real fabs(real x);
    return (x < 0.0) ? -x : x;
  endfunction
