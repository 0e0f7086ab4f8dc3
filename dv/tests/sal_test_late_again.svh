localparam int unsigned LATE_AGAIN_GROUP = 5;            // streams before and after the slowdown
localparam int unsigned LATE_AGAIN_LENGTH = 256;
localparam int unsigned LATE_AGAIN_RING_LOG2 = 10;
localparam int unsigned LATE_AGAIN_FIRST_COUNT = 64;
localparam int unsigned LATE_AGAIN_SLOW_COUNT = 2;        // per slow group
localparam int unsigned LATE_AGAIN_SLOW_LATENCY = 30_000;
localparam int unsigned LATE_AGAIN_FAST_LOW = 8;
localparam int unsigned LATE_AGAIN_FAST_HIGH = 16;
localparam int unsigned LATE_AGAIN_DELAY = 1500;          // first slow read to group 5's second DOORBELL
localparam int unsigned LATE_AGAIN_BATCH = 8;
localparam int unsigned LATE_AGAIN_SPAN = 20_000;
localparam int unsigned LATE_AGAIN_PACE = 32'h0CDD;       // PACE_RATE at reset
localparam int unsigned LATE_AGAIN_READ_SLACK = 8;        // address handshake and issue choice of a read
localparam int unsigned LATE_AGAIN_PICK_SLACK = 256;      // DOORBELL write to the pick
localparam int unsigned LATE_AGAIN_TAIL_US = 1000;
localparam int unsigned LATE_AGAIN_SETTLE_MAX = 5000;

// Cycles of one frame of the group at the pacer's rate, rounded up
function automatic longint unsigned late_again_frame();
  return (64'(LATE_AGAIN_LENGTH) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) * 64'd256 / 64'(LATE_AGAIN_PACE) +
         64'd2;
endfunction

// Its single read at the longest latency, from the pick to the last beat
function automatic longint unsigned late_again_fetch();
  return 64'(LATE_AGAIN_READ_SLACK) + 64'(LATE_AGAIN_FAST_HIGH) + 64'(BURST_BEATS);
endfunction

// Group 5 is not slow and a slow read is in flight, so the last four slots
// and the last four reads are open to it. Its first segment is picked, read
// and sent with nothing of another group ahead of it on the MAC.
function automatic longint unsigned late_again_first_limit();
  return 64'(LATE_AGAIN_PICK_SLACK) + late_again_fetch() + late_again_frame();
endfunction

// End of a frame counted from a cycle, or how long it was watched for
function automatic string late_again_late(input longint unsigned ended, input longint unsigned from);
  if (ended == 0) return $sformatf("had not left %0d cycles after", LATE_AGAIN_SPAN);
  return $sformatf("ended %0d cycles after", ended - from);
endfunction

// Keeps at least a batch of the group queued, a batch at a time, within its ring
task automatic late_again_supply(input int unsigned group);
  int unsigned room;
  if (psn_offset(model.data_next[group], model.producer[group]) >= LATE_AGAIN_BATCH) return;
  room = (1 << LATE_AGAIN_RING_LOG2) - psn_offset(model.released[group], model.producer[group]);
  if (room != 0) add_segments(group, LATE_AGAIN_BATCH < room ? LATE_AGAIN_BATCH : room);
endtask

// Group 5 (256-byte segments) sends 64 segments alone and goes idle. Groups
// 1 and 2 then post two full segments each, and every read of theirs takes
// 30,000 cycles. Their waiting jobs hold 12 reads and 12 of the 16 slots.
// About 1,500 cycles after their first read, group 5 streams again. It must
// send its first DATA within a few hundred cycles and keep at least half the
// rate it had alone for 20,000 cycles, all before a slow read returns.
task automatic test_late_again();
  int unsigned slow[$];
  int unsigned groups[$];
  psn_t first[GROUPS];
  psn_t again;
  longint unsigned alone_first;
  longint unsigned alone_last;
  longint unsigned alone_count;
  longint unsigned slow_issue;
  longint unsigned first_return;
  longint unsigned doorbell;
  longint unsigned first_data;
  longint unsigned limit;
  longint unsigned line_count;
  int unsigned held[GROUPS];
  int unsigned sent;
  string open_reads;

  setup(1, 64'd300_000, 64'd6205);
  start();
  producer_on = 1'b0;
  memory[0].set_backpressure(100, LATE_AGAIN_FAST_LOW, LATE_AGAIN_FAST_HIGH);
  reg_write(0, REG_PARK_LIMIT, 32'd2);

  // A SYNC of a slow group that overtakes its DATA cannot be judged from the
  // wire, so the tail interval is kept past every slow read of the test.
  reg_write(0, REG_TAIL_INTERVAL, 32'(LATE_AGAIN_TAIL_US));
  model.tail_interval_us = LATE_AGAIN_TAIL_US;

  slow = '{1, 2};
  groups = slow;
  groups.push_back(LATE_AGAIN_GROUP);
  foreach (groups[i]) begin
    int unsigned g;
    g = groups[i];
    first[g] = psn_t'(random.next32());
    source_ring_log2[g] = LATE_AGAIN_RING_LOG2;
    open_group(g, first[g], g == LATE_AGAIN_GROUP ? LATE_AGAIN_LENGTH : SEG_BYTES_MAX, 0);
  end
  foreach (slow[i]) memory[0].set_id_latency(slow[i], LATE_AGAIN_SLOW_LATENCY, LATE_AGAIN_SLOW_LATENCY);

  // GROUP 5 ALONE
  add_segments(LATE_AGAIN_GROUP, LATE_AGAIN_FIRST_COUNT);
  limit = cycle + 64'd20_000;
  while (model.data_next[LATE_AGAIN_GROUP] == first[LATE_AGAIN_GROUP] && cycle < limit) @(posedge clk);
  alone_first = cycle;
  while (model.data_next[LATE_AGAIN_GROUP] != model.producer[LATE_AGAIN_GROUP] && cycle < limit) @(posedge clk);
  alone_last = cycle;
  check(model.data_next[LATE_AGAIN_GROUP] == model.producer[LATE_AGAIN_GROUP],
        $sformatf("late_again: group %0d sent %0d of its %0d DATA alone in 20,000 cycles", LATE_AGAIN_GROUP,
                  model.off(LATE_AGAIN_GROUP, model.data_next[LATE_AGAIN_GROUP]), LATE_AGAIN_FIRST_COUNT));
  if (alone_last <= alone_first) alone_last = alone_first + 1;
  alone_count = 64'(LATE_AGAIN_FIRST_COUNT - 1) * 64'(LATE_AGAIN_SPAN) / (alone_last - alone_first);
  line_count = 64'(LATE_AGAIN_SPAN) * 64'(LINE_CREDIT_PER_CYCLE) /
               (64'(LATE_AGAIN_LENGTH) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) / 64'(LINE_COST_PER_BYTE);
  $display("late_again: group %0d alone sent %0d DATA from cycle %0d to %0d, %0d in %0d cycles at that rate (the line carries %0d)",
           LATE_AGAIN_GROUP, LATE_AGAIN_FIRST_COUNT, alone_first, alone_last, alone_count, LATE_AGAIN_SPAN,
           line_count);

  // SLOW FULL SEGMENTS
  foreach (slow[i]) add_segments(slow[i], LATE_AGAIN_SLOW_COUNT);
  limit = cycle + 64'(LATE_AGAIN_SETTLE_MAX);
  while (memory[0].reads_of(1) + memory[0].reads_of(2) == 0 && cycle < limit) @(posedge clk);
  slow_issue = cycle;
  check(memory[0].reads_of(1) + memory[0].reads_of(2) != 0,
        $sformatf("late_again: groups 1 and 2 issued no read in the %0d cycles after their DOORBELL writes",
                  LATE_AGAIN_SETTLE_MAX));
  $display("late_again: cycle %0d first read of groups 1 and 2, %0d cycles after group %0d's last DATA", slow_issue,
           slow_issue - alone_last, LATE_AGAIN_GROUP);
  while (cycle < slow_issue + 64'(LATE_AGAIN_DELAY)) @(posedge clk);
  first_return = late_reads_first_return(slow);
  foreach (slow[i]) begin
    held[slow[i]] = memory[0].reads_of(slow[i]);
    check(held[slow[i]] != 0 && model.data_next[slow[i]] == first[slow[i]],
          $sformatf("late_again: group %0d has %0d reads open and sent up to PSN 0x%06x %0d cycles after its first read, expected it to wait",
                    slow[i], held[slow[i]], model.data_next[slow[i]], LATE_AGAIN_DELAY));
  end

  // GROUP 5 STREAMS AGAIN
  again = model.producer[LATE_AGAIN_GROUP];
  add_segments(LATE_AGAIN_GROUP, LATE_AGAIN_BATCH);
  doorbell = apb_done_cycle[0];
  open_reads = memory[0].reads_text();
  $display("late_again: cycle %0d group %0d posts again with reads open:%s; the first slow read falls due at cycle %0d",
           doorbell, LATE_AGAIN_GROUP, open_reads, first_return);
  first_data = 0;
  while (cycle < doorbell + 64'(LATE_AGAIN_SPAN)) begin
    @(posedge clk);
    if (first_data == 0 && model.data_next[LATE_AGAIN_GROUP] != again) first_data = cycle;
    late_again_supply(LATE_AGAIN_GROUP);
  end
  sent = model.off(LATE_AGAIN_GROUP, model.data_next[LATE_AGAIN_GROUP]) - model.off(LATE_AGAIN_GROUP, again);
  limit = late_again_first_limit();
  $display("late_again: group %0d's first DATA %s its DOORBELL write, bound %0d; %0d DATA in %0d cycles, alone %0d, expected at least %0d; reads open:%s",
           LATE_AGAIN_GROUP, late_again_late(first_data, doorbell), limit, sent, LATE_AGAIN_SPAN, alone_count,
           alone_count / 2, memory[0].reads_text());

  // CHECKS
  check(first_data != 0 && first_data <= doorbell + limit,
        $sformatf("late_again: group %0d's first DATA %s its DOORBELL write, the bound is %0d, reads open then:%s",
                  LATE_AGAIN_GROUP, late_again_late(first_data, doorbell), limit, open_reads));

  // The rule of the last four slots lets group 5 take one only while no job
  // of its own waits on host data, so its fetches no longer overlap one
  // another. Each still overlaps the frame ahead of it. One read at the
  // longest latency takes 40 cycles and two frames at the pacer 56, which
  // leaves 16 cycles for the pick, so group 5 keeps at least half the rate
  // that it has alone at the line.
  check(64'(sent) * 64'd2 >= alone_count,
        $sformatf("late_again: group %0d sent %0d DATA in the %0d cycles after its DOORBELL write while groups 1 and 2 waited, expected at least %0d (half of %0d alone)",
                  LATE_AGAIN_GROUP, sent, LATE_AGAIN_SPAN, alone_count / 2, alone_count));
  check(cycle < first_return,
        $sformatf("late_again: the measured stretch ended at cycle %0d, after a slow read fell due at cycle %0d", cycle,
                  first_return));
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0 && model.data_next[slow[i]] == first[slow[i]],
          $sformatf("late_again: group %0d no longer waited on host memory at the end of the stretch", slow[i]));
  end

  // DRAIN
  // The open slow reads return on their own, and later reads are fast
  foreach (slow[i]) memory[0].set_id_latency(slow[i], LATE_AGAIN_FAST_LOW, LATE_AGAIN_FAST_HIGH);
  foreach (groups[i]) wait_done(groups[i], 64'd100_000);
  foreach (groups[i]) model.final_check(groups[i], 0);
  expect_clean(1);
  finish();
endtask
