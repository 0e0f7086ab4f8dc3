// Own generator, so both simulators draw the same stimulus from one seed
class sal_tb_random;
  longint unsigned state;

  function new(input longint unsigned seed);
    state = (seed + 64'd1) * 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'd1;
  endfunction

  function longint unsigned next64();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    longint unsigned value;
    value = next64();
    return value[63:32];
  endfunction

  // Uniform in [low, high]
  function int unsigned range(input int unsigned low, input int unsigned high);
    longint unsigned span;
    if (high <= low) return low;
    span = 64'(high) - 64'(low) + 64'd1;
    return low + 32'(64'(next32()) % span);
  endfunction

  function bit percent(input int unsigned chance);
    return range(0, 99) < chance;
  endfunction
endclass
