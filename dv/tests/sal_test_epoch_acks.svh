// ACKs and NACKs of a receiver group's old run wait while the group is disabled and
// enabled again sixteen times. First a child's ACK and NACK wait at the aggregator
// behind another group's sweep, then the node's own ACK waits for a stalled MAC.
// None of them may act or leave in the new run.
localparam int unsigned EPOCH_ACKS_GROUP = 4;
localparam int unsigned EPOCH_ACKS_SWEEPER = 5;
localparam int unsigned EPOCH_ACKS_CHILD = 0;
localparam psn_t EPOCH_ACKS_START = 24'd5000;
localparam psn_t EPOCH_ACKS_AGAIN = 24'd5100;  // ahead of the waiting ACK by less than 512
localparam int unsigned EPOCH_ACKS_LENGTH = 64;
localparam int unsigned EPOCH_ACKS_SEGMENTS = 40;
localparam int unsigned EPOCH_ACKS_RESTARTS = 16;
localparam int unsigned EPOCH_ACKS_STALLED = 6;   // its ACK waits for the MAC
localparam int unsigned EPOCH_ACKS_BLOCKER = 7;   // its ACK holds the MAC
localparam psn_t EPOCH_ACKS_STALLED_OLD = 24'd7000;
localparam psn_t EPOCH_ACKS_STALLED_NEW = 24'd6000;

// Spaced so that every segment finds a receive-buffer slot
task automatic epoch_acks_segments(input int unsigned group, input psn_t first, input int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    model.ring_write(group, psn_add(first, i), salt_for(group, psn_add(first, i)));
    model.note_sent(group, psn_add(first, i));
    network.inject(1, source_frame(group, OPC_DATA, psn_add(first, i), '0, 0), longint'(i) * 64);
  end
endtask

// The first disable and fifteen more enables and disables, each disable waited for
// until GROUP_DISABLE_DONE reads set, then the enable of the new run
task automatic epoch_acks_restarts(input int unsigned group, input psn_t old_start, input psn_t new_start,
                                   output longint unsigned first_disable);
  for (int unsigned restart = 0; restart < EPOCH_ACKS_RESTARTS; restart++) begin
    if (restart != 0) receiver_group(1, group, old_start, 1'b0);
    close_receiver_group(1, group);
    if (restart == 0) first_disable = model.disable_cycle[1][group];
  end
  receiver_group(1, group, new_start, 1'b0);
  $display("epoch_acks: group %0d enabled at 0x%06x for the %0dth time since cycle %0d at cycle %0d", group,
           new_start, EPOCH_ACKS_RESTARTS, first_disable, model.enable_cycle[1][group]);
endtask

// Frames of the group that node 1 offered to its MAC after the cycle, from the log mark on
function automatic int unsigned epoch_acks_sent_after(input int unsigned mark, input int unsigned group,
                                                       input longint unsigned after_cycle, input int opcode);
  int unsigned count;
  count = 0;
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    if (network.sent_log[i].src_node == 1 && network.sent_log[i].group() == group &&
        network.sent_log[i].offer_cycle > after_cycle && (opcode < 0 || int'(network.sent_log[i].opcode()) == opcode)) begin
      count++;
      $display("epoch_acks: cycle %0d node 1 sends %s, offered at cycle %0d", network.sent_log[i].ready_cycle,
               network.sent_log[i].describe(), network.sent_log[i].offer_cycle);
    end
  end
  return count;
endfunction

task automatic epoch_acks_node_ack(input int unsigned group, input psn_t expected, input string what);
  longint unsigned limit;
  logic [31:0] reported;
  limit = cycle + 64'd20_000;
  while ((!model.ack_sent_valid[1][group] || model.ack_sent[1][group] != expected) && cycle < limit) wait_cycles(16);
  reg_read(1, group_reg(group, G_STATUS_C), reported);
  check(model.ack_sent_valid[1][group] && model.ack_sent[1][group] == expected && psn_t'(reported) == expected,
        $sformatf("%s: the node's last ACK of group %0d is 0x%06x (STATUS_C 0x%06x), expected 0x%06x", what, group,
                  model.ack_sent[1][group], psn_t'(reported), expected));
endtask

// CHILD ACK AND NACK AT THE AGGREGATOR
// Host memory holds every B response, so group 5's sweep stalls the tracker. A DATA
// of group 4 waits behind it, the child's ACK beyond h + 1 waits for that DATA, and
// the child's NACK waits behind the ACK. The new run starts 100 PSNs later, where the
// old ACK would be at or before h + 1 and within 512 of the restart value.
task automatic epoch_acks_child();
  int unsigned counts_before[STATS];
  int unsigned counts_after[STATS];
  psn_t sweeper_first;
  psn_t sweep_end;
  psn_t old_next;
  longint unsigned first_disable;
  longint unsigned limit;
  logic [31:0] value;
  int unsigned mark;
  int unsigned late;
  bitmap_t missing;

  sweeper_first = psn_t'(random.next32());
  sweep_end = block_base(psn_add(sweeper_first, 700)) - psn_t'(WINDOW_PSNS - BLOCK_PSNS);
  receiver_group(1, EPOCH_ACKS_SWEEPER, sweeper_first, 1'b0);
  consumer_hold[1][EPOCH_ACKS_SWEEPER] = 1'b1;
  source_group(EPOCH_ACKS_SWEEPER, sweeper_first, 0, 1);

  // OLD RUN
  model.set_virtual_child(EPOCH_ACKS_GROUP, 1, EPOCH_ACKS_CHILD);
  network.virtual_ip_ok[virtual_child_ip(EPOCH_ACKS_CHILD)] = 1'b1;
  virtual_mask[1] = 8'h1 << EPOCH_ACKS_CHILD;
  receiver_group(1, EPOCH_ACKS_GROUP, EPOCH_ACKS_START, 1'b0);
  source_group(EPOCH_ACKS_GROUP, EPOCH_ACKS_START, EPOCH_ACKS_LENGTH, 1);
  network.inject(1, child_frame(1, EPOCH_ACKS_CHILD, EPOCH_ACKS_GROUP, OPC_ACK, EPOCH_ACKS_START, '0), 0);
  epoch_acks_segments(EPOCH_ACKS_GROUP, EPOCH_ACKS_START, EPOCH_ACKS_SEGMENTS);
  old_next = psn_add(EPOCH_ACKS_START, EPOCH_ACKS_SEGMENTS);
  wait_prefix(1, EPOCH_ACKS_GROUP, old_next);
  network.inject(1, child_frame(1, EPOCH_ACKS_CHILD, EPOCH_ACKS_GROUP, OPC_ACK, old_next, '0), 0);
  epoch_acks_node_ack(EPOCH_ACKS_GROUP, old_next, "old run");

  // WAITING BEHIND A SWEEP
  memory[1].write_response_hold = 1'b1;
  epoch_acks_segments(EPOCH_ACKS_SWEEPER, psn_add(sweeper_first, 700), 1);
  wait_cycles(100);
  stats_read(1, counts_before);
  model.ring_write(EPOCH_ACKS_GROUP, old_next, salt_for(EPOCH_ACKS_GROUP, old_next));
  model.note_sent(EPOCH_ACKS_GROUP, old_next);
  network.inject(1, source_frame(EPOCH_ACKS_GROUP, OPC_DATA, old_next, '0, 0), 0);
  network.inject(1, child_frame(1, EPOCH_ACKS_CHILD, EPOCH_ACKS_GROUP, OPC_ACK, old_next + 24'd2, '0), 20);
  missing = bitmap_t'(1) << (old_next + 24'd1 - block_base(old_next));
  network.inject(1, child_frame(1, EPOCH_ACKS_CHILD, EPOCH_ACKS_GROUP, OPC_NACK, block_base(old_next), missing), 40);
  wait_cycles(300);
  stats_read(1, counts_after);
  check(memory[1].writes.size() != 0 && model.prefix[1][EPOCH_ACKS_SWEEPER] != sweep_end,
        $sformatf("the sweep of group %0d is not held: %0d writes open, completed up to 0x%06x of 0x%06x",
                  EPOCH_ACKS_SWEEPER, memory[1].writes.size(), model.prefix[1][EPOCH_ACKS_SWEEPER], sweep_end));
  check(counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK] == 1 && counts_after[ST_RX_NACK] - counts_before[ST_RX_NACK] == 1
        && counts_after[ST_ACK_IGNORED] == counts_before[ST_ACK_IGNORED] &&
        counts_after[ST_NACK_FORWARDED] + counts_after[ST_NACK_ABSORBED] ==
        counts_before[ST_NACK_FORWARDED] + counts_before[ST_NACK_ABSORBED],
        $sformatf("the child's ACK and NACK do not wait: %0d ACK and %0d NACK received, ACK_IGNORED moved by %0d, %0d NACKs forwarded or absorbed",
                  counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK], counts_after[ST_RX_NACK] - counts_before[ST_RX_NACK],
                  counts_after[ST_ACK_IGNORED] - counts_before[ST_ACK_IGNORED],
                  counts_after[ST_NACK_FORWARDED] + counts_after[ST_NACK_ABSORBED] -
                  counts_before[ST_NACK_FORWARDED] - counts_before[ST_NACK_ABSORBED]));

  // SIXTEEN RESTARTS
  mark = network.sent_log.size();
  epoch_acks_restarts(EPOCH_ACKS_GROUP, EPOCH_ACKS_START, EPOCH_ACKS_AGAIN, first_disable);
  wait_cycles(100);
  memory[1].write_response_hold = 1'b0;
  limit = cycle + 64'd20_000;
  while (model.prefix[1][EPOCH_ACKS_SWEEPER] != sweep_end && cycle < limit) wait_cycles(64);
  wait_cycles(3000);

  // NOTHING OF THE OLD RUN
  // The child has not reported in the new run, so the restart gate stays shut and
  // the node sends nothing for the group. The old ACK, taken as the child's first
  // report, would open it and go upstream at once.
  stats_read(1, counts_after);
  $display("epoch_acks: ACK_IGNORED moved by %0d, NACK_FORWARDED by %0d, DUPLICATE by %0d across the restarts",
           counts_after[ST_ACK_IGNORED] - counts_before[ST_ACK_IGNORED],
           counts_after[ST_NACK_FORWARDED] - counts_before[ST_NACK_FORWARDED],
           counts_after[ST_DUPLICATE] - counts_before[ST_DUPLICATE]);
  late = epoch_acks_sent_after(mark, EPOCH_ACKS_GROUP, first_disable, -1);
  check(late == 0, $sformatf("node 1 sent %0d frames of group %0d after its first disable", late, EPOCH_ACKS_GROUP));
  check(counts_after[ST_NACK_FORWARDED] == counts_before[ST_NACK_FORWARDED],
        $sformatf("the old run's child NACK was forwarded (NACK_FORWARDED moved by %0d)",
                  counts_after[ST_NACK_FORWARDED] - counts_before[ST_NACK_FORWARDED]));
  check(counts_after[ST_DUPLICATE] == counts_before[ST_DUPLICATE],
        $sformatf("the old run's DATA 0x%06x counted as a duplicate of the new run", old_next));
  reg_expect(1, group_reg(EPOCH_ACKS_GROUP, G_STATUS_A), 32'hFF_FFFF, 32'(EPOCH_ACKS_AGAIN),
             "the new run's window base before its first segment");

  // NEW RUN
  mark = network.sent_log.size();
  network.inject(1, child_frame(1, EPOCH_ACKS_CHILD, EPOCH_ACKS_GROUP, OPC_ACK, EPOCH_ACKS_AGAIN, '0), 0);
  epoch_acks_segments(EPOCH_ACKS_GROUP, EPOCH_ACKS_AGAIN, EPOCH_ACKS_SEGMENTS);
  old_next = psn_add(EPOCH_ACKS_AGAIN, EPOCH_ACKS_SEGMENTS);
  wait_prefix(1, EPOCH_ACKS_GROUP, old_next);
  network.inject(1, child_frame(1, EPOCH_ACKS_CHILD, EPOCH_ACKS_GROUP, OPC_ACK, old_next, '0), 0);
  epoch_acks_node_ack(EPOCH_ACKS_GROUP, old_next, "new run");
  late = epoch_acks_sent_after(mark, EPOCH_ACKS_GROUP, 0, int'(OPC_NACK));
  check(late == 0, $sformatf("node 1 sent %0d NACKs of group %0d in the new run, which has no gap", late,
                             EPOCH_ACKS_GROUP));
  reg_read(1, group_reg(EPOCH_ACKS_GROUP, G_STATUS_A), value);
  check(psn_t'(value) == old_next, $sformatf("the new run's window base reads 0x%06x, expected 0x%06x", psn_t'(value),
                                             old_next));
  model.final_check(EPOCH_ACKS_GROUP, 0);

  close_receiver_group(1, EPOCH_ACKS_GROUP);
  close_receiver_group(1, EPOCH_ACKS_SWEEPER);
  virtual_mask[1] = '0;
endtask

// OWN ACK AT A STALLED MAC
// The MAC holds tready low under group 7's ACK for a SYNC, and group 6's ACK for its
// own SYNC waits behind it. Group 6 then restarts sixteen times, the last time 1,000
// PSNs before the old run, and the MAC lets go.
task automatic epoch_acks_stalled();
  psn_t blocker_first;
  psn_t next;
  longint unsigned first_disable;
  longint unsigned limit;
  int unsigned mark;
  int unsigned late;
  int unsigned blocker_acks;

  blocker_first = psn_t'(random.next32());
  receiver_group(1, EPOCH_ACKS_BLOCKER, blocker_first, 1'b0);
  source_group(EPOCH_ACKS_BLOCKER, blocker_first, 0, 1);
  receiver_group(1, EPOCH_ACKS_STALLED, EPOCH_ACKS_STALLED_OLD, 1'b0);
  source_group(EPOCH_ACKS_STALLED, EPOCH_ACKS_STALLED_NEW, EPOCH_ACKS_LENGTH, 1);
  wait_cycles(20 * CYCLES_PER_US);

  mark = network.sent_log.size();
  mac_ready_percent[1] = 0;
  network.inject(1, source_frame(EPOCH_ACKS_BLOCKER, OPC_SYNC, blocker_first, '0, 0), 0);
  limit = cycle + 64'd5000;
  while (!sal_mac_tvalid[1] && cycle < limit) @(posedge clk);
  check(sal_mac_tvalid[1], "node 1 offers no ACK for the blocker's SYNC");
  network.inject(1, source_frame(EPOCH_ACKS_STALLED, OPC_SYNC, EPOCH_ACKS_STALLED_OLD, '0, 0), 0);
  wait_cycles(300);

  epoch_acks_restarts(EPOCH_ACKS_STALLED, EPOCH_ACKS_STALLED_OLD, EPOCH_ACKS_STALLED_NEW, first_disable);
  wait_cycles(100);
  mac_ready_percent[1] = 100;
  wait_cycles(2000);
  late = epoch_acks_sent_after(mark, EPOCH_ACKS_STALLED, 0, -1);
  check(late == 0, $sformatf("node 1 sent %0d frames of group %0d whose ACK waited for the MAC across the restarts",
                             late, EPOCH_ACKS_STALLED));
  blocker_acks = epoch_acks_sent_after(mark, EPOCH_ACKS_BLOCKER, 0, int'(OPC_ACK));
  check(blocker_acks == 1, $sformatf("node 1 sent %0d ACKs of group %0d that held the MAC, expected 1", blocker_acks,
                                     EPOCH_ACKS_BLOCKER));

  // NEW RUN
  epoch_acks_segments(EPOCH_ACKS_STALLED, EPOCH_ACKS_STALLED_NEW, EPOCH_ACKS_SEGMENTS);
  next = psn_add(EPOCH_ACKS_STALLED_NEW, EPOCH_ACKS_SEGMENTS);
  wait_prefix(1, EPOCH_ACKS_STALLED, next);
  epoch_acks_node_ack(EPOCH_ACKS_STALLED, next, "new run after the stalled MAC");
  model.final_check(EPOCH_ACKS_STALLED, 0);
endtask

task automatic test_epoch_acks();
  setup(1, 64'd600_000, 64'd4507);
  start();
  producer_on = 1'b0;
  plan_tree();
  network.log_on = 1'b1;
  reg_write(1, REG_ACK_INTERVAL, 32'd10);

  // The restart gate waits for the child however long it is silent.
  reg_write(1, REG_MISSED_LIMIT, 32'd0);
  receiver_ring_log2 = 12;

  epoch_acks_child();
  epoch_acks_stalled();
  finish();
endtask
