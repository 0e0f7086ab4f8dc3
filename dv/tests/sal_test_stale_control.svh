// A CONFIRM with RELEASED and a tail probe of group 4 wait behind a frame of
// group 9 that the source's MAC holds back. Group 4 is then disabled and
// enabled again at the same START_PSN before the MAC lets go, and later a read
// error stops the group in the same position. Neither control frame of the old
// run may leave, so the reference model fails any CONFIRM or SYNC that does.
localparam int unsigned STALE_CONTROL_GROUP = 4;
localparam int unsigned STALE_CONTROL_BLOCKER = 9;
localparam int unsigned STALE_CONTROL_LENGTH = 64;
localparam int unsigned STALE_CONTROL_SENT = 40;
localparam int unsigned STALE_CONTROL_HELD = 20;
localparam int unsigned STALE_CONTROL_NACKED = 5;
localparam int unsigned STALE_CONTROL_QUEUED = 40;

int unsigned stale_control_sent;

// Source frames of the group from a point of the log on, by opcode
function automatic int unsigned stale_control_count(input int unsigned mark, input int opcode);
  int unsigned count;
  count = 0;
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    if (network.sent_log[i].src_node == 0 && int'(network.sent_log[i].opcode()) == opcode &&
        network.sent_log[i].group() == STALE_CONTROL_GROUP) begin
      count++;
      $display("stale_control: cycle %0d source sends %s", network.sent_log[i].ready_cycle,
               network.sent_log[i].describe());
    end
  end
  return count;
endfunction

// The run of group 4 up to the point where the MAC stops: 40 DATA sent, an
// ACK of S + 20 held by the leaf's consumer, a frame of group 9 waiting on
// the MAC and a NACK of the released PSN S + 5 taken.
task automatic stale_control_setup(input psn_t first, input int unsigned queued,
                                   input int unsigned probe_wait);
  byte unsigned empty[$];
  bitmap_t asked;
  plan_tree();
  consumer_hold[1][STALE_CONTROL_GROUP] = 1'b1;
  receiver_group(1, STALE_CONTROL_GROUP, first, 1'b0);
  reg_write(1, group_reg(STALE_CONTROL_GROUP, G_DOORBELL), 32'(first + psn_t'(STALE_CONTROL_HELD)));
  model.set_consumer(1, STALE_CONTROL_GROUP, first + psn_t'(STALE_CONTROL_HELD));
  source_group(STALE_CONTROL_GROUP, first, STALE_CONTROL_LENGTH, 1);
  stream(STALE_CONTROL_GROUP, STALE_CONTROL_SENT);
  wait_sent(STALE_CONTROL_GROUP, first + psn_t'(STALE_CONTROL_SENT));
  $display("stale_control: cycle %0d group %0d sent up to 0x%06x", cycle, STALE_CONTROL_GROUP,
           model.data_next[STALE_CONTROL_GROUP]);
  while (model.cum_ack[STALE_CONTROL_GROUP] != first + psn_t'(STALE_CONTROL_HELD)) @(posedge clk);

  // The MAC holds tready low under a DATA of group 9. For a long hold group 9
  // keeps segments queued, so that its own tail timer stays off.
  mac_ready_percent[0] = 0;
  stream(STALE_CONTROL_BLOCKER, queued);
  while (!sal_mac_tvalid[0]) @(posedge clk);
  $display("stale_control: cycle %0d the MAC holds a frame", cycle);

  asked = bitmap_t'(1) << STALE_CONTROL_NACKED;
  network.inject(0, sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT,
                                        8'd64, OPC_NACK, 0, STALE_CONTROL_GROUP, child_of[1], level_of[1], first,
                                        asked, empty), 0);
  wait_cycles(300);
  stat_expect(0, ST_RELEASED_ERROR, stale_control_sent + 1);
  stale_control_sent++;

  // Long enough for the tail timer to ask for a SYNC as well
  wait_cycles(probe_wait);
endtask

// Group 4 sends 40 DATA with its ACK held at S + 20, so that its tail timer
// runs, and the cycle its last DATA started is returned.
task automatic stale_control_probe_run(input psn_t first, output longint unsigned last_data);
  plan_tree();
  consumer_hold[1][STALE_CONTROL_GROUP] = 1'b1;
  receiver_group(1, STALE_CONTROL_GROUP, first, 1'b0);
  reg_write(1, group_reg(STALE_CONTROL_GROUP, G_DOORBELL), 32'(first + psn_t'(STALE_CONTROL_HELD)));
  model.set_consumer(1, STALE_CONTROL_GROUP, first + psn_t'(STALE_CONTROL_HELD));
  source_group(STALE_CONTROL_GROUP, first, STALE_CONTROL_LENGTH, 1);
  stream(STALE_CONTROL_GROUP, STALE_CONTROL_SENT);
  wait_sent(STALE_CONTROL_GROUP, first + psn_t'(STALE_CONTROL_SENT));
  last_data = model.data_cycle[STALE_CONTROL_GROUP];
endtask

task automatic stale_control_probe_close();
  close_source_group(STALE_CONTROL_GROUP);
  close_receiver_group(1, STALE_CONTROL_GROUP);
  consumer_hold[1][STALE_CONTROL_GROUP] = 1'b0;
endtask

// End cycle of the first SYNC of the group in the log from the mark on, or 0
function automatic longint unsigned stale_control_sync_end(input int unsigned mark);
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    if (network.sent_log[i].src_node == 0 && network.sent_log[i].opcode() == OPC_SYNC &&
        network.sent_log[i].group() == STALE_CONTROL_GROUP) begin
      return network.sent_log[i].ready_cycle;
    end
  end
  return 0;
endfunction

// TAIL PROBE AT THE DISABLE
// The tail timer counts 1 us ticks from the group's last DATA. With a fixed
// read latency a first run finds when its SYNC leaves, and the tick phase
// from that. Each later run disables the group a little before the predicted
// SYNC and enables it again at the same START_PSN. The reference model fails
// a SYNC that starts after the disable or carries the old run's PSN.
localparam int unsigned STALE_CONTROL_PROBE_TRIALS = 16;

task automatic stale_control_probe();
  psn_t first;
  longint unsigned last_data;
  longint unsigned sync_end;
  longint unsigned delta;
  longint unsigned predicted;
  longint unsigned phase;
  longint unsigned tick;
  int unsigned mark;

  tick = 64'(CYCLES_PER_US);
  memory[0].set_backpressure(100, 8, 8);
  first = block_base(psn_t'(random.next32()));
  mark = network.sent_log.size();
  stale_control_probe_run(first, last_data);
  while (stale_control_sync_end(mark) == 0 && cycle < last_data + 64'd20_000) @(posedge clk);
  sync_end = stale_control_sync_end(mark);
  if (sync_end == 0) begin
    fail($sformatf("group %0d sent no tail probe with its ACK held", STALE_CONTROL_GROUP));
    return;
  end
  delta = sync_end - last_data;
  phase = sync_end % tick;
  $display("stale_control: tail probe ends %0d cycles after the last DATA, at phase %0d of the tick", delta, phase);
  stale_control_probe_close();

  for (int trial = 0; trial < int'(STALE_CONTROL_PROBE_TRIALS); trial++) begin
    longint unsigned disable_at;
    first = block_base(psn_t'(random.next32()));
    stale_control_probe_run(first, last_data);
    predicted = last_data + delta;
    predicted = predicted - predicted % tick + phase;
    if (predicted + tick / 2 < last_data + delta) predicted += tick;
    else if (predicted > last_data + delta + tick / 2) predicted -= tick;

    // The enable write completes two cycles after it starts
    disable_at = predicted - 64'(2 + trial);
    while (cycle + 2 < disable_at) @(posedge clk);
    enable_shadow[0][STALE_CONTROL_GROUP] = 1'b0;
    reg_write(0, REG_GROUP_ENABLE, 32'(enable_shadow[0]));
    model.source_disable(STALE_CONTROL_GROUP, apb_done_cycle[0]);
    $display("stale_control: probe trial %0d disables at cycle %0d, SYNC predicted to end at %0d", trial,
             apb_done_cycle[0], predicted);
    wait_disabled(0, STALE_CONTROL_GROUP);

    // Enabled again at the same START_PSN, with nothing queued
    source_group(STALE_CONTROL_GROUP, first, STALE_CONTROL_LENGTH, 1);
    wait_cycles(600);
    stale_control_probe_close();
  end
endtask

task automatic test_stale_control();
  psn_t first;
  psn_t blocker_first;
  int unsigned mark;
  int unsigned count;

  setup(1, 64'd600_000, 64'd303);
  start();
  network.log_on = 1'b1;
  receiver_ring_log2 = 9;
  stale_control_sent = 0;
  blocker_first = psn_t'(random.next32());
  open_group(STALE_CONTROL_BLOCKER, blocker_first, 256, 1);

  // DISABLE WHILE THE MAC HOLDS
  first = block_base(psn_t'(random.next32()));
  stale_control_setup(first, STALE_CONTROL_QUEUED, model.tail_interval_us * CYCLES_PER_US);
  close_source_group(STALE_CONTROL_GROUP);
  close_receiver_group(1, STALE_CONTROL_GROUP);
  consumer_hold[1][STALE_CONTROL_GROUP] = 1'b0;
  plan_tree();
  receiver_group(1, STALE_CONTROL_GROUP, first, 1'b0);
  source_group(STALE_CONTROL_GROUP, first, STALE_CONTROL_LENGTH, 1);
  mark = network.sent_log.size();
  mac_ready_percent[0] = 100;
  wait_cycles(2000);
  count = stale_control_count(mark, OPC_CONFIRM) + stale_control_count(mark, OPC_SYNC);
  check(count == 0, $sformatf("%0d CONFIRM or SYNC of group %0d left after its disable", count, STALE_CONTROL_GROUP));
  stream(STALE_CONTROL_GROUP, 100);
  $display("stale_control: cycle %0d new run of group %0d streams", cycle, STALE_CONTROL_GROUP);
  wait_done(STALE_CONTROL_GROUP, 64'd200_000);
  model.final_check(STALE_CONTROL_GROUP, 0);
  close_source_group(STALE_CONTROL_GROUP);
  close_receiver_group(1, STALE_CONTROL_GROUP);

  // READ ERROR WHILE THE MAC HOLDS
  // The next segment of the group is answered in error once the CONFIRM
  // waits. Group 9 queues a single segment, which leaves buffer room for the read.
  first = block_base(psn_t'(random.next32()));
  stale_control_setup(first, 1, 0);
  memory[0].add_error(ring_base(STALE_CONTROL_GROUP), ring_base(STALE_CONTROL_GROUP + 1), 1'b0, 1);
  mark = network.sent_log.size();
  stream(STALE_CONTROL_GROUP, 1);
  while (memory[0].reads_failed == 0) @(posedge clk);
  $display("stale_control: cycle %0d read error", cycle);
  wait_cycles(100);
  mac_ready_percent[0] = 100;
  wait_cycles(2000);
  count = stale_control_count(mark, OPC_CONFIRM) + stale_control_count(mark, OPC_SYNC);
  check(count == 0, $sformatf("%0d CONFIRM or SYNC of group %0d left after its read error", count,
                              STALE_CONTROL_GROUP));

  close_source_group(STALE_CONTROL_GROUP);
  close_receiver_group(1, STALE_CONTROL_GROUP);
  consumer_hold[1][STALE_CONTROL_GROUP] = 1'b0;
  stale_control_probe();

  wait_done(STALE_CONTROL_BLOCKER, 64'd200_000);
  model.final_check(STALE_CONTROL_BLOCKER, 0);
  finish();
endtask
