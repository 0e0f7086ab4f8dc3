// A leaf finishes from SYNC alone. In group 0 (4,096 ring entries) its link is down
// from mid-burst to past the burst's end, more than a window. In group 1 (512 ring
// entries) its software stops and its uplink fails, so the probes find it paused.
localparam int unsigned SYNC_SWEEP_LENGTH = 256;
localparam int unsigned SYNC_SWEEP_SEGMENTS = 1100;
localparam int unsigned SYNC_SWEEP_CUT = 200;
localparam int unsigned SYNC_SWEEP_LEAF = 2;
localparam int unsigned SYNC_SWEEP_PAUSED_CYCLES = 200 * 96;

// The leaf's software consumes up to stop_at and then waits.
task automatic sync_sweep_consume(input int node, input int unsigned group, input psn_t stop_at);
  psn_t next;
  while (model.consumer[node][group] != stop_at) begin
    wait_cycles(64);
    next = model.prefix[node][group];
    if (psn_before(stop_at, next)) next = stop_at;
    if (next != model.consumer[node][group]) begin
      reg_write(node, group_reg(group, G_DOORBELL), 32'(next));
      model.set_consumer(node, group, next);
    end
  end
endtask

task automatic test_sync_sweep();
  psn_t first[2];
  psn_t limit;
  sal_tb_rule rules[$];
  longint unsigned ended;
  longint unsigned healed;
  int unsigned beyond_before;
  int unsigned beyond_after;
  int unsigned lost;

  setup(2, 64'd1_500_000, 64'd1106);
  start();
  parent_of[1] = 0;
  parent_of[SYNC_SWEEP_LEAF] = 1;
  for (int n = 1; n <= 2; n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'd40);
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end
  consumer_hold[SYNC_SWEEP_LEAF][1] = 1'b1;
  for (int g = 0; g < 2; g++) begin
    first[g] = psn_t'(random.next32());
    receiver_ring_log2 = g == 0 ? 12 : 9;
    open_group(g, first[g], SYNC_SWEEP_LENGTH, 1);
    stream(g, SYNC_SWEEP_SEGMENTS);
  end
  limit = psn_add(first[1], SYNC_SWEEP_CUT + (1 << 9));

  // FAULTS
  fork
    begin
      wait_prefix(SYNC_SWEEP_LEAF, 0, psn_add(first[0], SYNC_SWEEP_CUT));
      rules.push_back(network.add_rule(sal_tb_rule::DROP, 0, SYNC_SWEEP_LEAF, -1, 0, -1, 1, 0));
      rules.push_back(network.add_rule(sal_tb_rule::DROP, SYNC_SWEEP_LEAF, 1, -1, 0, -1, 1, 0));
      model.live[SYNC_SWEEP_LEAF][0] = 1'b0;
    end
    begin
      sync_sweep_consume(SYNC_SWEEP_LEAF, 1, psn_add(first[1], SYNC_SWEEP_CUT));
      rules.push_back(network.add_rule(sal_tb_rule::DROP, SYNC_SWEEP_LEAF, 1, -1, 1, -1, 1, 0));
      model.live[SYNC_SWEEP_LEAF][1] = 1'b0;
    end
  join

  // Both bursts end and the source, acknowledged without the leaf, probes on PARTIAL.
  for (int g = 0; g < 2; g++) begin
    while (model.data_next[g] != target[g] || model.cum_ack[g] != target[g]) wait_cycles(64);
  end
  ended = cycle;
  stat_read(SYNC_SWEEP_LEAF, ST_OUT_OF_WINDOW, beyond_before);
  wait_cycles(SYNC_SWEEP_PAUSED_CYCLES);
  check(model.syncs_between(1, ended, cycle) >= 1, "no probe reached the paused leaf");
  check(model.prefix[SYNC_SWEEP_LEAF][1] == limit, $sformatf("paused leaf completed up to 0x%06x, its limit is 0x%06x",
                                                             model.prefix[SYNC_SWEEP_LEAF][1], limit));
  check(model.lost_records(SYNC_SWEEP_LEAF, 1) == 0, "the paused leaf completed PSNs as LOST");
  check(model.off(0, model.prefix[SYNC_SWEEP_LEAF][0]) < SYNC_SWEEP_CUT + 64,
        "the leaf behind the failed link completed more than it was sent");

  // RECOVERY FROM SYNC
  foreach (rules[i]) network.retire(rules[i]);
  consumer_hold[SYNC_SWEEP_LEAF][1] = 1'b0;
  healed = cycle;
  for (int g = 0; g < 2; g++) begin
    while (model.prefix[SYNC_SWEEP_LEAF][g] != target[g] || !model.settled[g]) begin
      wait_cycles(64);
      if (cycle - healed > 64'd1_000_000) begin
        fail($sformatf("group %0d: the leaf completed only up to 0x%06x of 0x%06x", g,
                       model.prefix[SYNC_SWEEP_LEAF][g], target[g]));
        break;
      end
    end
    model.live[SYNC_SWEEP_LEAF][g] = 1'b1;
    lost = model.lost_records(SYNC_SWEEP_LEAF, g);
    $display("sync_sweep: group %0d finished %0d cycles after healing, %0d LOST, %0d probes", g, cycle - healed,
             lost, model.syncs_between(g, healed, cycle));
    check(model.syncs_between(g, healed, cycle) >= 1, $sformatf("group %0d finished without a probe", g));
    check(lost >= 1, $sformatf("group %0d finished without LOST records", g));
    model.node_check(1, g, 0);
    model.node_check(SYNC_SWEEP_LEAF, g, lost);
  end
  stat_read(SYNC_SWEEP_LEAF, ST_OUT_OF_WINDOW, beyond_after);
  check(beyond_after == beyond_before, $sformatf("SYNC frames counted OUT_OF_WINDOW %0d times",
                                                 beyond_after - beyond_before));
  finish();
endtask
