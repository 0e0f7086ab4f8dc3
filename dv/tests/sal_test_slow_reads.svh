localparam int unsigned SLOW_READS_FAST = 11;
localparam int unsigned SLOW_READS_FAST_LENGTH = 256;
localparam int unsigned SLOW_READS_LATENCY = 30_000;
localparam int unsigned SLOW_READS_QUICK = 10;
localparam int unsigned SLOW_READS_WARMUP = 3000;
localparam int unsigned SLOW_READS_SETTLE = 500;    // with the span, ends before a slow read can return
localparam int unsigned SLOW_READS_SPAN = 29_000;
localparam int unsigned SLOW_READS_LATE_SPAN = 10_000;
localparam int unsigned SLOW_READS_FIRST_WAIT = 1000;  // a free read to group 11's first DATA on the wire
localparam int unsigned SLOW_READS_LATE_LENGTH = 1024;

// DATA of 256 bytes that the line carries in a number of cycles
function automatic longint unsigned slow_reads_line(input longint unsigned cycles);
  return cycles * 64'(LINE_CREDIT_PER_CYCLE) /
         (64'(SLOW_READS_FAST_LENGTH) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) / 64'(LINE_COST_PER_BYTE);
endfunction

// Brings every listed group to the end of what it was given, with host memory
// answering at once, and closes it
task automatic slow_reads_close(input int unsigned groups[$]);
  foreach (groups[i]) begin
    target[groups[i]] = model.producer[groups[i]];
    memory[0].set_id_latency(groups[i], SLOW_READS_QUICK, SLOW_READS_QUICK);
    memory[0].answer_now(groups[i]);
  end
  foreach (groups[i]) wait_done(groups[i], 64'd300_000);
  foreach (groups[i]) model.final_check(groups[i], 0);
  foreach (groups[i]) begin
    close_source_group(groups[i]);
    close_receiver_group(1, groups[i]);
  end
endtask

// Groups 4 (full segments) and 7 to 10 stream beside group 11 (256 bytes)
// with every host read answered after 10 cycles. From one cycle on, the reads
// of all but group 11 take 30,000 cycles, and group 11 must keep a part of the
// line while they wait: its share, a sixth, as the six groups have equal
// SHARE, or half the line with half_line set. With PARK_LIMIT 2 the jobs of
// the five waiting groups could hold all 16 transmit-buffer slots but for the
// slots they must leave to groups with no job waiting on host data; with
// PARK_LIMIT 1 they hold eight.
//
// In the second part eight groups of 1 KiB segments hold what reads they can
// when group 11 starts. Group 11 must still send its first DATA within 1,000
// cycles of its enable, long before a slow read returns, and must then keep a
// part of the line: its share, a ninth, or half.
task automatic slow_reads_run(input int unsigned park, input bit half_line);
  int unsigned groups[$];
  int unsigned slow[$];
  psn_t first;
  int unsigned sent_before;
  int unsigned sent;
  int unsigned held;
  int unsigned parts;
  longint unsigned line_count;
  longint unsigned started;
  longint unsigned first_return;
  longint unsigned first_data;
  longint unsigned limit;

  setup(1, 64'd800_000, 64'd2323);
  start();
  memory[0].set_backpressure(100, SLOW_READS_QUICK, SLOW_READS_QUICK);
  reg_write(0, REG_PARK_LIMIT, 32'(park));

  // SIX GROUPS STREAMING
  slow = '{4, 7, 8, 9, 10};
  groups = slow;
  groups.push_back(SLOW_READS_FAST);
  foreach (groups[i]) begin
    open_group(groups[i], psn_t'(random.next32()), groups[i] == 4 ? SEG_BYTES_MAX : SLOW_READS_FAST_LENGTH, 1);
    stream(groups[i], groups[i] == 4 ? 32 : (groups[i] == SLOW_READS_FAST ? 3000 : 100));
  end
  wait_cycles(SLOW_READS_WARMUP);
  foreach (groups[i]) begin
    check(model.data_next[groups[i]] != model.start[groups[i]],
          $sformatf("slow_reads: group %0d sent no DATA while host memory answered at once", groups[i]));
  end

  // FIVE GROUPS WAIT ON HOST MEMORY
  foreach (slow[i]) memory[0].set_id_latency(slow[i], SLOW_READS_LATENCY, SLOW_READS_LATENCY);
  wait_cycles(SLOW_READS_SETTLE);
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0,
          $sformatf("slow_reads: group %0d has no read open %0d cycles into the slowdown", slow[i], SLOW_READS_SETTLE));
  end
  sent_before = model.off(SLOW_READS_FAST, model.data_next[SLOW_READS_FAST]);
  wait_cycles(SLOW_READS_SPAN);
  sent = model.off(SLOW_READS_FAST, model.data_next[SLOW_READS_FAST]) - sent_before;
  line_count = slow_reads_line(64'(SLOW_READS_SPAN));
  $display("slow_reads: group %0d sent %0d DATA in %0d cycles while five groups waited, the line carries %0d; reads open:%s",
           SLOW_READS_FAST, sent, SLOW_READS_SPAN, line_count, memory[0].reads_text());
  parts = half_line ? 2 : groups.size();
  check(64'(sent) * 64'(parts) >= line_count,
        $sformatf("slow_reads: group %0d sent %0d DATA in %0d cycles while five groups waited on host memory, expected at least %0d (1/%0d of the line)",
                  SLOW_READS_FAST, sent, SLOW_READS_SPAN, line_count / 64'(parts), parts));
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0,
          $sformatf("slow_reads: group %0d has no read open at the end of the measured stretch", slow[i]));
  end
  slow_reads_close(groups);

  // EIGHT GROUPS WAIT ON HOST MEMORY
  slow = '{0, 1, 2, 3, 5, 6, 12, 13};
  foreach (slow[i]) begin
    open_group(slow[i], psn_t'(random.next32()), SLOW_READS_LATE_LENGTH, 1);
    stream(slow[i], 40);
  end
  wait_cycles(SLOW_READS_WARMUP);
  foreach (slow[i]) memory[0].set_id_latency(slow[i], SLOW_READS_LATENCY, SLOW_READS_LATENCY);
  limit = cycle + 64'(SLOW_READS_SETTLE);
  while (memory[0].reads.size() < READS_MAX && cycle < limit) @(posedge clk);
  wait_cycles(SLOW_READS_SETTLE);
  held = memory[0].reads.size();
  first_return = 64'hFFFF_FFFF_FFFF_FFFF;
  foreach (memory[0].reads[i]) begin
    if (memory[0].reads[i].ready_cycle < first_return) first_return = memory[0].reads[i].ready_cycle;
  end

  // Group 11 starts again from a new PSN
  first = psn_t'(random.next32());
  open_group(SLOW_READS_FAST, first, SLOW_READS_FAST_LENGTH, 1);
  stream(SLOW_READS_FAST, 3000);
  started = apb_done_cycle[0];
  $display("slow_reads: group %0d enabled at cycle %0d with %0d reads open:%s; the first falls due at cycle %0d",
           SLOW_READS_FAST, started, held, memory[0].reads_text(), first_return);
  limit = started + 64'(SLOW_READS_FIRST_WAIT);
  while (model.data_next[SLOW_READS_FAST] == first && cycle <= limit) @(posedge clk);
  first_data = cycle;
  $display("slow_reads: group %0d's first DATA ended at cycle %0d, %0d cycles after its enable", SLOW_READS_FAST,
           first_data, first_data - started);
  check(model.data_next[SLOW_READS_FAST] != first,
        $sformatf("slow_reads: group %0d sent no DATA by cycle %0d, %0d cycles after its enable with %0d reads held",
                  SLOW_READS_FAST, limit, SLOW_READS_FIRST_WAIT, held));

  // It streams from then on
  sent_before = model.off(SLOW_READS_FAST, model.data_next[SLOW_READS_FAST]);
  wait_cycles(SLOW_READS_LATE_SPAN);
  sent = model.off(SLOW_READS_FAST, model.data_next[SLOW_READS_FAST]) - sent_before;
  line_count = slow_reads_line(64'(SLOW_READS_LATE_SPAN));
  $display("slow_reads: group %0d sent %0d DATA in the %0d cycles after its first, the line carries %0d; reads open:%s",
           SLOW_READS_FAST, sent, SLOW_READS_LATE_SPAN, line_count, memory[0].reads_text());
  parts = half_line ? 2 : slow.size() + 1;
  check(64'(sent) * 64'(parts) >= line_count,
        $sformatf("slow_reads: group %0d sent %0d DATA in the %0d cycles after its first, expected at least %0d (1/%0d of the line)",
                  SLOW_READS_FAST, sent, SLOW_READS_LATE_SPAN, line_count / 64'(parts), parts));
  slow.push_back(SLOW_READS_FAST);
  slow_reads_close(slow);
  finish();
endtask

// Group 11's share with the default PARK_LIMIT 2. +SLOW_READS_HALF asks half
// the line instead, and +SLOW_READS_PARK=n sets PARK_LIMIT.
task automatic test_slow_reads();
  int unsigned park;
  if (!$value$plusargs("SLOW_READS_PARK=%d", park)) park = 2;
  slow_reads_run(park, $test$plusargs("SLOW_READS_HALF") != 0);
endtask
