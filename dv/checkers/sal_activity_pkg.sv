// Counters of the activity monitors bound to every flop and RAM.
package sal_activity_pkg;

  localparam int unsigned NODES = 32;

  // Fixed arrays, so that the count of each cycle is a plain index
  localparam int unsigned SITES = 1 << 17;
  localparam int unsigned RAM_SITES = 4096;
  localparam int unsigned TIMEBASES = 64;

  // COUNT KINDS OF THE SHARED STORE
  localparam int KIND_ENABLE_BITS = 0;  // flop bits enabled, summed over cycles
  localparam int KIND_TOTAL_BITS = 1;  // flop bits in the design
  localparam int KIND_CYCLES = 2;  // clock cycles, counted at the time base
  localparam int KIND_RAM_ACCESSES = 3;  // RAM port accesses

  // SHARED STORE
  // Every model of a Verilator build calls the same C store, so the receivers,
  // which Verilator builds as models of their own, add to the counts the tests read.
  import "DPI-C" function int unsigned sal_activity_register_flops(
    input string path,
    input int unsigned node,
    input int unsigned bits
  );
  import "DPI-C" function int unsigned sal_activity_register_ram(
    input string path,
    input int unsigned node
  );
  import "DPI-C" function int sal_activity_register_timebase(
    input string path,
    input int unsigned node
  );
  import "DPI-C" function void sal_activity_flops_enabled(
    input int unsigned site,
    input int unsigned node,
    input int unsigned bits
  );
  import "DPI-C" function void sal_activity_ram_used(
    input int unsigned site,
    input int unsigned node,
    input int unsigned accesses
  );
  import "DPI-C" function void sal_activity_node_cycle(
    input int unsigned node,
    input int counts
  );
  import "DPI-C" function void sal_activity_reset_counts();
  import "DPI-C" function void sal_activity_set_counting(input int on);
  import "DPI-C" function int sal_activity_counting();
  import "DPI-C" function longint unsigned sal_activity_total(input int kind);
  import "DPI-C" function longint unsigned sal_activity_node(
    input int kind,
    input int unsigned node
  );
  import "DPI-C" function int unsigned sal_activity_flop_sites();
  import "DPI-C" function string sal_activity_flop_path(input int unsigned site);
  import "DPI-C" function int unsigned sal_activity_flop_node(input int unsigned site);
  import "DPI-C" function longint unsigned sal_activity_flop_enables(input int unsigned site);
  import "DPI-C" function int unsigned sal_activity_ram_sites();
  import "DPI-C" function string sal_activity_ram_path(input int unsigned site);
  import "DPI-C" function int unsigned sal_activity_ram_node(input int unsigned site);
  import "DPI-C" function longint unsigned sal_activity_ram_count(input int unsigned site);
  import "DPI-C" function int unsigned sal_activity_timebase_sites();
  import "DPI-C" function string sal_activity_timebase_path(input int unsigned site);
  import "DPI-C" function int unsigned sal_activity_timebase_node(input int unsigned site);

  // MEASUREMENT GATE
  // In the top-level testbench the monitors count only while a test measures,
  // because counting on 22 nodes at all times doubles the simulation's processes.
  // A test sets top_counting in the model it runs in. The cycle monitors pass it
  // to the store and copy the store's flag into shared_counting of every model.
  // verilator lint_off PROCASSINIT
  bit              top_counting = 0;
  bit              shared_counting = 0;
  // verilator lint_on PROCASSINIT

  // PER NODE
  // Node 0 is the source of the top-level testbench and node n its receiver n.
  // A unit testbench has no node in its paths and counts as node 0. These copies
  // of the store are taken when a measurement stops and when the counts are cleared.
  // verilator lint_off PROCASSINIT
  longint unsigned node_enable_bits[NODES] = '{default: 0};
  longint unsigned node_total_bits[NODES] = '{default: 0};
  longint unsigned node_cycles[NODES] = '{default: 0};
  longint unsigned node_ram_accesses[NODES] = '{default: 0};
  // verilator lint_on PROCASSINIT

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

  function automatic bit counting();
    return top_counting || shared_counting;
  endfunction

  // UPDATES FROM THE MONITORS
  // A site beyond the arrays is counted in the totals only
  function automatic int unsigned register_flops(input string path, input int unsigned node,
                                                 input int unsigned bits);
    return sal_activity_register_flops(parent_of(path), node, bits);
  endfunction

  function automatic void flops_enabled(input int unsigned site, input int unsigned node,
                                        input int unsigned bits);
    sal_activity_flops_enabled(site, node, bits);
  endfunction

  function automatic int unsigned register_ram(input string path, input int unsigned node);
    return sal_activity_register_ram(parent_of(path), node);
  endfunction

  function automatic void ram_used(input int unsigned site, input int unsigned node,
                                   input int unsigned accesses);
    sal_activity_ram_used(site, node, accesses);
  endfunction

  // Only the node's first time base counts its cycles, should a build hold two
  function automatic bit register_timebase(input string path, input int unsigned node);
    return sal_activity_register_timebase(parent_of(path), node) != 0;
  endfunction

  function automatic void node_cycle(input int unsigned node, input bit counts);
    sal_activity_node_cycle(node, int'(counts));
  endfunction

  // Copies the store's per-node counts into this model's arrays
  function automatic void collect();
    for (int unsigned n = 0; n < NODES; n++) begin
      node_enable_bits[n] = sal_activity_node(KIND_ENABLE_BITS, n);
      node_total_bits[n] = sal_activity_node(KIND_TOTAL_BITS, n);
      node_cycles[n] = sal_activity_node(KIND_CYCLES, n);
      node_ram_accesses[n] = sal_activity_node(KIND_RAM_ACCESSES, n);
    end
  endfunction

  // Clears the running counts. The flop inventory in total_bits is kept.
  function automatic void reset_counts();
    sal_activity_reset_counts();
    collect();
  endfunction

  // READ ACCESS
  function automatic longint unsigned read_enable_bits();
    return sal_activity_total(KIND_ENABLE_BITS);
  endfunction

  function automatic longint unsigned read_total_bits();
    return sal_activity_total(KIND_TOTAL_BITS);
  endfunction

  function automatic longint unsigned read_cycles();
    return sal_activity_total(KIND_CYCLES);
  endfunction

  function automatic longint unsigned read_ram_accesses();
    return sal_activity_total(KIND_RAM_ACCESSES);
  endfunction

  // Share of flop bits enabled per cycle, from 0.0 to 1.0
  function automatic real enable_share();
    longint unsigned cycles;
    longint unsigned total_bits;
    cycles = read_cycles();
    total_bits = read_total_bits();
    if (cycles == 0 || total_bits == 0) begin
      return 0.0;
    end
    return real'(read_enable_bits()) / (real'(total_bits) * real'(cycles));
  endfunction

  function automatic real node_enable_share(input int unsigned node);
    if (node_cycles[node] == 0 || node_total_bits[node] == 0) return 0.0;
    return real'(node_enable_bits[node]) / (real'(node_total_bits[node]) * real'(node_cycles[node]));
  endfunction

  function automatic bit in_timebase(input int unsigned site);
    string path;
    string timebase;
    path = sal_activity_flop_path(site);
    for (int unsigned t = 0; t < sal_activity_timebase_sites(); t++) begin
      timebase = sal_activity_timebase_path(t);
      if (sal_activity_timebase_node(t) == sal_activity_flop_node(site) && path.len() >= timebase.len() &&
          path.substr(0, timebase.len() - 1) == timebase &&
          (path.len() == timebase.len() || path[timebase.len()] == ".")) begin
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
    for (int unsigned i = 0; i < sal_activity_flop_sites(); i++) begin
      if (sal_activity_flop_node(i) == node && sal_activity_flop_enables(i) != 0 && !in_timebase(i)) begin
        paths.push_back(sal_activity_flop_path(i));
        counts.push_back(sal_activity_flop_enables(i));
      end
    end
  endfunction

  function automatic void used_rams(input int unsigned node, ref string paths[$],
                                    ref longint unsigned counts[$]);
    paths.delete();
    counts.delete();
    for (int unsigned i = 0; i < sal_activity_ram_sites(); i++) begin
      if (sal_activity_ram_node(i) == node && sal_activity_ram_count(i) != 0) begin
        paths.push_back(sal_activity_ram_path(i));
        counts.push_back(sal_activity_ram_count(i));
      end
    end
  endfunction

endpackage
