// Idle activity of both builds with 16 groups open, after traffic.
localparam int unsigned IDLE_LENGTH = 1024;
localparam int unsigned IDLE_SEGMENTS = 24;
localparam int unsigned IDLE_SETTLE_US = 300;    // past ACK_INTERVAL, so that the protocol timers have run out
localparam int unsigned IDLE_WINDOW_US = 300;    // more than one ACK interval
localparam real IDLE_ENABLE_LIMIT = 0.01;
localparam real IDLE_RAM_LIMIT = 1.0;            // accesses per microsecond

// One idle stretch, measured on every node in use
task automatic idle_measure(input string phase);
  int unsigned acks_before[NODES_MAX];
  int unsigned acks_after[NODES_MAX];
  for (int n = 0; n < int'(nodes); n++) stat_read(n, ST_TX_ACK, acks_before[n]);
  wait_cycles(16);
  sal_activity_pkg::top_counting = 1'b1;
  sal_activity_pkg::reset_counts();
  wait_cycles(IDLE_WINDOW_US * CYCLES_PER_US);
  sal_activity_pkg::top_counting = 1'b0;
  wait_cycles(1);
  for (int n = 0; n < int'(nodes); n++) begin
    string paths[$];
    longint unsigned counts[$];
    longint unsigned node_cycles;
    real share;
    real ram_rate;
    node_cycles = sal_activity_pkg::node_cycles[n];
    share = sal_activity_pkg::node_enable_share(n);
    ram_rate = node_cycles == 0 ? 0.0 :
               real'(sal_activity_pkg::node_ram_accesses[n]) * real'(CYCLES_PER_US) / real'(node_cycles);
    $display("idle %s: node %0d (%s) over %0d cycles: %0.4f %% of %0d flop bits enabled per cycle, %0d RAM accesses, %0.4f per us",
             phase, n, n == 0 ? "source" : "receiver", node_cycles, 100.0 * share,
             sal_activity_pkg::node_total_bits[n], sal_activity_pkg::node_ram_accesses[n], ram_rate);
    check(node_cycles >= 64'(IDLE_WINDOW_US * CYCLES_PER_US) - 2,
          $sformatf("idle %s: node %0d counted %0d cycles at its time base", phase, n, node_cycles));
    check(sal_activity_pkg::node_total_bits[n] != 0, $sformatf("idle %s: node %0d has no flop monitored", phase, n));
    check(share < IDLE_ENABLE_LIMIT, $sformatf("idle %s: node %0d enables %0.4f %% of its flop bits per cycle",
                                               phase, n, 100.0 * share));
    check(ram_rate <= IDLE_RAM_LIMIT, $sformatf("idle %s: node %0d makes %0.4f RAM accesses per us", phase, n,
                                                ram_rate));
    sal_activity_pkg::moving_flops(n, paths, counts);
    foreach (paths[i]) $display("idle %s: node %0d flops enabled in %0d cycles outside the time base: %s", phase, n,
                                counts[i], paths[i]);
    check(paths.size() == 0, $sformatf("idle %s: node %0d moves %0d flop instances outside its time base", phase,
                                       n, paths.size()));
    sal_activity_pkg::used_rams(n, paths, counts);
    foreach (paths[i]) $display("idle %s: node %0d RAM accessed %0d times: %s", phase, n, counts[i], paths[i]);
  end
  for (int n = 0; n < int'(nodes); n++) stat_read(n, ST_TX_ACK, acks_after[n]);
  for (int n = 1; n < int'(nodes); n++) begin
    check(acks_after[n] == acks_before[n], $sformatf("idle %s: node %0d sent %0d ACKs", phase, n, acks_after[n] - acks_before[n]));
  end
endtask

task automatic test_idle();
  psn_t first[GROUPS];

  setup(2, 64'd300_000, 64'd7070);
  start();
  parent_of[1] = 0;
  parent_of[2] = 1;

  // TRAFFIC ON 16 GROUPS, THEN NONE
  for (int g = 0; g < GROUPS; g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], IDLE_LENGTH, 1);
  end
  for (int g = 0; g < GROUPS; g++) stream(g, IDLE_SEGMENTS);
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd400_000);
  for (int g = 0; g < GROUPS; g++) model.final_check(g, 0);
  wait_cycles(IDLE_SETTLE_US * CYCLES_PER_US);
  idle_measure("after traffic");

  finish();
endtask
