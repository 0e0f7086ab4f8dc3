// Counters of the activity monitors bound to every flop and RAM.
package sal_activity_pkg;

  // COUNTERS
  // The declarations carry their zero, because static initialization runs
  // before the monitors' initial blocks add the flop inventory.
  // verilator lint_off PROCASSINIT
  longint unsigned enable_bits = 0;  // flop bits enabled, summed over cycles
  longint unsigned total_bits = 0;  // flop bits in the design
  longint unsigned cycles = 0;  // clock cycles, counted at the time base
  longint unsigned ram_accesses = 0;  // RAM port accesses
  // verilator lint_on PROCASSINIT

  // UPDATES FROM THE MONITORS
  function automatic void add_flop_bits(input int unsigned bits);
    total_bits += 64'(bits);
  endfunction

  function automatic void add_enable_bits(input int unsigned bits);
    enable_bits += 64'(bits);
  endfunction

  function automatic void add_cycle();
    cycles += 1;
  endfunction

  function automatic void add_ram_accesses(input int unsigned accesses);
    ram_accesses += 64'(accesses);
  endfunction

  // Clears the running counts. The flop inventory in total_bits is kept.
  function automatic void reset_counts();
    enable_bits  = 0;
    cycles       = 0;
    ram_accesses = 0;
  endfunction

  // READ ACCESS
  function automatic longint unsigned read_enable_bits();
    return enable_bits;
  endfunction

  function automatic longint unsigned read_total_bits();
    return total_bits;
  endfunction

  function automatic longint unsigned read_cycles();
    return cycles;
  endfunction

  function automatic longint unsigned read_ram_accesses();
    return ram_accesses;
  endfunction

  // Share of flop bits enabled per cycle, from 0.0 to 1.0
  function automatic real enable_share();
    if (cycles == 0 || total_bits == 0) begin
      return 0.0;
    end
    return real'(enable_bits) / (real'(total_bits) * real'(cycles));
  endfunction

endpackage
