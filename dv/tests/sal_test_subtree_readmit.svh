// An aggregator and its two leaves sit behind one port that fails until the
// source has sent one and a half windows past the cut. After recovery the subtree
// must count again, so a later loss at one of its leaves is repaired and not
// answered RELEASED.
localparam int unsigned SUBTREE_READMIT_LENGTH = 256;
localparam int unsigned SUBTREE_READMIT_MISSED = WINDOW_PSNS * 3 / 2;
localparam int unsigned SUBTREE_READMIT_AGGR = 2;
localparam int unsigned SUBTREE_READMIT_LEAF = 4;

function automatic bit subtree_readmit_behind(input int node);
  return node == 2 || node == 4 || node == 5;
endfunction

task automatic test_subtree_readmit();
  psn_t first;
  psn_t late_loss;
  longint unsigned healed;
  longint unsigned key;
  sal_tb_rule rules[$];
  int unsigned released_before;
  int unsigned released_after;
  int unsigned value;

  setup(6, 64'd1_500_000, 64'd1105);
  start();

  // root 1, aggregators 2 and 3, leaves 4 and 5 under 2, leaf 6 under 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 2;
  parent_of[5] = 2;
  parent_of[6] = 3;
  for (int n = 1; n <= 6; n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'd40);
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end
  first = psn_t'(random.next32());
  open_group(0, first, SUBTREE_READMIT_LENGTH, 1);
  stream(0, 200);
  wait_done(0, 64'd300_000);

  // OUTAGE
  // Group frames do not reach the subtree and the aggregator's uplink is cut;
  // frames inside the subtree still flow.
  for (int n = 1; n <= 6; n++) begin
    if (!subtree_readmit_behind(n)) continue;
    rules.push_back(network.add_rule(sal_tb_rule::DROP, 0, n, -1, 0, -1, 1, 0));
    model.live[n][0] = 1'b0;
    // Writing the swept LOST records can fill the receive buffer, and a segment
    // dropped there completes as LOST once its release is confirmed.
    model.lost_allowed[n][0] = 1'b1;
  end
  rules.push_back(network.add_rule(sal_tb_rule::DROP, SUBTREE_READMIT_AGGR, 1, -1, 0, -1, 1, 0));
  stream(0, SUBTREE_READMIT_MISSED + 400);
  wait_sent(0, model.data_next[0] + psn_t'(SUBTREE_READMIT_MISSED));
  foreach (rules[i]) network.retire(rules[i]);
  healed = cycle;
  stat_read(1, ST_CHILD_DROP, value);
  $display("subtree_readmit: port healed at next PSN 0x%06x, the root dropped %0d inputs", model.data_next[0], value);
  check(value >= 1, "the root never dropped the failed subtree");

  // RECOVERY
  // The rest of the data drives the subtree past its window; it counts again once
  // PARTIAL clears.
  while (!model.settled[0] || model.data_next[0] != target[0] || model.prefix[2][0] != target[0] ||
         model.prefix[4][0] != target[0] || model.prefix[5][0] != target[0]) begin
    wait_cycles(64);
    if (cycle - healed > 64'd1_000_000) begin
      fail($sformatf("the subtree did not catch up: aggregator 0x%06x, leaves 0x%06x and 0x%06x, target 0x%06x",
                     model.prefix[2][0], model.prefix[4][0], model.prefix[5][0], target[0]));
      break;
    end
  end
  for (int n = 1; n <= 6; n++) begin
    int unsigned no_buffer;
    model.live[n][0] = 1'b1;
    model.lost_allowed[n][0] = 1'b0;
    stat_read(n, ST_DROP_NO_BUFFER, no_buffer);
    check(model.lost_delivered[n] <= no_buffer, $sformatf("node %0d: %0d delivered segments completed LOST, %0d dropped for want of a buffer",
                                                          n, model.lost_delivered[n], no_buffer));
  end
  wait_done(0, 64'd200_000);
  stat_read(1, ST_CHILD_READMIT, value);
  $display("subtree_readmit: subtree caught up %0d cycles after the port healed, root readmitted %0d inputs",
           cycle - healed, value);
  check(value >= 1, "the root never readmitted the subtree");

  // LATER LOSS AT A LEAF OF THE SUBTREE
  stat_read(0, ST_RELEASED_ERROR, released_before);
  late_loss = psn_add(model.data_next[0], 10);
  void'(network.add_rule(sal_tb_rule::DROP, 0, SUBTREE_READMIT_LEAF, OPC_DATA, 0, longint'(late_loss), 1, 1));
  stream(0, 100);
  wait_done(0, 64'd500_000);
  stat_read(0, ST_RELEASED_ERROR, released_after);
  key = model.key_node(SUBTREE_READMIT_LEAF, 0, late_loss);
  check(model.record_status.exists(key) && model.record_status[key] == 8'd1 && model.delivered.exists(key) &&
        model.delivered[key][1], $sformatf("leaf %0d did not complete PSN 0x%06x by REPAIR", SUBTREE_READMIT_LEAF,
                                           late_loss));
  check(released_after == released_before, $sformatf("the source answered %0d NACKs RELEASED after recovery",
                                                     released_after - released_before));
  for (int n = 1; n <= 6; n++) begin
    if (subtree_readmit_behind(n)) model.node_check(n, 0, model.lost_records(n, 0));
    else model.node_check(n, 0, 0);
  end
  finish();
endtask
