// Counters of the activity monitors bound to every flop and RAM.
package sal_activity_pkg;

  localparam int unsigned NODES = 32;

  // COUNTERS
  // The declarations carry their zero, because static initialization runs
  // before the monitors' initial blocks add the flop inventory.
  // verilator lint_off PROCASSINIT
  longint unsigned enable_bits = 0;  // flop bits enabled, summed over cycles
  longint unsigned total_bits = 0;  // flop bits in the design
  longint unsigned cycles = 0;  // clock cycles, counted at the time base
  longint unsigned ram_accesses = 0;  // RAM port accesses
  // In the top-level testbench the monitors count only while a test measures,
  // because counting on 22 nodes at all times doubles the simulation's processes.
  bit              top_counting = 0;
  // verilator lint_on PROCASSINIT

  // PER NODE
  // Node 0 is the source of the top-level testbench and node n its receiver n.
  // A unit testbench has no node in its paths and counts as node 0.
  // verilator lint_off PROCASSINIT
  longint unsigned node_enable_bits[NODES] = '{default: 0};
  longint unsigned node_total_bits[NODES] = '{default: 0};
  longint unsigned node_cycles[NODES] = '{default: 0};
  longint unsigned node_ram_accesses[NODES] = '{default: 0};
  bit              node_timed[NODES] = '{default: 0};  // the node's first time base counts its cycles
  // verilator lint_on PROCASSINIT

  // PER INSTANCE
  // Fixed arrays, so that the count of each cycle is a plain index
  localparam int unsigned SITES = 1 << 17;
  localparam int unsigned RAM_SITES = 4096;
  localparam int unsigned TIMEBASES = 64;

  // verilator lint_off PROCASSINIT
  int unsigned     flop_sites = 0;
  int unsigned     ram_sites = 0;
  int unsigned     timebase_sites = 0;
  // verilator lint_on PROCASSINIT
  string           flop_path[SITES];
  int unsigned     flop_node[SITES];
  longint unsigned flop_enables[SITES];  // cycles with the enable asserted
  string           ram_path[RAM_SITES];
  int unsigned     ram_node[RAM_SITES];
  longint unsigned ram_count[RAM_SITES];
  string           timebase_path[TIMEBASES];
  int unsigned     timebase_node[TIMEBASES];

  // Monitors inside the top-level environment wait for top_counting
  function automatic bit in_top(input string path);
    string key;
    key = ".u_env.";
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Node of an instance path
  function automatic int unsigned node_of(input string path);
    string key;
    int unsigned node;
    key = "g_receiver[";
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        node = 0;
        for (int j = i + key.len(); j < path.len() && path[j] >= "0" && path[j] <= "9"; j++) begin
          node = node * 10 + int'(path[j]) - 48;
        end
        return node < NODES ? node : 0;
      end
    end
    return 0;
  endfunction

  // Path of the instance a monitor is bound into
  function automatic string parent_of(input string path);
    for (int i = path.len() - 1; i > 0; i--) if (path[i] == ".") return path.substr(0, i - 1);
    return path;
  endfunction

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

  // A site beyond the arrays is counted in the totals only
  function automatic int unsigned register_flops(input string path, input int unsigned node,
                                                 input int unsigned bits);
    add_flop_bits(bits);
    node_total_bits[node] += 64'(bits);
    if (flop_sites >= SITES) return SITES;
    flop_path[flop_sites] = parent_of(path);
    flop_node[flop_sites] = node;
    flop_enables[flop_sites] = 0;
    flop_sites++;
    return flop_sites - 1;
  endfunction

  function automatic void flops_enabled(input int unsigned site, input int unsigned node,
                                        input int unsigned bits);
    enable_bits += 64'(bits);
    node_enable_bits[node] += 64'(bits);
    if (site < SITES) flop_enables[site] += 1;
  endfunction

  function automatic int unsigned register_ram(input string path, input int unsigned node);
    if (ram_sites >= RAM_SITES) return RAM_SITES;
    ram_path[ram_sites] = parent_of(path);
    ram_node[ram_sites] = node;
    ram_count[ram_sites] = 0;
    ram_sites++;
    return ram_sites - 1;
  endfunction

  function automatic void ram_used(input int unsigned site, input int unsigned node,
                                   input int unsigned accesses);
    ram_accesses += 64'(accesses);
    node_ram_accesses[node] += 64'(accesses);
    if (site < RAM_SITES) ram_count[site] += 64'(accesses);
  endfunction

  // Only the node's first time base counts its cycles, should a build hold two
  function automatic bit register_timebase(input string path, input int unsigned node);
    if (timebase_sites < TIMEBASES) begin
      timebase_path[timebase_sites] = parent_of(path);
      timebase_node[timebase_sites] = node;
      timebase_sites++;
    end
    if (node_timed[node]) return 1'b0;
    node_timed[node] = 1'b1;
    return 1'b1;
  endfunction

  function automatic void node_cycle(input int unsigned node, input bit counts);
    add_cycle();
    if (counts) node_cycles[node] += 1;
  endfunction

  // Clears the running counts. The flop inventory in total_bits is kept.
  function automatic void reset_counts();
    enable_bits  = 0;
    cycles       = 0;
    ram_accesses = 0;
    for (int n = 0; n < NODES; n++) begin
      node_enable_bits[n] = 0;
      node_cycles[n] = 0;
      node_ram_accesses[n] = 0;
    end
    for (int i = 0; i < int'(flop_sites); i++) flop_enables[i] = 0;
    for (int i = 0; i < int'(ram_sites); i++) ram_count[i] = 0;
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

  function automatic real node_enable_share(input int unsigned node);
    if (node_cycles[node] == 0 || node_total_bits[node] == 0) return 0.0;
    return real'(node_enable_bits[node]) / (real'(node_total_bits[node]) * real'(node_cycles[node]));
  endfunction

  function automatic bit in_timebase(input int unsigned site);
    string path;
    path = flop_path[site];
    for (int t = 0; t < int'(timebase_sites); t++) begin
      if (timebase_node[t] == flop_node[site] && path.len() >= timebase_path[t].len() &&
          path.substr(0, timebase_path[t].len() - 1) == timebase_path[t] &&
          (path.len() == timebase_path[t].len() || path[timebase_path[t].len()] == ".")) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Flop instances of a node outside its time base that were enabled since the last clear
  function automatic void moving_flops(input int unsigned node, ref string paths[$],
                                       ref longint unsigned counts[$]);
    paths.delete();
    counts.delete();
    for (int i = 0; i < int'(flop_sites); i++) begin
      if (flop_node[i] == node && flop_enables[i] != 0 && !in_timebase(i)) begin
        paths.push_back(flop_path[i]);
        counts.push_back(flop_enables[i]);
      end
    end
  endfunction

  function automatic void used_rams(input int unsigned node, ref string paths[$],
                                    ref longint unsigned counts[$]);
    paths.delete();
    counts.delete();
    for (int i = 0; i < int'(ram_sites); i++) begin
      if (ram_node[i] == node && ram_count[i] != 0) begin
        paths.push_back(ram_path[i]);
        counts.push_back(ram_count[i]);
      end
    end
  endfunction

endpackage
