// A receiver group is disabled and enabled again with the very next register write
// while placements of its old run wait for B responses that host memory holds, more
// of its DATA and a child's ACK wait behind another group's sweep. No write of the
// old run may start after the disable, and the child's ACK may act in neither run.
localparam int unsigned REOPEN_QUICK_GROUP = 4;
localparam int unsigned REOPEN_QUICK_SWEEPER = 5;
localparam int unsigned REOPEN_QUICK_CHILD = 0;
localparam psn_t REOPEN_QUICK_START = 24'd1000;
localparam int unsigned REOPEN_QUICK_LENGTH = 64;
localparam int unsigned REOPEN_QUICK_SEGMENTS = 40;
localparam int unsigned REOPEN_QUICK_PLACING = 8;   // placed while B responses are held
localparam int unsigned REOPEN_QUICK_QUEUED = 8;    // behind the sweep
localparam longint unsigned REOPEN_QUICK_SLACK = 2; // a write may start in the cycle after the pready

longint unsigned reopen_quick_aw_start[$];  // first cycle of awvalid, per write address of node 1
addr_t           reopen_quick_aw_addr[$];
bit              reopen_quick_aw_record[$];
int unsigned     reopen_quick_aw_group[$];

// Write addresses node 1 offers, with the cycle awvalid first rose for each
task automatic reopen_quick_monitor();
  bit pending;
  longint unsigned first;
  pending = 1'b0;
  forever begin
    @(posedge clk);
    if (awvalid[1] && !pending) begin
      pending = 1'b1;
      first = cycle;
    end
    if (awvalid[1] && awready[1]) begin
      int unsigned group;
      bit record;
      record = model.record_slot(1, awaddr[1], group) >= 0;
      if (!record) void'(model.ring_slot(1, awaddr[1], group));
      reopen_quick_aw_start.push_back(first);
      reopen_quick_aw_addr.push_back(awaddr[1]);
      reopen_quick_aw_record.push_back(record);
      reopen_quick_aw_group.push_back(group);
      pending = 1'b0;
    end
  end
endtask

task automatic reopen_quick_segments(input int unsigned group, input psn_t first, input int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    model.ring_write(group, psn_add(first, i), salt_for(group, psn_add(first, i)));
    model.note_sent(group, psn_add(first, i));
    network.inject(1, source_frame(group, OPC_DATA, psn_add(first, i), '0, 0), longint'(i) * 64);
  end
endtask

// Frames of the group that node 1 offered after the cycle, from the log mark on
function automatic int unsigned reopen_quick_sent(input int unsigned mark, input longint unsigned after_cycle,
                                                  input int opcode, input string what);
  int unsigned count;
  count = 0;
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    if (network.sent_log[i].src_node == 1 && network.sent_log[i].group() == REOPEN_QUICK_GROUP &&
        network.sent_log[i].offer_cycle > after_cycle &&
        (opcode < 0 || int'(network.sent_log[i].opcode()) == opcode)) begin
      count++;
      $display("reopen_quick: %s: cycle %0d node 1 sends %s, offered at cycle %0d", what,
               network.sent_log[i].ready_cycle, network.sent_log[i].describe(), network.sent_log[i].offer_cycle);
    end
  end
  return count;
endfunction

task automatic reopen_quick_node_ack(input psn_t expected, input string what);
  longint unsigned limit;
  limit = cycle + 64'd20_000;
  while ((!model.ack_sent_valid[1][REOPEN_QUICK_GROUP] || model.ack_sent[1][REOPEN_QUICK_GROUP] != expected) &&
         cycle < limit) wait_cycles(16);
  check(model.ack_sent_valid[1][REOPEN_QUICK_GROUP] && model.ack_sent[1][REOPEN_QUICK_GROUP] == expected,
        $sformatf("%s: the node's last ACK of group %0d is 0x%06x, expected 0x%06x", what, REOPEN_QUICK_GROUP,
                  model.ack_sent[1][REOPEN_QUICK_GROUP], expected));
endtask

task automatic test_reopen_quick();
  int unsigned counts_before[STATS];
  int unsigned counts_after[STATS];
  psn_t sweeper_first;
  psn_t sweep_end;
  psn_t placed_next;
  psn_t queued_next;
  psn_t waiting_ack;
  psn_t next;
  longint unsigned disabled_at;
  longint unsigned limit;
  int unsigned mark;
  int unsigned aw_mark;
  int unsigned old_writes;
  int unsigned late;
  logic [31:0] value;

  setup(1, 64'd600_000, 64'd7207);
  start();
  producer_on = 1'b0;
  plan_tree();
  network.log_on = 1'b1;
  reg_write(1, REG_ACK_INTERVAL, 32'd10);

  // The restart gate waits for the child however long it is silent.
  reg_write(1, REG_MISSED_LIMIT, 32'd0);
  receiver_ring_log2 = 12;
  fork
    reopen_quick_monitor();
  join_none

  sweeper_first = psn_t'(random.next32());
  sweep_end = block_base(psn_add(sweeper_first, 700)) - psn_t'(WINDOW_PSNS - BLOCK_PSNS);
  receiver_group(1, REOPEN_QUICK_SWEEPER, sweeper_first, 1'b0);
  consumer_hold[1][REOPEN_QUICK_SWEEPER] = 1'b1;
  source_group(REOPEN_QUICK_SWEEPER, sweeper_first, 0, 1);

  // OLD RUN
  model.set_virtual_child(REOPEN_QUICK_GROUP, 1, REOPEN_QUICK_CHILD);
  network.virtual_ip_ok[virtual_child_ip(REOPEN_QUICK_CHILD)] = 1'b1;
  virtual_mask[1] = 8'h1 << REOPEN_QUICK_CHILD;
  receiver_group(1, REOPEN_QUICK_GROUP, REOPEN_QUICK_START, 1'b0);
  source_group(REOPEN_QUICK_GROUP, REOPEN_QUICK_START, REOPEN_QUICK_LENGTH, 1);
  network.inject(1, child_frame(1, REOPEN_QUICK_CHILD, REOPEN_QUICK_GROUP, OPC_ACK, REOPEN_QUICK_START, '0), 0);
  reopen_quick_segments(REOPEN_QUICK_GROUP, REOPEN_QUICK_START, REOPEN_QUICK_SEGMENTS);
  next = psn_add(REOPEN_QUICK_START, REOPEN_QUICK_SEGMENTS);
  wait_prefix(1, REOPEN_QUICK_GROUP, next);
  network.inject(1, child_frame(1, REOPEN_QUICK_CHILD, REOPEN_QUICK_GROUP, OPC_ACK, next, '0), 0);
  reopen_quick_node_ack(next, "old run");

  // CONTROL
  // Without a reopen the records of held placements start once the B responses
  // return, which the write check below must see.
  memory[1].write_response_hold = 1'b1;
  aw_mark = reopen_quick_aw_start.size();
  reopen_quick_segments(REOPEN_QUICK_GROUP, next, REOPEN_QUICK_PLACING);
  wait_cycles(REOPEN_QUICK_PLACING * 64 + 300);
  disabled_at = cycle;
  memory[1].write_response_hold = 1'b0;
  next = psn_add(next, REOPEN_QUICK_PLACING);
  wait_prefix(1, REOPEN_QUICK_GROUP, next);
  late = 0;
  for (int i = int'(aw_mark); i < reopen_quick_aw_start.size(); i++) begin
    if (reopen_quick_aw_record[i] && reopen_quick_aw_group[i] == REOPEN_QUICK_GROUP &&
        reopen_quick_aw_start[i] > disabled_at) late++;
  end
  $display("reopen_quick: control: %0d records of group %0d start after the B responses return at cycle %0d", late,
           REOPEN_QUICK_GROUP, disabled_at);
  check(late == REOPEN_QUICK_PLACING, $sformatf("control: %0d records start after the held B responses, expected %0d",
                                                late, REOPEN_QUICK_PLACING));
  network.inject(1, child_frame(1, REOPEN_QUICK_CHILD, REOPEN_QUICK_GROUP, OPC_ACK, next, '0), 0);
  reopen_quick_node_ack(next, "old run after the control");

  // PLACEMENTS HELD
  // Host memory holds every B response, so the records of these segments wait.
  memory[1].write_response_hold = 1'b1;
  aw_mark = reopen_quick_aw_start.size();
  reopen_quick_segments(REOPEN_QUICK_GROUP, next, REOPEN_QUICK_PLACING);
  placed_next = psn_add(next, REOPEN_QUICK_PLACING);
  wait_cycles(REOPEN_QUICK_PLACING * 64 + 300);

  // SWEEP HELD
  // Group 5's sweep fills the writes left and stalls the tracker. More DATA of
  // the group wait behind it, and the child's ACK beyond h + 1 waits for them.
  reopen_quick_segments(REOPEN_QUICK_SWEEPER, psn_add(sweeper_first, 700), 1);
  wait_cycles(100);
  stats_read(1, counts_before);
  reopen_quick_segments(REOPEN_QUICK_GROUP, placed_next, REOPEN_QUICK_QUEUED);
  queued_next = psn_add(placed_next, REOPEN_QUICK_QUEUED);
  waiting_ack = queued_next;
  network.inject(1, child_frame(1, REOPEN_QUICK_CHILD, REOPEN_QUICK_GROUP, OPC_ACK, waiting_ack, '0),
                 REOPEN_QUICK_QUEUED * 64 + 20);
  wait_cycles(REOPEN_QUICK_QUEUED * 64 + 300);
  stats_read(1, counts_after);
  reg_read(1, group_reg(REOPEN_QUICK_GROUP, G_STATUS_B), value);
  old_writes = 0;
  for (int i = int'(aw_mark); i < reopen_quick_aw_start.size(); i++) begin
    if (reopen_quick_aw_group[i] == REOPEN_QUICK_GROUP) old_writes++;
  end
  $display("reopen_quick: cycle %0d %0d writes open with B held, %0d of them payloads of group %0d since 0x%06x, highest PSN seen 0x%06x, sweep at 0x%06x of 0x%06x",
           cycle, memory[1].writes.size(), old_writes, REOPEN_QUICK_GROUP, next, psn_t'(value),
           model.prefix[1][REOPEN_QUICK_SWEEPER], sweep_end);
  $display("reopen_quick: %0d DATA and %0d ACK received since the sweep, ACK_IGNORED moved by %0d, DROP_NO_BUFFER by %0d",
           counts_after[ST_RX_DATA] - counts_before[ST_RX_DATA], counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK],
           counts_after[ST_ACK_IGNORED] - counts_before[ST_ACK_IGNORED],
           counts_after[ST_DROP_NO_BUFFER] - counts_before[ST_DROP_NO_BUFFER]);
  check(old_writes != 0 && memory[1].writes.size() != 0 && model.prefix[1][REOPEN_QUICK_SWEEPER] != sweep_end,
        "no placement of the group is open, or the sweep is not held");
  check(counts_after[ST_RX_DATA] - counts_before[ST_RX_DATA] == REOPEN_QUICK_QUEUED &&
        counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK] == 1 &&
        counts_after[ST_ACK_IGNORED] == counts_before[ST_ACK_IGNORED] &&
        counts_after[ST_DROP_NO_BUFFER] == counts_before[ST_DROP_NO_BUFFER],
        "the queued DATA and the child's ACK do not all wait behind the sweep");
  check(psn_offset(psn_t'(value), placed_next) < 32'h80_0000,
        $sformatf("the tracker has seen up to 0x%06x, beyond the placements before the sweep", psn_t'(value)));

  // DISABLE AND ENABLE WITH THE NEXT WRITE
  mark = network.sent_log.size();
  aw_mark = reopen_quick_aw_start.size();
  enable_shadow[1][REOPEN_QUICK_GROUP] = 1'b0;
  reg_write(1, REG_GROUP_ENABLE, 32'(enable_shadow[1]));
  disabled_at = apb_done_cycle[1];
  model.receiver_disable(1, REOPEN_QUICK_GROUP);
  enable_shadow[1][REOPEN_QUICK_GROUP] = 1'b1;
  reg_write(1, REG_GROUP_ENABLE, 32'(enable_shadow[1]));
  model.receiver_enable(1, REOPEN_QUICK_GROUP, REOPEN_QUICK_START, 1'b0);
  model.enable_cycle[1][REOPEN_QUICK_GROUP] = apb_done_cycle[1];
  $display("reopen_quick: disable's pready at cycle %0d, enable's at cycle %0d", disabled_at,
           model.enable_cycle[1][REOPEN_QUICK_GROUP]);
  wait_cycles(100);
  memory[1].write_response_hold = 1'b0;
  limit = cycle + 64'd20_000;
  while (model.prefix[1][REOPEN_QUICK_SWEEPER] != sweep_end && cycle < limit) wait_cycles(64);
  wait_cycles(3000);

  // NOTHING OF THE OLD RUN
  // No segment of the new run has arrived, so every write of the group from
  // here on belongs to the old run.
  late = 0;
  for (int i = int'(aw_mark); i < reopen_quick_aw_start.size(); i++) begin
    if (reopen_quick_aw_group[i] == REOPEN_QUICK_GROUP && reopen_quick_aw_start[i] > disabled_at + REOPEN_QUICK_SLACK) begin
      late++;
      fail($sformatf("node 1 starts a %s write of group %0d at 0x%012x (slot %0d) at cycle %0d, %0d cycles after the disable's pready",
                     reopen_quick_aw_record[i] ? "completion-record" : "payload", REOPEN_QUICK_GROUP,
                     reopen_quick_aw_addr[i],
                     reopen_quick_aw_record[i] ? (reopen_quick_aw_addr[i] - record_base(REOPEN_QUICK_GROUP)) / 16 :
                     (reopen_quick_aw_addr[i] - ring_base(REOPEN_QUICK_GROUP)) / 4096,
                     reopen_quick_aw_start[i], reopen_quick_aw_start[i] - disabled_at));
    end
  end
  $display("reopen_quick: %0d writes of group %0d started after the disable, the sweep reached 0x%06x", late,
           REOPEN_QUICK_GROUP, model.prefix[1][REOPEN_QUICK_SWEEPER]);
  stats_read(1, counts_before);
  $display("reopen_quick: ACK_IGNORED moved by %0d, NACK_FORWARDED by %0d, NACK_ABSORBED by %0d, DUPLICATE by %0d across the reopen",
           counts_before[ST_ACK_IGNORED] - counts_after[ST_ACK_IGNORED],
           counts_before[ST_NACK_FORWARDED] - counts_after[ST_NACK_FORWARDED],
           counts_before[ST_NACK_ABSORBED] - counts_after[ST_NACK_ABSORBED],
           counts_before[ST_DUPLICATE] - counts_after[ST_DUPLICATE]);
  check(counts_before[ST_ACK_IGNORED] == counts_after[ST_ACK_IGNORED],
        $sformatf("the old run's child ACK of 0x%06x was judged in the new run (ACK_IGNORED moved by %0d)",
                  waiting_ack, counts_before[ST_ACK_IGNORED] - counts_after[ST_ACK_IGNORED]));
  check(counts_before[ST_DUPLICATE] == counts_after[ST_DUPLICATE] &&
        counts_before[ST_NACK_FORWARDED] == counts_after[ST_NACK_FORWARDED],
        "the old run's queued DATA were tracked in the new run (DUPLICATE or NACK_FORWARDED moved)");
  late = reopen_quick_sent(mark, disabled_at, -1, "after the reopen");
  check(late == 0, $sformatf("node 1 sent %0d frames of group %0d after the disable", late, REOPEN_QUICK_GROUP));
  reg_expect(1, group_reg(REOPEN_QUICK_GROUP, G_STATUS_A), 32'hFF_FFFF, 32'(REOPEN_QUICK_START),
             "the new run's window base before its first segment");

  // NEW RUN WITHOUT THE CHILD
  // The child has not reported in the new run, so the gate stays shut and the
  // node sends no ACK. The old ACK, taken as the child's first report, would
  // open it.
  // The source side of the model starts again, so that it counts only the new
  // run's segments as sent.
  close_source_group(REOPEN_QUICK_GROUP);
  source_group(REOPEN_QUICK_GROUP, REOPEN_QUICK_START, REOPEN_QUICK_LENGTH, 1);
  mark = network.sent_log.size();
  next = psn_add(REOPEN_QUICK_START, REOPEN_QUICK_SEGMENTS);
  reopen_quick_segments(REOPEN_QUICK_GROUP, REOPEN_QUICK_START, REOPEN_QUICK_SEGMENTS);
  wait_prefix(1, REOPEN_QUICK_GROUP, next);
  wait_cycles(3000);
  late = reopen_quick_sent(mark, 0, int'(OPC_ACK), "new run, child silent");
  check(late == 0, $sformatf("node 1 sent %0d ACKs of group %0d before the child's first report of the new run",
                             late, REOPEN_QUICK_GROUP));

  // NEW RUN WITH THE CHILD
  network.inject(1, child_frame(1, REOPEN_QUICK_CHILD, REOPEN_QUICK_GROUP, OPC_ACK, next, '0), 0);
  reopen_quick_node_ack(next, "new run");
  late = reopen_quick_sent(mark, 0, int'(OPC_NACK), "new run");
  check(late == 0, $sformatf("node 1 sent %0d NACKs of group %0d in the new run, which has no gap", late,
                             REOPEN_QUICK_GROUP));
  model.final_check(REOPEN_QUICK_GROUP, 0);

  close_receiver_group(1, REOPEN_QUICK_GROUP);
  close_receiver_group(1, REOPEN_QUICK_SWEEPER);
  virtual_mask[1] = '0;
  finish();
endtask
