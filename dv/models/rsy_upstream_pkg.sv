package rsy_upstream_pkg;

  localparam int unsigned RSY_UP_P_MAX = 65535;
  localparam real RSY_UP_ONE = 256.0;

  class rsy_spectrum_gen;
    // A private generator (splitmix64) is used instead of the thread's $urandom
    // stream, so the same seed gives the same spectra in every simulator and does not
    // disturb the caller's random sequence.
    local longint unsigned state;

    function new(int unsigned seed);
      state = {32'h5253_5900, seed};
    endfunction

    function longint unsigned next();
      longint unsigned z;

      state += 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    // uniform on (0, 1]
    function real uniform();
      return real'((next() >> 11) + 1) / 9007199254740992.0;
    endfunction

    static function int unsigned clamp(real value);
      if (value <= 0.0) return 0;
      if (value >= real'(RSY_UP_P_MAX)) return RSY_UP_P_MAX;
      return $rtoi(value + 0.5);
    endfunction

    // chi-square with two degrees of freedom over two is exponential with mean 1
    function void noise(int unsigned nbins, ref int unsigned power[]);
      power = new[nbins];
      foreach (power[i]) power[i] = clamp(-$ln(uniform()) * RSY_UP_ONE);
    endfunction

    function void add_pulsar(ref int unsigned power[], input real fundamental_bin, real amplitude,
                             int unsigned harmonics);
      real position;
      real frac;
      real height;
      longint whole;

      height = amplitude * RSY_UP_ONE;
      for (int unsigned m = 1; m <= harmonics; m++) begin
        position = fundamental_bin * m;
        if (position < 0.0) continue;
        whole = longint'($floor(position));
        frac  = position - real'(whole);
        if (whole < 64'(power.size()))
          power[whole] = clamp(real'(power[whole]) + height * (1.0 - frac));
        if (whole + 1 < 64'(power.size()))
          power[whole+1] = clamp(real'(power[whole+1]) + height * frac);
      end
    endfunction

    function void ramp(int unsigned nbins, ref int unsigned power[], input int unsigned start,
                       int unsigned step);
      longint unsigned value;

      power = new[nbins];
      value = 64'(start);
      foreach (power[i]) begin
        power[i] = (value > 64'(RSY_UP_P_MAX)) ? RSY_UP_P_MAX : int'(value);
        value += 64'(step);
      end
    endfunction

    function void constant(int unsigned nbins, ref int unsigned power[], input int unsigned value);
      power = new[nbins];
      foreach (power[i]) power[i] = (value > RSY_UP_P_MAX) ? RSY_UP_P_MAX : value;
    endfunction

    function void plateau(ref int unsigned power[], input int unsigned first, int unsigned width,
                          int unsigned value);
      longint unsigned last;

      last = 64'(first) + 64'(width);
      if (last > 64'(power.size())) last = 64'(power.size());
      for (longint unsigned i = 64'(first); i < last; i++) begin
        power[i] = (value > RSY_UP_P_MAX) ? RSY_UP_P_MAX : value;
      end
    endfunction
  endclass

endpackage
