// A leaf with a 512-entry ring whose software stops at PSN 1000 loses its uplink
// and is dropped by the root, and the source runs on. The leaf must refuse every
// PSN at or beyond its ring limit and never overwrite a segment not yet consumed.
localparam int unsigned RING_LIMIT_LENGTH = 256;
localparam int unsigned RING_LIMIT_SEGMENTS = 2400;
localparam int unsigned RING_LIMIT_PAUSE = 1000;
localparam int unsigned RING_LIMIT_RESUME = 1900;  // the source has sent this far when software resumes
localparam int unsigned RING_LIMIT_LEAF = 2;

// The leaf's software consumes up to stop_at and then waits.
task automatic ring_limit_consume(input int node, input psn_t stop_at);
  psn_t next;
  while (model.consumer[node][0] != stop_at) begin
    wait_cycles(64);
    next = model.prefix[node][0];
    if (psn_before(stop_at, next)) next = stop_at;
    if (next != model.consumer[node][0]) begin
      reg_write(node, group_reg(0, G_DOORBELL), 32'(next));
      model.set_consumer(node, 0, next);
    end
  end
endtask

task automatic test_ring_limit();
  psn_t first;
  psn_t pause_psn;
  psn_t limit;
  longint unsigned resumed;
  sal_tb_rule uplink;
  int unsigned refused;
  int unsigned beyond;
  int unsigned lost;
  int unsigned no_buffer;

  setup(2, 64'd2_500_000, 64'd1102);
  start();
  parent_of[1] = 0;
  parent_of[RING_LIMIT_LEAF] = 1;
  for (int n = 1; n <= 2; n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'd40);
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end

  // The leaf has 512 ring entries, the root 1024.
  first = psn_t'(random.next32());
  pause_psn = psn_add(first, RING_LIMIT_PAUSE);
  limit = pause_psn + psn_t'(1 << 9);
  consumer_hold[RING_LIMIT_LEAF][0] = 1'b1;
  plan_tree();
  receiver_ring_log2 = 9;
  receiver_group(RING_LIMIT_LEAF, 0, first, 1'b0);
  receiver_ring_log2 = 10;
  receiver_group(1, 0, first, 1'b0);
  source_group(0, first, RING_LIMIT_LENGTH, 1);
  stream(0, RING_LIMIT_SEGMENTS);

  // PAUSE AND UPLINK FAILURE
  ring_limit_consume(RING_LIMIT_LEAF, pause_psn);
  uplink = network.add_rule(sal_tb_rule::DROP, RING_LIMIT_LEAF, 1, -1, 0, -1, 1, 0);
  model.live[RING_LIMIT_LEAF][0] = 1'b0;
  $display("ring_limit: leaf paused at 0x%06x, ring limit 0x%06x, uplink cut", pause_psn, limit);

  // The source runs on past the limit once the root has dropped the leaf.
  wait_sent(0, psn_add(first, RING_LIMIT_RESUME));
  wait_cycles(20 * CYCLES_PER_US);
  check(model.prefix[RING_LIMIT_LEAF][0] == limit, $sformatf("paused leaf completed up to 0x%06x, its limit is 0x%06x",
                                                             model.prefix[RING_LIMIT_LEAF][0], limit));
  stat_read(RING_LIMIT_LEAF, ST_RING_FULL, refused);
  stat_read(RING_LIMIT_LEAF, ST_LOST, lost);
  $display("ring_limit: %0d segments refused at the limit, %0d LOST while paused", refused, lost);
  check(refused >= 1, "no segment was refused at the ring limit");
  check(lost == 0, $sformatf("the paused leaf completed %0d PSNs as LOST with nothing missing before its limit", lost));
  stat_expect(1, ST_CHILD_DROP, 1);

  // RESUME
  // Software consumes again and the uplink heals while DATA still flows, so the
  // leaf sweeps on later segments as its limit moves.
  // Writing the swept LOST records can fill the receive buffer, and a segment
  // dropped there completes as LOST once its release is confirmed.
  model.lost_allowed[RING_LIMIT_LEAF][0] = 1'b1;
  consumer_hold[RING_LIMIT_LEAF][0] = 1'b0;
  network.retire(uplink);
  resumed = cycle;
  wait_sent(0, psn_add(first, RING_LIMIT_SEGMENTS));
  while (model.prefix[RING_LIMIT_LEAF][0] != model.data_next[0] || !model.settled[0]) begin
    wait_cycles(64);
    if (cycle - resumed > 64'd1_500_000) begin
      fail($sformatf("the leaf completed only up to 0x%06x of 0x%06x after it resumed",
                     model.prefix[RING_LIMIT_LEAF][0], model.data_next[0]));
      break;
    end
  end
  model.live[RING_LIMIT_LEAF][0] = 1'b1;
  wait_done(0, 64'd200_000);
  stat_read(RING_LIMIT_LEAF, ST_OUT_OF_WINDOW, beyond);
  lost = model.lost_records(RING_LIMIT_LEAF, 0);
  $display("ring_limit: leaf caught up %0d cycles after it resumed, %0d LOST, %0d segments beyond its window",
           cycle - resumed, lost, beyond);
  check(lost >= 1, "the leaf caught up without a LOST record for the segments it refused");
  stat_read(RING_LIMIT_LEAF, ST_DROP_NO_BUFFER, no_buffer);
  check(model.lost_delivered[RING_LIMIT_LEAF] <= no_buffer,
        $sformatf("%0d delivered segments completed LOST, only %0d were dropped for want of a buffer",
                  model.lost_delivered[RING_LIMIT_LEAF], no_buffer));
  check(model.partial_acks[0] >= 1, "the root never carried PARTIAL while the leaf was dropped");
  model.node_check(1, 0, 0);
  model.node_check(RING_LIMIT_LEAF, 0, lost);
  finish();
endtask
