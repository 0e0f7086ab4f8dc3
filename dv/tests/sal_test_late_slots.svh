localparam int unsigned LATE_SLOTS_NACKED = 5;          // group of the REPAIR
localparam int unsigned LATE_SLOTS_SHORT = 6;           // group that posts beside the slow jobs
localparam int unsigned LATE_SLOTS_FULL = 7;            // full segments, idle until the second part
localparam int unsigned LATE_SLOTS_SHORT_LENGTH = 256;
localparam int unsigned LATE_SLOTS_SLOW_LATENCY = 4800;  // 50 us
localparam int unsigned LATE_SLOTS_FAST_LOW = 8;
localparam int unsigned LATE_SLOTS_FAST_HIGH = 16;
localparam int unsigned LATE_SLOTS_SEGMENTS = 4;        // per DOORBELL write
localparam int unsigned LATE_SLOTS_LOST = 1;            // offset of the NACKed PSN
localparam int unsigned LATE_SLOTS_GAP = 130;           // group 5's last DATA to the slow DOORBELL writes
localparam int unsigned LATE_SLOTS_SETTLE = 600;        // slow DOORBELL writes to the next post
localparam int unsigned LATE_SLOTS_PACE = 32'h0CDD;     // PACE_RATE at reset
localparam int unsigned LATE_SLOTS_TAIL_US = 1000;
localparam int unsigned LATE_SLOTS_FOLLOW = 20_000;
// Five 256-byte jobs read and sent one after another take about 300 cycles, a sixteenth of a slow read
localparam int unsigned LATE_SLOTS_BOUND = 1000;

// Cycles of one frame with this payload at the pacer's rate, rounded up
function automatic longint unsigned late_slots_frame_cycles(input int unsigned payload);
  return (64'(payload) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) * 64'd256 / 64'(LATE_SLOTS_PACE) + 64'd2;
endfunction

// Longest time from a full segment's DOORBELL write to the end of its frame.
// With the slow groups holding twelve reads its 16 reads may run one at a
// time, each with the longest latency and its beats. The write and the pick
// take the rest.
function automatic longint unsigned late_slots_full_limit();
  return 64'(BURSTS_PER_SEG) * (64'(LATE_SLOTS_FAST_HIGH) + 64'(BURST_BEATS) + 64'd16) +
         late_slots_frame_cycles(SEG_BYTES_MAX) + 64'd256;
endfunction

// End of a frame counted from a cycle, or how long it was watched for
function automatic string late_slots_late(input longint unsigned ended, input longint unsigned from);
  if (ended == 0) return $sformatf("had not left %0d cycles after", LATE_SLOTS_FOLLOW);
  return $sformatf("ended %0d cycles after", ended - from);
endfunction

// Open reads of the listed groups by PSN offset, and the first that can return
function automatic string late_slots_reads(input int unsigned groups[$], output longint unsigned first_return);
  string text;
  first_return = 64'hFFFF_FFFF_FFFF_FFFF;
  text = "";
  foreach (groups[i]) begin
    int unsigned count[2 * LATE_SLOTS_SEGMENTS];
    foreach (count[k]) count[k] = 0;
    foreach (memory[0].reads[r]) begin
      psn_t psn;
      int unsigned offset;
      if (memory[0].reads[r].id != groups[i]) continue;
      psn = model.slot_psn[model.key_group(groups[i], psn_t'((memory[0].reads[r].addr - ring_base(groups[i])) >> 12))];
      offset = model.off(groups[i], psn);
      if (offset < 2 * LATE_SLOTS_SEGMENTS) count[offset]++;
      if (memory[0].reads[r].ready_cycle < first_return) first_return = memory[0].reads[r].ready_cycle;
    end
    text = {text, $sformatf(" group %0d:", groups[i])};
    foreach (count[k]) if (count[k] != 0) text = {text, $sformatf(" PSN +%0d %0d", k, count[k])};
  end
  return text;
endfunction

// Groups 1 and 2 post four full segments each while every read of theirs
// takes 50 us, and group 5 has four DATA on the wire that nobody ACKs. Group
// 6 then posts four segments of 256 bytes, and a NACK asks for group 5's
// second PSN. The REPAIR and group 6's DATA must leave while groups 1 and 2
// wait. In the second part groups 3 and 4 wait on full segments in the same
// way, and group 7, which had nothing to send, posts a full segment whose
// four-slot block must be free.
task automatic test_late_slots();
  psn_t first[GROUPS];
  psn_t lost;
  byte unsigned empty[$];
  int unsigned slow[$];
  sal_tb_rule ack_drop;
  sal_tb_rule nack_drop;
  longint unsigned first_return;
  longint unsigned doorbell;
  longint unsigned nacked;
  longint unsigned repair_end;
  longint unsigned data_end;
  longint unsigned started;
  longint unsigned first_data;
  longint unsigned limit;
  string open_reads;
  int unsigned mark;
  int unsigned data_seen;
  int unsigned waiting;
  bit counted;
  int unsigned done[$];

  setup(1, 64'd400_000, 64'd4711);
  start();
  producer_on = 1'b0;
  network.log_on = 1'b1;
  memory[0].set_backpressure(100, LATE_SLOTS_FAST_LOW, LATE_SLOTS_FAST_HIGH);
  reg_write(0, REG_PARK_LIMIT, 32'd2);

  // A SYNC of a slow group that overtakes its DATA cannot be judged from the
  // wire, so the tail interval is kept past every slow read of the test.
  reg_write(0, REG_TAIL_INTERVAL, 32'(LATE_SLOTS_TAIL_US));
  model.tail_interval_us = LATE_SLOTS_TAIL_US;

  for (int g = 1; g <= 7; g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], g <= 4 || g == LATE_SLOTS_FULL ? SEG_BYTES_MAX : LATE_SLOTS_SHORT_LENGTH, 1);
  end
  for (int g = 1; g <= 2; g++) memory[0].set_id_latency(g, LATE_SLOTS_SLOW_LATENCY, LATE_SLOTS_SLOW_LATENCY);

  // GROUP 5 SENDS, NOTHING COMES BACK
  // The receiver loses the second PSN, and its ACKs and NACKs of the group
  // are dropped until the REPAIR has left, so only the testbench NACK asks.
  lost = first[LATE_SLOTS_NACKED] + psn_t'(LATE_SLOTS_LOST);
  void'(network.add_rule(sal_tb_rule::DROP, 0, 1, OPC_DATA, LATE_SLOTS_NACKED, longint'(lost), 1, 1));
  ack_drop = network.add_rule(sal_tb_rule::DROP, 1, 0, OPC_ACK, LATE_SLOTS_NACKED, -1, 1, 0);
  nack_drop = network.add_rule(sal_tb_rule::DROP, 1, 0, OPC_NACK, LATE_SLOTS_NACKED, -1, 1, 0);
  add_segments(LATE_SLOTS_NACKED, LATE_SLOTS_SEGMENTS);
  wait_sent(LATE_SLOTS_NACKED, first[LATE_SLOTS_NACKED] + psn_t'(LATE_SLOTS_SEGMENTS));
  $display("late_slots: cycle %0d group %0d sent its %0d DATA", cycle, LATE_SLOTS_NACKED, LATE_SLOTS_SEGMENTS);

  // SLOW FULL SEGMENTS
  wait_cycles(LATE_SLOTS_GAP);
  slow = '{1, 2};
  foreach (slow[i]) add_segments(slow[i], LATE_SLOTS_SEGMENTS);
  $display("late_slots: cycle %0d groups 1 and 2 posted %0d full segments each", apb_done_cycle[0],
           LATE_SLOTS_SEGMENTS);
  wait_cycles(LATE_SLOTS_SETTLE);
  open_reads = late_slots_reads(slow, first_return);
  $display("late_slots: cycle %0d reads open by PSN:%s; the first falls due at cycle %0d", cycle, open_reads,
           first_return);
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0,
          $sformatf("late_slots: group %0d has no read open %0d cycles after its DOORBELL write", slow[i],
                    LATE_SLOTS_SETTLE));
  end

  // NEW DATA AND A REPAIR
  mark = network.sent_log.size();
  add_segments(LATE_SLOTS_SHORT, LATE_SLOTS_SEGMENTS);
  doorbell = apb_done_cycle[0];
  check(model.off(LATE_SLOTS_NACKED, model.cum_ack[LATE_SLOTS_NACKED]) <= LATE_SLOTS_LOST,
        $sformatf("late_slots: an ACK of 0x%06x covers the PSN 0x%06x to be NACKed",
                  model.cum_ack[LATE_SLOTS_NACKED], lost));
  network.inject(0, sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64,
                                        OPC_NACK, 0, LATE_SLOTS_NACKED, child_of[1], level_of[1], block_base(lost),
                                        64'h1 << (lost - block_base(lost)), empty), 0);
  nacked = cycle;
  $display("late_slots: cycle %0d group %0d posted %0d segments, cycle %0d NACK of group %0d PSN 0x%06x", doorbell,
           LATE_SLOTS_SHORT, LATE_SLOTS_SEGMENTS, nacked, LATE_SLOTS_NACKED, lost);

  // Each frame is followed past the bound, so that a late one shows how late
  repair_end = 0;
  data_end = 0;
  data_seen = 0;
  waiting = 0;
  counted = 1'b0;
  while ((repair_end == 0 || data_seen < LATE_SLOTS_SEGMENTS || cycle <= nacked + 64'(LATE_SLOTS_BOUND)) &&
         cycle < nacked + 64'(LATE_SLOTS_FOLLOW)) begin
    @(posedge clk);
    if (!counted && cycle >= nacked + 64'(LATE_SLOTS_BOUND)) begin
      counted = 1'b1;
      foreach (slow[i]) if (memory[0].reads_of(slow[i]) != 0 && model.data_next[slow[i]] == first[slow[i]]) waiting++;
    end
    while (mark < network.sent_log.size()) begin
      sal_tb_frame frame;
      frame = network.sent_log[mark];
      mark++;
      if (frame.src_node != 0) continue;
      if (frame.group() == LATE_SLOTS_NACKED && frame.opcode() == OPC_REPAIR && frame.psn() == lost &&
          repair_end == 0) begin
        repair_end = frame.ready_cycle;
        network.retire(ack_drop);
        network.retire(nack_drop);
      end
      if (frame.group() == LATE_SLOTS_SHORT && frame.opcode() == OPC_DATA) begin
        data_seen++;
        if (data_seen == LATE_SLOTS_SEGMENTS) data_end = frame.ready_cycle;
      end
    end
  end
  network.retire(ack_drop);
  network.retire(nack_drop);
  $display("late_slots: the REPAIR %s the NACK, the last of %0d DATA of group %0d %s its DOORBELL write, bound %0d; %0d slow groups still waited at the bound",
           late_slots_late(repair_end, nacked), data_seen, LATE_SLOTS_SHORT, late_slots_late(data_end, doorbell),
           LATE_SLOTS_BOUND, waiting);
  check(repair_end != 0 && repair_end <= nacked + 64'(LATE_SLOTS_BOUND),
        $sformatf("late_slots: the REPAIR of group %0d PSN 0x%06x %s the NACK, the bound is %0d", LATE_SLOTS_NACKED,
                  lost, late_slots_late(repair_end, nacked), LATE_SLOTS_BOUND));
  check(data_end != 0 && data_end <= doorbell + 64'(LATE_SLOTS_BOUND),
        $sformatf("late_slots: the last of group %0d's %0d DATA %s its DOORBELL write, the bound is %0d",
                  LATE_SLOTS_SHORT, LATE_SLOTS_SEGMENTS, late_slots_late(data_end, doorbell), LATE_SLOTS_BOUND));
  check(repair_end != 0 && repair_end < first_return && data_end != 0 && data_end < first_return,
        $sformatf("late_slots: the REPAIR ended at cycle %0d and group %0d's last DATA at %0d, a slow read could return from cycle %0d",
                  repair_end, LATE_SLOTS_SHORT, data_end, first_return));
  check(waiting == slow.size(),
        $sformatf("late_slots: only %0d of groups 1 and 2 still waited on host memory at the end of the bound", waiting));

  // Groups 1 and 2 finish with host memory answering at once
  foreach (slow[i]) begin
    memory[0].set_id_latency(slow[i], LATE_SLOTS_FAST_LOW, LATE_SLOTS_FAST_HIGH);
    memory[0].answer_now(slow[i]);
  end
  done = '{1, 2, LATE_SLOTS_NACKED, LATE_SLOTS_SHORT};
  foreach (done[i]) wait_done(done[i], 64'd200_000);
  foreach (done[i]) model.final_check(done[i], 0);

  // A FULL SEGMENT BESIDE SLOW ONES
  slow = '{3, 4};
  foreach (slow[i]) memory[0].set_id_latency(slow[i], LATE_SLOTS_SLOW_LATENCY, LATE_SLOTS_SLOW_LATENCY);
  foreach (slow[i]) add_segments(slow[i], LATE_SLOTS_SEGMENTS);
  wait_cycles(LATE_SLOTS_SETTLE);
  open_reads = late_slots_reads(slow, first_return);
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0 && model.data_next[slow[i]] == first[slow[i]],
          $sformatf("late_slots: group %0d has %0d reads open and sent up to PSN 0x%06x %0d cycles after its DOORBELL write, expected it to wait",
                    slow[i], memory[0].reads_of(slow[i]), model.data_next[slow[i]], LATE_SLOTS_SETTLE));
  end

  add_segments(LATE_SLOTS_FULL, 1);
  started = apb_done_cycle[0];
  $display("late_slots: cycle %0d group %0d posted a full segment, reads open by PSN:%s; the first falls due at cycle %0d",
           started, LATE_SLOTS_FULL, open_reads, first_return);
  limit = late_slots_full_limit();
  while (model.data_next[LATE_SLOTS_FULL] == first[LATE_SLOTS_FULL] && cycle < started + 64'(LATE_SLOTS_FOLLOW)) begin
    @(posedge clk);
  end
  first_data = model.data_next[LATE_SLOTS_FULL] == first[LATE_SLOTS_FULL] ? 0 : cycle;
  $display("late_slots: group %0d's first DATA %s its DOORBELL write, bound %0d; reads open:%s", LATE_SLOTS_FULL,
           late_slots_late(first_data, started), limit, memory[0].reads_text());
  check(first_data != 0 && first_data <= started + limit && first_data < first_return,
        $sformatf("late_slots: group %0d's first DATA %s its DOORBELL write, the bound is %0d and a slow read could return from cycle %0d",
                  LATE_SLOTS_FULL, late_slots_late(first_data, started), limit, first_return));

  // Everything completes once host memory answers at once
  foreach (slow[i]) begin
    memory[0].set_id_latency(slow[i], LATE_SLOTS_FAST_LOW, LATE_SLOTS_FAST_HIGH);
    memory[0].answer_now(slow[i]);
  end
  done = '{3, 4, LATE_SLOTS_FULL};
  foreach (done[i]) wait_done(done[i], 64'd200_000);
  foreach (done[i]) model.final_check(done[i], 0);
  expect_clean(1);
  finish();
endtask
