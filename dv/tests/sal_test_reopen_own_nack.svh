// A receiver group's own NACK for a gap waits while the MAC holds tready low under
// another group's ACK, alone or behind the NACKs of four other groups. The group is
// disabled and enabled again, after GROUP_DISABLE_DONE or with the very next write,
// and the MAC then lets go. No NACK of the old run may leave.
localparam int unsigned REOPEN_OWN_NACK_GROUP = 4;
localparam int unsigned REOPEN_OWN_NACK_BLOCKER = 7;
localparam int unsigned REOPEN_OWN_NACK_FILLERS = 4;   // groups 0 to 3
localparam int unsigned REOPEN_OWN_NACK_FILL_GAP = 447; // seven blocks of missing PSNs each
localparam int unsigned REOPEN_OWN_NACK_SEGMENTS = 8;
localparam int unsigned REOPEN_OWN_NACK_LENGTH = 64;

psn_t reopen_own_nack_blocker_first;

// Frames of the group that node 1 offered after the cycle, from the log mark on
function automatic int unsigned reopen_own_nack_sent(input int unsigned mark, input int unsigned group,
                                                     input longint unsigned after_cycle, input int opcode,
                                                     input string what);
  int unsigned count;
  count = 0;
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    if (network.sent_log[i].src_node == 1 && network.sent_log[i].group() == group &&
        network.sent_log[i].offer_cycle > after_cycle &&
        (opcode < 0 || int'(network.sent_log[i].opcode()) == opcode)) begin
      count++;
      $display("reopen_own_nack: %s: cycle %0d node 1 sends %s, offered at cycle %0d", what,
               network.sent_log[i].ready_cycle, network.sent_log[i].describe(), network.sent_log[i].offer_cycle);
    end
  end
  return count;
endfunction

task automatic reopen_own_nack_inject(input int unsigned group, input psn_t psn, input longint unsigned delay);
  model.ring_write(group, psn, salt_for(group, psn));
  model.note_sent(group, psn);
  network.inject(1, source_frame(group, OPC_DATA, psn, '0, 0), delay);
endtask

// The MAC holds tready low under the blocker's ACK for a SYNC
task automatic reopen_own_nack_stall();
  longint unsigned limit;
  mac_ready_percent[1] = 0;
  network.inject(1, source_frame(REOPEN_OWN_NACK_BLOCKER, OPC_SYNC, reopen_own_nack_blocker_first, '0, 0), 0);
  limit = cycle + 64'd5000;
  while (!sal_mac_tvalid[1] && cycle < limit) @(posedge clk);
  check(sal_mac_tvalid[1], "node 1 offers no ACK for the blocker's SYNC");
endtask

// The enable set again with one write, START_PSN as it stands
task automatic reopen_own_nack_enable_now(input int unsigned group, input psn_t start_psn);
  model.receiver_enable(1, group, start_psn, 1'b0);
  network.member[group][1] = 1'b1;
  enable_shadow[1][group] = 1'b1;
  reg_write(1, REG_GROUP_ENABLE, 32'(enable_shadow[1]));
  model.enable_cycle[1][group] = apb_done_cycle[1];
endtask

// CONTROL RUN
// Without a disable the waiting NACK must leave once the MAC lets go, which shows
// that the stimulus puts a NACK of the group in the wait.
task automatic reopen_own_nack_control(input bit fill);
  psn_t first;
  psn_t filler_first[REOPEN_OWN_NACK_FILLERS];
  int unsigned mark;
  int unsigned count;
  int unsigned nacks_before;
  int unsigned nacks_after;

  first = psn_t'(random.next32());
  receiver_group(1, REOPEN_OWN_NACK_GROUP, first, 1'b0);
  source_group(REOPEN_OWN_NACK_GROUP, first, REOPEN_OWN_NACK_LENGTH, 1);
  mark = network.sent_log.size();
  reopen_own_nack_stall();
  if (fill) begin
    for (int f = 0; f < int'(REOPEN_OWN_NACK_FILLERS); f++) begin
      filler_first[f] = block_base(psn_t'(random.next32()));
      receiver_group(1, f, filler_first[f], 1'b0);
      source_group(f, filler_first[f], REOPEN_OWN_NACK_LENGTH, 1);
      reopen_own_nack_inject(f, filler_first[f], 0);
      reopen_own_nack_inject(f, psn_add(filler_first[f], REOPEN_OWN_NACK_FILL_GAP), 64);
    end
    wait_cycles(20 * CYCLES_PER_US);
  end
  reopen_own_nack_inject(REOPEN_OWN_NACK_GROUP, first, 0);
  reopen_own_nack_inject(REOPEN_OWN_NACK_GROUP, psn_add(first, 2), 64);
  wait_cycles(20 * CYCLES_PER_US);
  stat_read(1, ST_NACK_SENT, nacks_before);
  mac_ready_percent[1] = 100;
  wait_cycles(3000);
  stat_read(1, ST_NACK_SENT, nacks_after);
  count = reopen_own_nack_sent(mark, REOPEN_OWN_NACK_GROUP, 0, int'(OPC_NACK), "control");
  $display("reopen_own_nack: control run, fill %0d: %0d NACKs of group %0d after the MAC let go, NACK_SENT %0d then %0d",
           fill, count, REOPEN_OWN_NACK_GROUP, nacks_before, nacks_after);
  check(count != 0, $sformatf("control run, fill %0d: the gap's NACK of group %0d never left", fill,
                              REOPEN_OWN_NACK_GROUP));

  reopen_own_nack_inject(REOPEN_OWN_NACK_GROUP, psn_add(first, 1), 0);
  wait_prefix(1, REOPEN_OWN_NACK_GROUP, psn_add(first, 3));
  close_source_group(REOPEN_OWN_NACK_GROUP);
  close_receiver_group(1, REOPEN_OWN_NACK_GROUP);
  if (fill) begin
    for (int f = 0; f < int'(REOPEN_OWN_NACK_FILLERS); f++) begin
      close_source_group(f);
      close_receiver_group(1, f);
    end
  end
endtask

// ONE REOPEN
// The gap's NACK waits behind the stalled MAC, then the group is disabled and
// enabled again: after GROUP_DISABLE_DONE at a new START_PSN, or with the next
// write at the same START_PSN.
task automatic reopen_own_nack_case(input bit fill, input bit wait_done);
  psn_t first;
  psn_t again;
  psn_t filler_first[REOPEN_OWN_NACK_FILLERS];
  psn_t next;
  longint unsigned disabled_at;
  longint unsigned limit;
  int unsigned mark;
  int unsigned late;
  int unsigned counts[STATS];
  logic [31:0] value;
  string what;

  what = $sformatf("fill %0d, %s", fill, wait_done ? "enabled after GROUP_DISABLE_DONE" :
                   "enabled with the next write");
  first = psn_t'(random.next32());
  again = wait_done ? psn_add(first, 1000) : first;
  receiver_group(1, REOPEN_OWN_NACK_GROUP, first, 1'b0);
  source_group(REOPEN_OWN_NACK_GROUP, first, REOPEN_OWN_NACK_LENGTH, 1);
  mark = network.sent_log.size();
  reopen_own_nack_stall();

  // Other groups' NACKs first, so that the group's NACK finds the path full
  if (fill) begin
    for (int f = 0; f < int'(REOPEN_OWN_NACK_FILLERS); f++) begin
      filler_first[f] = block_base(psn_t'(random.next32()));
      receiver_group(1, f, filler_first[f], 1'b0);
      source_group(f, filler_first[f], REOPEN_OWN_NACK_LENGTH, 1);
      reopen_own_nack_inject(f, filler_first[f], 0);
      reopen_own_nack_inject(f, psn_add(filler_first[f], REOPEN_OWN_NACK_FILL_GAP), 64);
    end
    wait_cycles(20 * CYCLES_PER_US);
  end

  // The gap at first + 1 fires within 17 us at level 1
  reopen_own_nack_inject(REOPEN_OWN_NACK_GROUP, first, 0);
  reopen_own_nack_inject(REOPEN_OWN_NACK_GROUP, psn_add(first, 2), 64);
  wait_prefix(1, REOPEN_OWN_NACK_GROUP, psn_add(first, 1));
  wait_cycles(20 * CYCLES_PER_US);
  stats_read(1, counts);
  reg_read(1, group_reg(REOPEN_OWN_NACK_GROUP, G_STATUS_B), value);
  $display("reopen_own_nack: %s: cycle %0d the MAC holds tready low with tvalid %0b, group %0d has seen up to 0x%06x with 0x%06x missing, NACK_SENT %0d, DROP_NO_BUFFER %0d, %0d frames logged",
           what, cycle, sal_mac_tvalid[1], REOPEN_OWN_NACK_GROUP, psn_t'(value), psn_add(first, 1),
           counts[ST_NACK_SENT], counts[ST_DROP_NO_BUFFER], network.sent_log.size() - mark);

  // DISABLE AND ENABLE
  enable_shadow[1][REOPEN_OWN_NACK_GROUP] = 1'b0;
  reg_write(1, REG_GROUP_ENABLE, 32'(enable_shadow[1]));
  disabled_at = apb_done_cycle[1];
  model.receiver_disable(1, REOPEN_OWN_NACK_GROUP);
  network.member[REOPEN_OWN_NACK_GROUP][1] = 1'b0;
  if (wait_done) begin
    wait_disabled(1, REOPEN_OWN_NACK_GROUP);
    receiver_group(1, REOPEN_OWN_NACK_GROUP, again, 1'b0);
  end else begin
    reopen_own_nack_enable_now(REOPEN_OWN_NACK_GROUP, again);
  end
  $display("reopen_own_nack: %s: disabled at cycle %0d, enabled at 0x%06x at cycle %0d", what, disabled_at, again,
           model.enable_cycle[1][REOPEN_OWN_NACK_GROUP]);
  wait_cycles(300);
  mac_ready_percent[1] = 100;
  wait_cycles(4000);

  // NOTHING OF THE OLD RUN
  // The new run has seen nothing, so it owes no frame at all.
  late = reopen_own_nack_sent(mark, REOPEN_OWN_NACK_GROUP, disabled_at, -1, what);
  check(late == 0, $sformatf("%s: node 1 offered %0d frames of group %0d after the disable's pready at cycle %0d",
                             what, late, REOPEN_OWN_NACK_GROUP, disabled_at));
  reg_expect(1, group_reg(REOPEN_OWN_NACK_GROUP, G_STATUS_A), 32'hFF_FFFF, 32'(again),
             $sformatf("%s: the new run's window base before its first segment", what));

  // NEW RUN
  mark = network.sent_log.size();
  for (int i = 0; i < int'(REOPEN_OWN_NACK_SEGMENTS); i++) begin
    reopen_own_nack_inject(REOPEN_OWN_NACK_GROUP, psn_add(again, i), longint'(i) * 64);
  end
  next = psn_add(again, REOPEN_OWN_NACK_SEGMENTS);
  wait_prefix(1, REOPEN_OWN_NACK_GROUP, next);

  // The base moves on the record's B response, after the model sees the record
  wait_cycles(200);
  network.inject(1, source_frame(REOPEN_OWN_NACK_GROUP, OPC_SYNC, next, '0, 0), 0);
  limit = cycle + 64'd20_000;
  while ((!model.ack_sent_valid[1][REOPEN_OWN_NACK_GROUP] || model.ack_sent[1][REOPEN_OWN_NACK_GROUP] != next) &&
         cycle < limit) wait_cycles(16);
  check(model.ack_sent_valid[1][REOPEN_OWN_NACK_GROUP] && model.ack_sent[1][REOPEN_OWN_NACK_GROUP] == next,
        $sformatf("%s: the new run's last ACK is 0x%06x, expected 0x%06x", what,
                  model.ack_sent[1][REOPEN_OWN_NACK_GROUP], next));
  late = reopen_own_nack_sent(mark, REOPEN_OWN_NACK_GROUP, 0, int'(OPC_NACK), what);
  check(late == 0, $sformatf("%s: node 1 sent %0d NACKs in the new run, which has no gap", what, late));

  close_source_group(REOPEN_OWN_NACK_GROUP);
  close_receiver_group(1, REOPEN_OWN_NACK_GROUP);
  if (fill) begin
    for (int f = 0; f < int'(REOPEN_OWN_NACK_FILLERS); f++) begin
      close_source_group(f);
      close_receiver_group(1, f);
    end
  end
endtask

task automatic test_reopen_own_nack();
  setup(1, 64'd900_000, 64'd6101);
  start();
  producer_on = 1'b0;
  plan_tree();
  network.log_on = 1'b1;
  reopen_own_nack_blocker_first = psn_t'(random.next32());
  receiver_group(1, REOPEN_OWN_NACK_BLOCKER, reopen_own_nack_blocker_first, 1'b0);
  source_group(REOPEN_OWN_NACK_BLOCKER, reopen_own_nack_blocker_first, 0, 1);
  wait_cycles(20 * CYCLES_PER_US);

  reopen_own_nack_control(1'b0);
  reopen_own_nack_control(1'b1);
  reopen_own_nack_case(1'b0, 1'b1);
  reopen_own_nack_case(1'b0, 1'b0);
  reopen_own_nack_case(1'b1, 1'b1);
  reopen_own_nack_case(1'b1, 1'b0);
  finish();
endtask
