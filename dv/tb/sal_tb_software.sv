// Software model of the top-level testbench: register access, node setup, group configuration and checks.
package sal_tb_software_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_tb_apb_pkg::*;

  // Tests set these through the environment, which lint does not follow
  /* verilator lint_off UNDRIVEN */

  localparam int unsigned INIT_CYCLES_MAX = 300;

  // CLOCK AND RESETS
  // They live here rather than in the environment so that the methods below
  // wait on the very same clock as the tests. A copy of the clock would let
  // the simulator resume its waiters in another order.
  logic clk;
  logic rst_n[NODES_MAX];
  logic model_rst_n[NODES_MAX];  // same reset for the models, which sample it on the clock
  bit   node_on[NODES_MAX];
  event settle;  // 1 ps after each rising clock edge

  // TESTBENCH STATE
  string           test_name;
  int unsigned     receivers;
  int unsigned     nodes;
  longint unsigned watchdog_cycles;
  longint unsigned seed;
  sal_tb_random    random;
  string           pcap_path;
  bit              apb_busy[NODES_MAX];
  bit              init_pending[NODES_MAX];
  longint unsigned reset_release_cycle[NODES_MAX];
  longint unsigned apb_done_cycle[NODES_MAX];
  int unsigned     apb_waits[NODES_MAX];  // wait states of the last access
  logic [15:0]     enable_shadow[NODES_MAX];
  logic [15:0]     join_shadow[NODES_MAX];
  int              parent_of[NODES_MAX];
  int unsigned     level_of[NODES_MAX];
  int unsigned     child_of[NODES_MAX];
  logic [7:0]      virtual_mask[NODES_MAX];  // children played by the testbench
  psn_t            target[GROUPS];
  bit              finished;  // finish() was called
  bit              producer_on;
  bit              consumer_on;
  bit              consumer_hold[NODES_MAX][GROUPS];  // set by tests
  int unsigned     producer_batch;
  int unsigned     source_ring_log2[GROUPS];
  int unsigned     receiver_ring_log2;
  logic [31:0]     salt_epoch[GROUPS];

`ifdef VERILATOR
  import "DPI-C" function void sal_tb_coverage_write();
`endif

  // The environment's tasks call these methods. Verilator copies a module's
  // task into every call, and a class method is compiled once.
  class sal_tb_software;
    sal_tb_apb   apb;
    int unsigned nodes_built;

    function new(virtual sal_tb_apb_if bus, int unsigned built);
      apb = new(bus);
      nodes_built = built;
    endfunction

    // TEST SETUP
    // Sizes the model and network, opens the clocks of the nodes in use and picks
    // the seed, which +SEED=<n> overrides.
    task automatic setup(input int unsigned receiver_count, input longint unsigned watchdog,
                         input longint unsigned default_seed);
      string simulator;
`ifdef VERILATOR
      simulator = "verilator";
`else
      simulator = "sim";
`endif
      if (receiver_count < 1 || receiver_count > nodes_built - 1) begin
        fail($sformatf("test %s asks for %0d receivers, the environment has 1 to %0d", test_name, receiver_count,
                       nodes_built - 1));
        $fatal(1, "TEST FAILED");
      end
      receivers = receiver_count;
      nodes = receiver_count + 1;
      watchdog_cycles = watchdog;
      seed = default_seed;
      if ($value$plusargs("SEED=%d", seed)) $display("seed %0d from the command line", seed);
      $display("test %s: %0d receivers, seed %0d, watchdog at %0d cycles", test_name, receivers, seed,
               watchdog_cycles);
      for (int n = 0; n < int'(nodes_built); n++) node_on[n] = n < int'(nodes);
      random = new(seed);
      model = new(nodes);
      network = new(nodes);
      for (int n = 0; n < int'(nodes); n++) begin
        memory[n] = new(n);
        memory[n].view = model;
        model.memories[n] = memory[n];
      end
      if (!$value$plusargs("PCAP=%s", pcap_path)) begin
        void'($system("mkdir -p build/dv/pcap"));
        pcap_path = $sformatf("build/dv/pcap/%s_%s.pcap", test_name, simulator);
      end
      pcap = new(pcap_path);
    endtask

    // REGISTER ACCESS
    task automatic apb_access(input int node, input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
      while (apb_busy[node]) @(posedge clk);
      apb_busy[node] = 1'b1;
      apb.access(node, write, addr, data, strobe, read_data, error, apb_waits[node]);
      // The count of the edge that ends the access is read once every process of
      // that edge has run, so it is never below the count that another process,
      // such as the MAC monitor, reads at the same edge. The environment marks
      // that point with settle, because a delay in a class method would give the
      // receiver's hierarchical block a delay scheduler, which Verilator refuses.
      @(settle);
      apb_done_cycle[node] = cycle;
      init_pending[node] = 1'b0;
      apb_busy[node] = 1'b0;
    endtask

    task automatic reg_write(input int node, input logic [15:0] addr, input logic [31:0] data);
      logic [31:0] unused;
      bit error;
      apb_access(node, 1'b1, addr, data, 4'hF, unused, error);
      if (error) fail($sformatf("node %0d write of 0x%08x to 0x%03x answered pslverr", node, data, addr));
    endtask

    task automatic reg_read(input int node, input logic [15:0] addr, output logic [31:0] data);
      bit error;
      apb_access(node, 1'b0, addr, 32'h0, 4'h0, data, error);
      if (error) fail($sformatf("node %0d read of 0x%03x answered pslverr", node, addr));
    endtask

    task automatic reg_expect(input int node, input logic [15:0] addr, input logic [31:0] mask,
                              input logic [31:0] expected, input string what);
      logic [31:0] data;
      reg_read(node, addr, data);
      checks++;
      if ((data & mask) != (expected & mask)) begin
        fail($sformatf("node %0d %s: register 0x%03x reads 0x%08x, expected 0x%08x", node, what, addr,
                       data & mask, expected & mask));
      end
    endtask

    task automatic reg_expect_error(input int node, input bit write, input logic [15:0] addr);
      logic [31:0] data;
      bit error;
      apb_access(node, write, addr, 32'hA5A5_5A5A, 4'hF, data, error);
      checks++;
      if (!error) fail($sformatf("node %0d %s of 0x%03x completes without pslverr", node,
                                  write ? "write" : "read", addr));
    endtask

    task automatic stat_read(input int node, input stat_e stat, output int unsigned value);
      logic [31:0] data;
      reg_read(node, stat_reg(stat), data);
      value = data;
    endtask

    task automatic stats_read(input int node, output int unsigned values[STATS]);
      for (int s = 0; s < STATS; s++) begin
        logic [31:0] data;
        reg_read(node, STATS_BASE + 16'(4 * s), data);
        values[s] = data;
      end
    endtask

    task automatic stat_expect(input int node, input stat_e stat, input int unsigned expected);
      int unsigned value;
      stat_read(node, stat, value);
      checks++;
      if (value != expected) begin
        fail($sformatf("node %0d counter %s is %0d, expected %0d", node, stat.name(), value, expected));
      end
    endtask

    // RESET AND INITIALISATION
    // Reset is released on a clock edge and the first access starts in that same cycle.
    task automatic reset_node(input int node, input int unsigned cycles);
      logic [31:0] status;
      longint unsigned released;
      // Software stays off the node's APB port while it is held in reset
      while (apb_busy[node]) @(posedge clk);
      apb_busy[node] = 1'b1;
      @(posedge clk);
      rst_n[node] <= 1'b0;
      model_rst_n[node] <= 1'b0;
      init_pending[node] <= 1'b1;
      repeat (cycles) @(posedge clk);
      rst_n[node] <= 1'b1;
      model_rst_n[node] <= 1'b1;
      released = cycle;
      reset_release_cycle[node] = cycle;
      enable_shadow[node] = '0;
      join_shadow[node] = '0;
      apb_busy[node] = 1'b0;
      reg_read(node, REG_STATUS, status);
      checks++;
      if (status[0] != 1'b1) fail($sformatf("node %0d STATUS reads 0x%08x after its first access", node, status));
      $display("cycle %0d: node %0d initialised, reset released at cycle %0d", cycle, node, released);
      if (cycle - released > 64'(INIT_CYCLES_MAX + 4)) begin
        fail($sformatf("node %0d initialisation took %0d cycles", node, cycle - released));
      end
    endtask

    task automatic node_globals(input int node);
      reg_write(node, REG_NODE_MAC_LO, node_mac(node)[31:0]);
      reg_write(node, REG_NODE_MAC_HI, 32'(node_mac(node)[47:32]));
      reg_write(node, REG_NODE_IP, node_ip(node));
      reg_write(node, REG_IRQ_ENABLE, 32'h7);
    endtask

    // The environment's start() resets the nodes in between these two, because
    // a fork in a class method gives the receiver's hierarchical block a delay
    // scheduler, which Verilator refuses.
    task automatic start_wait();
      if (nodes == 0) begin
        fail("start() called before setup()");
        $fatal(1, "TEST FAILED");
      end
      repeat (5) @(posedge clk);
    endtask

    task automatic start_software();
      for (int n = 0; n < int'(nodes); n++) node_globals(n);
      producer_on = 1'b1;
      consumer_on = 1'b1;
    endtask

    // TREE
    // Levels and child indexes follow parent_of, which a test may change before it
    // configures its groups.
    function automatic void plan_tree();
      int unsigned count[NODES_MAX];
      for (int n = 0; n < NODES_MAX; n++) count[n] = 0;
      for (int n = 1; n < int'(nodes); n++) begin
        level_of[n] = parent_of[n] == 0 ? 1 : level_of[parent_of[n]] + 1;
        child_of[n] = count[parent_of[n]];
        count[parent_of[n]]++;
      end
    endfunction

    function automatic logic [7:0] child_mask_of(input int node);
      logic [7:0] mask;
      mask = virtual_mask[node];
      for (int n = 1; n < int'(nodes); n++) if (parent_of[n] == node) mask[child_of[n]] = 1'b1;
      return mask;
    endfunction

    // GROUP CONFIGURATION
    task automatic group_common(input int node, input int unsigned group, input int unsigned ring_log2,
                                input psn_t start_psn);
      reg_write(node, group_reg(group, G_GROUP_IP), group_ip(group));
      reg_write(node, group_reg(group, G_RING_BASE_LO), ring_base(group)[31:0]);
      reg_write(node, group_reg(group, G_RING_BASE_HI), 32'(ring_base(group)[47:32]));
      reg_write(node, group_reg(group, G_RING_LOG2), 32'(ring_log2));
      reg_write(node, group_reg(group, G_RECORD_BASE_LO), record_base(group)[31:0]);
      reg_write(node, group_reg(group, G_RECORD_BASE_HI), 32'(record_base(group)[47:32]));
      reg_write(node, group_reg(group, G_START_PSN), 32'(start_psn));
      reg_write(node, group_reg(group, G_DOORBELL), 32'(start_psn));
    endtask

    task automatic source_group(input int unsigned group, input psn_t start_psn, input int unsigned length,
                                input int unsigned share);
      group_common(0, group, source_ring_log2[group], start_psn);
      reg_write(0, group_reg(group, G_SEG_LEN), 32'(length));
      reg_write(0, group_reg(group, G_TREE), {4'h0, 4'(share), 24'h0});
      model.ring_log2[0][group] = source_ring_log2[group];
      model.source_enable(group, start_psn, length);
      target[group] = start_psn;
      salt_epoch[group] = random.next32();
      enable_shadow[0][group] = 1'b1;
      reg_write(0, REG_GROUP_ENABLE, 32'(enable_shadow[0]));
    endtask

    task automatic receiver_group(input int node, input int unsigned group, input psn_t start_psn,
                                  input bit join_mode);
      int up;
      up = parent_of[node];
      group_common(node, group, receiver_ring_log2, start_psn);
      reg_write(node, group_reg(group, G_PARENT_IP), node_ip(up));
      reg_write(node, group_reg(group, G_PARENT_MAC_LO), node_mac(up)[31:0]);
      reg_write(node, group_reg(group, G_PARENT_MAC_HI), 32'(node_mac(up)[47:32]));
      reg_write(node, group_reg(group, G_TREE), {8'h0, child_mask_of(node), 4'h0, 4'(level_of[node]), 5'h0,
                                                 3'(child_of[node])});
      for (int n = 1; n < int'(nodes); n++) begin
        if (parent_of[n] == node) reg_write(node, child_reg(group, child_of[n]), node_ip(n));
      end
      for (int c = 0; c < CHILDREN; c++) begin
        if (virtual_mask[node][c]) reg_write(node, child_reg(group, c), virtual_child_ip(c));
      end
      model.ring_log2[node][group] = receiver_ring_log2;
      model.parent[node][group] = up;
      model.child_index[node][group] = child_of[node];
      model.level[node][group] = level_of[node];
      model.receiver_enable(node, group, start_psn, join_mode);
      network.member[group][node] = 1'b1;
      join_shadow[node][group] = join_mode;
      reg_write(node, REG_GROUP_JOIN, 32'(join_shadow[node]));
      enable_shadow[node][group] = 1'b1;
      reg_write(node, REG_GROUP_ENABLE, 32'(enable_shadow[node]));
      model.enable_cycle[node][group] = apb_done_cycle[node];
    endtask

    // Source and every receiver of the tree
    task automatic open_group(input int unsigned group, input psn_t start_psn, input int unsigned length,
                              input int unsigned share);
      plan_tree();
      for (int n = int'(nodes) - 1; n >= 1; n--) receiver_group(n, group, start_psn, 1'b0);
      source_group(group, start_psn, length, share);
    endtask

    task automatic wait_disabled(input int node, input int unsigned group);
      logic [31:0] done;
      int unsigned polls;
      polls = 0;
      do begin
        reg_read(node, REG_GROUP_DISABLE_DONE, done);
        polls++;
        if (polls > 2000) begin
          fail($sformatf("node %0d group %0d never reports its disable done", node, group));
          return;
        end
        repeat (16) @(posedge clk);
      end while (!done[group]);
    endtask

    task automatic close_source_group(input int unsigned group);
      enable_shadow[0][group] = 1'b0;
      reg_write(0, REG_GROUP_ENABLE, 32'(enable_shadow[0]));
      model.source_disable(group, apb_done_cycle[0]);
      wait_disabled(0, group);
    endtask

    task automatic close_receiver_group(input int node, input int unsigned group);
      enable_shadow[node][group] = 1'b0;
      reg_write(node, REG_GROUP_ENABLE, 32'(enable_shadow[node]));
      model.receiver_disable(node, group);
      network.member[group][node] = 1'b0;
      wait_disabled(node, group);
    endtask

    // SOFTWARE: PRODUCER AND CONSUMERS
    function automatic logic [31:0] salt_for(input int unsigned group, input psn_t psn);
      return mix32(salt_epoch[group] ^ 32'(psn) ^ (32'(group) << 26));
    endfunction

    // Fills the next count ring slots of the group and writes its DOORBELL once,
    // for tests that keep the producer off
    task automatic add_segments(input int unsigned group, input int unsigned count);
      psn_t first;
      first = model.producer[group];
      for (int unsigned i = 0; i < count; i++) begin
        model.ring_write(group, psn_add(first, i), salt_for(group, psn_add(first, i)));
      end
      model.set_producer(group, psn_add(first, count));
      target[group] = model.producer[group];
      reg_write(0, group_reg(group, G_DOORBELL), 32'(model.producer[group]));
    endtask

    // One pass of the producer over every group
    task automatic produce();
      for (int g = 0; g < GROUPS; g++) begin
        int unsigned room;
        int unsigned wanted;
        int unsigned count;
        psn_t first;
        if (!model.enabled[g] || !enable_shadow[0][g]) continue;
        first = model.producer[g];
        wanted = psn_offset(first, target[g]);
        if (wanted >= 32'h80_0000) continue;
        // slots before the released PSN are free again
        room = psn_offset(model.released[g], first);
        room = room >= (1 << source_ring_log2[g]) ? 0 : (1 << source_ring_log2[g]) - room;
        count = wanted < room ? wanted : room;
        if (count > producer_batch) count = producer_batch;
        if (count == 0) continue;
        for (int unsigned i = 0; i < count; i++) begin
          model.ring_write(g, psn_add(first, i), salt_for(g, psn_add(first, i)));
        end
        model.set_producer(g, psn_add(first, count));
        reg_write(0, group_reg(g, G_DOORBELL), 32'(psn_add(first, count)));
        if (model.trace) $display("cycle %0d: producer of group %0d at 0x%06x", cycle, g, model.producer[g]);
      end
    endtask

    // One pass of the consumers over every receiver and group
    task automatic consume();
      for (int n = 1; n < int'(nodes); n++) begin
        for (int g = 0; g < GROUPS; g++) begin
          psn_t next;
          if (!model.member[n][g] || !model.based[n][g] || consumer_hold[n][g] || apb_busy[n]) continue;
          next = model.prefix[n][g];
          if (next == model.consumer[n][g]) continue;
          reg_write(n, group_reg(g, G_DOORBELL), 32'(next));
          model.set_consumer(n, g, next);
        end
      end
    endtask

    // WAITING
    function automatic bit group_done(input int unsigned group);
      if (model.data_next[group] != target[group] || model.producer[group] != target[group]) return 1'b0;
      if (model.released[group] != target[group]) return 1'b0;
      for (int n = 1; n < int'(nodes); n++) begin
        if (model.member[n][group] && model.live[n][group] &&
            (!model.based[n][group] || model.prefix[n][group] != target[group])) return 1'b0;
      end
      return 1'b1;
    endfunction

    task automatic wait_done(input int unsigned group, input longint unsigned limit);
      longint unsigned begin_cycle;
      begin_cycle = cycle;
      while (!group_done(group)) begin
        repeat (64) @(posedge clk);
        if (cycle - begin_cycle > limit) begin
          fail($sformatf("group %0d not done after %0d cycles: next 0x%06x target 0x%06x ACK 0x%06x released 0x%06x",
                         group, limit, model.data_next[group], target[group], model.cum_ack[group],
                         model.released[group]));
          return;
        end
      end
    endtask

    // Polls until the PSN is reached, counted from the group's start
    task automatic wait_prefix(input int node, input int unsigned group, input psn_t psn);
      while (model.off(group, model.prefix[node][group]) < model.off(group, psn)) @(posedge clk);
    endtask

    task automatic wait_sent(input int unsigned group, input psn_t psn);
      while (model.off(group, model.data_next[group]) < model.off(group, psn)) @(posedge clk);
    endtask

    task automatic wait_cycles(input int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    // FRAMES BUILT BY THE TESTBENCH
    function automatic sal_tb_frame source_frame(input int unsigned group, input int unsigned opcode, input psn_t psn,
                                                 input bitmap_t bitmap, input int unsigned flags);
      byte unsigned payload[$];
      logic [127:0] beat;
      if (opcode == OPC_DATA || opcode == OPC_REPAIR) begin
        for (int unsigned i = 0; i < model.seg_len[group]; i++) begin
          if (i % 16 == 0) beat = payload_beat(model.salt_of[model.key_group(group, psn)], group, psn, i / 16);
          payload.push_back(beat[8*(i%16)+:8]);
        end
      end
      return sal_tb_frame::build(node_mac(0), mcast_mac(group_ip(group)), node_ip(0), group_ip(group),
                                 UDP_PORT_DEFAULT, 8'd64, opcode, flags, group, 0, 0, psn, bitmap, payload);
    endfunction

    function automatic sal_tb_frame child_frame(input int node, input int unsigned child, input int unsigned group,
                                                input int unsigned opcode, input psn_t psn, input bitmap_t bitmap);
      byte unsigned payload[$];
      return sal_tb_frame::build(node_mac(32'(NODES_MAX) + child), node_mac(node), virtual_child_ip(child),
                                 node_ip(node), UDP_PORT_DEFAULT, 8'd64, opcode, 0, group, child,
                                 level_of[node] + 1, psn, bitmap, payload);
    endfunction

    // COUNTER CHECKS
    // Only between runs: the model's tallies and the counters must both be at rest.
    task automatic clear_stats();
      for (int n = 0; n < int'(nodes); n++) begin
        reg_write(n, REG_STATS_CLEAR, 32'h1);
        for (int op = 0; op < 8; op++) begin
          model.sent[n][op] = 0;
          model.received[n][op] = 0;
        end
        model.dropped_group[n] = 0;
      end
    endtask

    // Frame counters match the model and no drop, loss or error counter moved. With
    // buffer drops allowed, segments that found no receive-buffer slot are not taken
    // and are repaired, so only the sum of taken and dropped segments is exact.
    task automatic expect_clean(input int node, input bit buffer_drops = 1'b0);
      int unsigned values[STATS];
      stats_read(node, values);
      if (buffer_drops) begin
        checks++;
        if (values[ST_RX_DATA] + values[ST_RX_REPAIR] + values[ST_DROP_NO_BUFFER] !=
            model.received[node][OPC_DATA] + model.received[node][OPC_REPAIR]) begin
          fail($sformatf("node %0d took %0d DATA, %0d REPAIR and dropped %0d for want of room, %0d were delivered",
                         node, values[ST_RX_DATA], values[ST_RX_REPAIR], values[ST_DROP_NO_BUFFER],
                         model.received[node][OPC_DATA] + model.received[node][OPC_REPAIR]));
        end
      end
      for (int s = 0; s < STATS; s++) begin
        int unsigned expected;
        stat_e stat;
        stat = stat_e'(s);
        expected = 0;
        // keepalive ACKs repeat the last value, which the source counts as old
        if (stat == ST_ACK_OLD) continue;
        if (buffer_drops && (stat == ST_RX_DATA || stat == ST_RX_REPAIR || stat == ST_DROP_NO_BUFFER ||
                             stat == ST_DUPLICATE || stat == ST_REPAIR_HELD)) continue;
        if (s <= int'(ST_TX_SYNC)) expected = model.sent[node][s+1];
        else if (s <= int'(ST_RX_SYNC)) expected = model.received[node][s-int'(ST_RX_DATA)+1];
        else if (stat == ST_DROP_GROUP) expected = model.dropped_group[node];
        else if (stat == ST_NACK_SENT || stat == ST_NACK_FORWARDED || stat == ST_NACK_ABSORBED) continue;
        checks++;
        if (values[s] != expected) begin
          fail($sformatf("node %0d counter %s is %0d, expected %0d", node, stat.name(), values[s], expected));
        end
      end
    endtask

    // END OF TEST
    task automatic finish();
      string command;
      int status;
      wait_cycles(200);
      network.report();
      for (int n = 0; n < int'(nodes); n++) begin
        checks++;
        if (network.overflow_drops[n] != 0 && !network.overflow_allowed) begin
          fail($sformatf("the queue of port %0d overflowed %0d times", n, network.overflow_drops[n]));
        end
      end
      for (int n = 0; n < int'(nodes); n++) begin
        $display("node %0d: %0d OK records (%0d by repair), %0d LOST, peak %0d reads and %0d writes open", n,
                 model.records_ok[n], model.records_repair[n], model.records_lost[n], memory[n].peak_reads,
                 memory[n].peak_writes);
      end
      if (model.records_old_run != 0) begin
        $display("%0d completion records of disabled groups written after their address was taken",
                 model.records_old_run);
      end
      pcap.close();
      command = $sformatf("scripts/pcap_check.py %s", pcap_path);
      status = $system(command);
      checks++;
      if (status != 0) fail($sformatf("capture check failed (exit %0d): %s", status, command));
      $display("%0d checks passed, %0d failed", checks - errors, errors);
      if (errors != 0) $fatal(1, "TEST FAILED");
      $display("TEST PASSED");
      finished = 1'b1;
`ifdef VERILATOR
      sal_tb_coverage_write();
`endif
      $finish;
    endtask
  endclass

  /* verilator lint_on UNDRIVEN */

endpackage
