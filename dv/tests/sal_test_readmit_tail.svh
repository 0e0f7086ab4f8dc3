// The message model's counterexample: a level-2 aggregator is reset under traffic
// and dropped by the root, rejoins, and alone loses the last DATA of the burst.
localparam int unsigned READMIT_TAIL_LENGTH = 512;
localparam int unsigned READMIT_TAIL_FIRST_BURST = 300;
localparam int unsigned READMIT_TAIL_SECOND_BURST = 60;
localparam int unsigned READMIT_TAIL_AGGR = 3;
localparam int unsigned READMIT_TAIL_LEAF = 4;
localparam int unsigned READMIT_TAIL_RESET_CYCLES = 300 * 96;  // well past two missed ACK intervals
localparam int unsigned READMIT_TAIL_IDLE_CYCLES = 500 * 96;

task automatic test_readmit_tail();
  psn_t first;
  psn_t last_psn;
  longint unsigned settled;
  longint unsigned full_ack;
  int unsigned probes;
  int unsigned value;
  sal_tb_rule uplink;

  setup(4, 64'd1_000_000, 64'd1108);
  start();

  // root 1 with leaf 2 and aggregator 3, and leaf 4 under aggregator 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 3;
  for (int n = 1; n <= 4; n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'd40);
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end
  first = psn_t'(random.next32());
  open_group(0, first, READMIT_TAIL_LENGTH, 1);
  stream(0, READMIT_TAIL_FIRST_BURST);
  wait_prefix(READMIT_TAIL_AGGR, 0, psn_add(first, 100));

  // RESET OF THE AGGREGATOR
  // Its leaf keeps receiving but has no path to the root meanwhile. The aggregator's
  // uplink stays cut until the source is fully acknowledged without it, so that its
  // first ACK after the loss finds the root's reported minimum ahead of it.
  uplink = network.add_rule(sal_tb_rule::DROP, READMIT_TAIL_AGGR, 1, -1, 0, -1, 1, 0);
  fork
    reset_node(READMIT_TAIL_AGGR, READMIT_TAIL_RESET_CYCLES);
  join_none
  wait_cycles(2);
  model.receiver_disable(READMIT_TAIL_AGGR, 0);
  network.member[0][READMIT_TAIL_AGGR] = 1'b0;
  model.live[READMIT_TAIL_LEAF][0] = 1'b0;
  wait fork;
  model.live[READMIT_TAIL_AGGR][0] = 1'b0;
  stat_read(1, ST_CHILD_DROP, value);
  check(value >= 1, "the root never dropped the aggregator in reset");

  // REJOIN AND LOSS OF THE LAST DATA AT THE AGGREGATOR ONLY
  node_globals(READMIT_TAIL_AGGR);
  receiver_group(READMIT_TAIL_AGGR, 0, model.data_next[0], 1'b1);
  last_psn = psn_add(first, READMIT_TAIL_FIRST_BURST + READMIT_TAIL_SECOND_BURST - 1);
  void'(network.add_rule(sal_tb_rule::DROP, 0, READMIT_TAIL_AGGR, OPC_DATA, 0, longint'(last_psn), 1, 1));
  stream(0, READMIT_TAIL_SECOND_BURST);
  wait_sent(0, last_psn + 1'b1);

  // The source is fully acknowledged without the aggregator and keeps probing on PARTIAL.
  full_ack = cycle;
  while (model.cum_ack[0] != last_psn + 1'b1) begin
    wait_cycles(64);
    if (cycle - full_ack > 64'd500_000) begin
      fail("the source was never fully acknowledged without the aggregator");
      break;
    end
  end
  full_ack = cycle;
  check(model.based[READMIT_TAIL_AGGR][0], "the aggregator never rejoined");
  $display("readmit_tail: aggregator joined at 0x%06x, source fully acknowledged at 0x%06x",
           model.base[READMIT_TAIL_AGGR][0], model.cum_ack[0]);
  network.retire(uplink);
  while (model.prefix[READMIT_TAIL_AGGR][0] != last_psn + 1'b1) begin
    wait_cycles(64);
    if (cycle - full_ack > 64'd1_000_000) begin
      fail($sformatf("the aggregator never completed PSN 0x%06x", last_psn));
      break;
    end
  end
  probes = model.syncs_between(0, full_ack, cycle);
  $display("readmit_tail: source fully acknowledged, %0d probes before the aggregator completed, %0d PARTIAL ACKs",
           probes, model.partial_acks[0]);
  check(model.partial_acks[0] >= 1, "the root never carried PARTIAL");
  check(probes >= 1, "the aggregator completed the last PSN without a probe");
  check(readmit_tail_status(READMIT_TAIL_AGGR, last_psn) == 2, "the aggregator did not complete the last PSN as LOST");

  // PARTIAL clears and the probes stop
  settled = cycle;
  while (!model.settled[0]) begin
    wait_cycles(64);
    if (cycle - settled > 64'd500_000) begin
      fail("the root's ACK never cleared PARTIAL");
      break;
    end
  end
  settled = cycle;
  wait_cycles(READMIT_TAIL_IDLE_CYCLES);
  probes = model.syncs_between(0, settled + model.SOURCE_GRACE_CYCLES, cycle);
  check(probes == 0, $sformatf("%0d probes in 500 us after the root cleared PARTIAL", probes));
  model.live[READMIT_TAIL_AGGR][0] = 1'b1;
  model.live[READMIT_TAIL_LEAF][0] = 1'b1;
  for (int n = 1; n <= 4; n++) model.node_check(n, 0, n == READMIT_TAIL_AGGR ? 1 : 0);
  finish();
endtask

function automatic int unsigned readmit_tail_status(input int node, input psn_t psn);
  longint unsigned key;
  key = model.key_node(node, 0, psn);
  return model.record_status.exists(key) ? 32'(model.record_status[key]) : 0;
endfunction
