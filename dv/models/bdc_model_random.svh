// xorshift64*, so a seed gives the same stimulus in every simulator
class bdc_model_random;

  local longint unsigned state;

  function new(int unsigned seed, int unsigned stream = 0);
    state = (64'h9e37_79b9_7f4a_7c15 * (64'(seed) + 1)) ^ (64'hbf58_476d_1ce4_e5b9 * (64'(stream) + 1));
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function int unsigned below(int unsigned limit);
    longint unsigned value;
    value = next() >> 32;
    return int'(value % 64'(limit));
  endfunction

  // uniform in [0, 1)
  function real uniform();
    longint unsigned value;
    value = next() >> 11;
    return real'(value) / 9007199254740992.0;
  endfunction

  function real between(real low, real high);
    return low + (high - low) * uniform();
  endfunction

endclass
