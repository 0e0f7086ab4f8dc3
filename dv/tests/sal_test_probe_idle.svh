// Tail probes after a drop: once a dropped leaf is readmitted and counted the
// group goes idle and probing stops; a leaf that stays off draws probes no more
// often than the backed-off interval.
localparam int unsigned PROBE_IDLE_LENGTH = 256;
localparam int unsigned PROBE_IDLE_QUIET = 1000 * 96;
localparam int unsigned PROBE_IDLE_TAIL_US = 1;       // backs off to 256 us on PARTIAL alone
localparam int unsigned PROBE_IDLE_BACKOFF = 256;
localparam int unsigned PROBE_IDLE_WATCH = 1200 * 96;

task automatic probe_idle_readmitted(input psn_t first);
  sal_tb_rule uplink;
  longint unsigned settled;
  int unsigned probes;

  stream(0, 300);
  wait_prefix(2, 0, psn_add(first, 100));
  uplink = network.add_rule(sal_tb_rule::DROP, 2, 1, -1, 0, -1, 1, 0);
  model.live[2][0] = 1'b0;
  wait_cycles(300 * CYCLES_PER_US);
  network.retire(uplink);
  wait_done(0, 64'd500_000);
  settled = cycle;
  while (!model.settled[0]) begin
    wait_cycles(64);
    if (cycle - settled > 64'd500_000) begin
      fail("the root's ACK never cleared PARTIAL after the leaf was readmitted");
      break;
    end
  end
  model.live[2][0] = 1'b1;
  settled = cycle;
  wait_cycles(PROBE_IDLE_QUIET);
  probes = model.syncs_between(0, settled + model.SOURCE_GRACE_CYCLES, cycle);
  $display("probe_idle: %0d probes in %0d cycles of idle after the readmitted leaf was counted", probes,
           cycle - settled);
  check(probes == 0, $sformatf("%0d tail probes while the group was idle and fully counted", probes));
  model.final_check(0, 0);
endtask

// The short interval is set once the group is fully acknowledged, so that no probe
// can overtake DATA still being fetched. The first two probes after it may follow
// the old interval.
task automatic probe_idle_leaf_off();
  sal_tb_rule uplink;
  longint unsigned changed;
  longint unsigned syncs[$];
  longint unsigned cap;
  longint unsigned gap;
  int unsigned saturated;

  uplink = network.add_rule(sal_tb_rule::DROP, 3, 1, -1, 0, -1, 1, 0);
  model.live[3][0] = 1'b0;
  stream(0, 200);
  wait_done(0, 64'd500_000);
  while (model.cum_ack[0] != target[0]) wait_cycles(64);
  reg_write(0, REG_TAIL_INTERVAL, 32'(PROBE_IDLE_TAIL_US));
  model.tail_interval_us = PROBE_IDLE_TAIL_US;
  cap = 64'(PROBE_IDLE_BACKOFF * PROBE_IDLE_TAIL_US) * CYCLES_PER_US;
  changed = cycle;
  wait_cycles(PROBE_IDLE_WATCH);
  check(model.root_partial[0], "the root cleared PARTIAL while a leaf stays dropped");

  // GAPS BETWEEN PROBES
  // They double up to the cap and then stay there.
  foreach (model.sync_cycle_log[i]) begin
    if (model.sync_group_log[i] == 0 && model.sync_cycle_log[i] >= changed) syncs.push_back(model.sync_cycle_log[i]);
  end
  saturated = 0;
  for (int i = 2; i < syncs.size(); i++) begin
    gap = syncs[i] - syncs[i-1];
    $display("probe_idle: probe %0d after %0d cycles", i, gap);
    if (gap + model.TIMER_SLACK_CYCLES >= cap) saturated++;
    if (i >= 3 && gap + model.TIMER_SLACK_CYCLES < syncs[i-1] - syncs[i-2]) begin
      fail($sformatf("probe interval shrank from %0d to %0d cycles with the leaf still off", syncs[i-1] - syncs[i-2],
                     gap));
    end
    if (gap > cap + model.TIMER_SLACK_CYCLES) begin
      fail($sformatf("probe interval %0d cycles, beyond %0d times TAIL_INTERVAL", gap, PROBE_IDLE_BACKOFF));
    end
  end
  check(syncs.size() >= 5, $sformatf("only %0d probes in %0d cycles with a leaf off", syncs.size(), cycle - changed));
  check(saturated >= 2, $sformatf("the probe interval reached %0d times TAIL_INTERVAL only %0d times",
                                  PROBE_IDLE_BACKOFF, saturated));
  network.retire(uplink);
endtask

task automatic test_probe_idle();
  psn_t first;
  setup(3, 64'd1_000_000, 64'd1107);
  start();
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  for (int n = 1; n <= 3; n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'd40);
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end
  first = psn_t'(random.next32());
  open_group(0, first, PROBE_IDLE_LENGTH, 1);
  probe_idle_readmitted(first);
  probe_idle_leaf_off();
  finish();
endtask
