// Floating-point loop model

class loop_float;
  // Gains as real factors
  real fll_k;
  real freq_kp;
  real freq_ki;
  real time_kp;
  real time_ki;

  // State in the fixed-point units (2^-32 cycle, 2^-48, 2^-16 ns)
  real ffw;
  real i_f;
  real sp;
  real i_t;
  real trim;
  real slew;

  function new();
    reset();
  endfunction

  function void reset();
    ffw  = 0.0;
    i_f  = 0.0;
    sp   = 0.0;
    i_t  = 0.0;
    trim = 0.0;
    slew = 0.0;
  endfunction

  function void set_gains(logic [`MTO_GAIN_W-1:0] fll, logic [`MTO_GAIN_W-1:0] kp,
                          logic [`MTO_GAIN_W-1:0] ki, logic [`MTO_GAIN_W-1:0] tkp,
                          logic [`MTO_GAIN_W-1:0] tki);
    fll_k   = gain_real(fll);
    freq_kp = gain_real(kp);
    freq_ki = gain_real(ki);
    time_kp = gain_real(tkp);
    time_ki = gain_real(tki);
  endfunction

  // Wrap a phase difference to half a cycle
  static function real wrap_phase(real e);
    real cyc;
    cyc = 4294967296.0;
    while (e >= cyc / 2.0) e -= cyc;
    while (e < -cyc / 2.0) e += cyc;
    return e;
  endfunction

  // Frequency lock step
  function real fll_step(real fdet);
    ffw = ffw + fll_k * fdet;
    return ffw;
  endfunction

  // Hand over to the phase loop
  function void handover(real ph);
    sp  = ph;
    i_f = ffw;
  endfunction

  // Phase loop step
  function real pll_step(real ph);
    real e;
    e   = wrap_phase(sp - ph);
    i_f = i_f + freq_ki * e;
    ffw = freq_kp * e + i_f;
    return ffw;
  endfunction

  // Time loop step on an offset in 2^-16 ns
  function void time_step(real o);
    slew = -time_kp * o * 4294967296.0;
    i_t  = i_t - time_ki * o;
    trim = i_t;
  endfunction

  // Phase change over one epoch of 2^n cycles, in 2^-32 cycles
  static function real plant_step(real d_ref, real ffw_now, int n);
    return -(d_ref - ffw_now * (2.0 ** -48)) * (2.0 ** (n + 32));
  endfunction
endclass
