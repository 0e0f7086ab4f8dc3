// A child's ACK that arrives right behind a burst of DATA acknowledges the whole burst.
// The root's zero-length segments come from the testbench and its only child is virtual.
localparam int unsigned ACK_AFTER_BURST_CHILD = 0;
localparam int unsigned ACK_AFTER_BURST_GAPS = 6;  // ACK released 1 to 6 cycles after the last DATA beat

int unsigned ack_after_burst_ends;  // frames into node 1

task automatic ack_after_burst_monitor();
  ack_after_burst_ends = 0;
  forever begin
    @(posedge clk);
    if (mac_sal_tvalid[1] && mac_sal_tlast[1]) ack_after_burst_ends++;
  end
endtask

task automatic test_ack_after_burst();
  int unsigned bursts[$] = '{7, 8, 10, 14, 18, 20, 21, 24};
  int unsigned counts_before[STATS];
  int unsigned counts_after[STATS];
  int unsigned ends_before;
  int unsigned ignored;
  int unsigned hits;
  int unsigned drops;
  int unsigned dropped;
  logic [31:0] highest;
  longint unsigned released;
  psn_t first;
  psn_t next;

  setup(1, 64'd400_000, 64'd3307);
  start();
  producer_on = 1'b0;
  plan_tree();
  first = psn_t'(random.next32());
  model.set_virtual_child(0, 1, ACK_AFTER_BURST_CHILD);
  network.virtual_ip_ok[virtual_child_ip(ACK_AFTER_BURST_CHILD)] = 1'b1;
  virtual_mask[1] = 8'h1 << ACK_AFTER_BURST_CHILD;
  receiver_ring_log2 = 10;
  receiver_group(1, 0, first, 1'b0);
  source_ring_log2[0] = 10;
  source_group(0, first, 0, 1);
  for (int i = 0; i < 1024; i++) model.ring_write(0, psn_add(first, i), salt_for(0, psn_add(first, i)));
  model.set_producer(0, psn_add(first, 1024));

  // Bursts past four segments can find no receive-buffer slot. The segments
  // dropped there stay missing and complete as LOST once the window moves on.
  model.lost_allowed[1][0] = 1'b1;

  // The child reports the start, so its stored ACK is known.
  network.inject(1, child_frame(1, ACK_AFTER_BURST_CHILD, 0, OPC_ACK, first, '0), 0);
  wait_cycles(1000);
  fork
    ack_after_burst_monitor();
  join_none

  // BURSTS
  // The DATA leave the network model back to back at line rate. The ACK is
  // released a few cycles after the last DATA beat is in. Host memory answers
  // every write after four cycles, so each run of a burst meets the same timing.
  memory[1].set_backpressure(100, 4, 4);
  next = first;
  ignored = 0;
  hits = 0;
  dropped = 0;
  foreach (bursts[b]) for (int unsigned gap = 1; gap <= ACK_AFTER_BURST_GAPS; gap++) begin
    stats_read(1, counts_before);
    ends_before = ack_after_burst_ends;
    for (int i = 0; i < int'(bursts[b]); i++) begin
      model.note_sent(0, psn_add(next, i));
      network.inject(1, source_frame(0, OPC_DATA, psn_add(next, i), '0, 0), 0);
    end
    next = psn_add(next, bursts[b]);
    while (ack_after_burst_ends < ends_before + bursts[b]) @(posedge clk);
    released = cycle;
    network.inject(1, child_frame(1, ACK_AFTER_BURST_CHILD, 0, OPC_ACK, next, '0), longint'(gap));
    wait_cycles(3000);
    stats_read(1, counts_after);
    reg_read(1, group_reg(0, G_STATUS_B), highest);
    drops = counts_after[ST_DROP_NO_BUFFER] - counts_before[ST_DROP_NO_BUFFER];
    dropped += drops;
    $display("ack_after_burst: burst of %0d, ACK %0d cycles behind, %0d dropped for want of a buffer, highest 0x%06x",
             bursts[b], gap, drops, psn_t'(highest));
    checks++;
    if (counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK] != 1) begin
      fail($sformatf("burst of %0d DATA: %0d child ACKs received, expected 1", bursts[b],
                     counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK]));
    end

    // A dropped last segment leaves h below the ACK, which is then rightly ignored.
    if (psn_t'(highest) != next - 1'b1) continue;
    hits++;
    checks++;
    if (counts_after[ST_ACK_IGNORED] != counts_before[ST_ACK_IGNORED]) begin
      ignored++;
      fail($sformatf("burst of %0d DATA: the child's ACK of 0x%06x, released at cycle %0d right behind it, was ignored",
                     bursts[b], next, released + longint'(gap)));
    end
  end
  $display("ack_after_burst: %0d of %0d child ACKs behind a burst whose last DATA was taken were ignored", ignored,
           hits);
  check(model.lost_delivered[1] <= dropped, $sformatf("%0d delivered segments completed LOST, %0d were dropped",
                                                    model.lost_delivered[1], dropped));
  check(hits >= bursts.size(), $sformatf("only %0d bursts ended with their last DATA taken", hits));
  finish();
endtask
