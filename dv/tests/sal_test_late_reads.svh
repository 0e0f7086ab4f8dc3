localparam int unsigned LATE_READS_QUIET = 11;       // enabled, posts only once the others wait
localparam int unsigned LATE_READS_POSTED = 60;
localparam int unsigned LATE_READS_BATCH = 16;
localparam int unsigned LATE_READS_RING_LOG2 = 10;
localparam int unsigned LATE_READS_HOLD = 2000;       // slowdown to group 11's DOORBELL
localparam int unsigned LATE_READS_QUIET_COUNT = 1200;
localparam int unsigned LATE_READS_FIRST_WAIT = 1000;  // a reserved read and slot give one 256-byte fetch and frame
localparam int unsigned LATE_READS_SPAN = 25_000;     // ends before the first slow read can return
localparam int unsigned LATE_READS_JOIN_WAIT = 3000;  // four reserved reads and a block: a full segment read one burst at a time and three short frames, in either order
localparam int unsigned LATE_READS_FULL_COUNT = 4;
localparam int unsigned LATE_READS_SHORT_COUNT = 16;

// Cycle at which the first open read of the listed ARIDs falls due
function automatic longint unsigned late_reads_first_return(input int unsigned groups[$]);
  longint unsigned first;
  first = 64'hFFFF_FFFF_FFFF_FFFF;
  foreach (memory[0].reads[i]) begin
    foreach (groups[j]) begin
      if (memory[0].reads[i].id == groups[j] && memory[0].reads[i].ready_cycle < first) begin
        first = memory[0].reads[i].ready_cycle;
      end
    end
  end
  return first;
endfunction

// Group 4 (full segments) and groups 7 to 10 (256 bytes) stream with host
// memory answering after 10 cycles, and group 11 is enabled with nothing
// posted. Their reads then take 30,000 cycles, and 2,000 cycles later group 11
// starts to post. It must find a read and a slot at once and keep its share of
// the line, a sixth, while the five others wait.
//
// In the second part eight groups of 1 KiB segments hold what reads and slots
// they can when four idle groups start together, one of full segments and
// three of 256 bytes. Each must send its first DATA long before a slow read
// returns.
task automatic test_late_reads();
  int unsigned groups[$];
  int unsigned slow[$];
  int unsigned late[$];
  psn_t first;
  psn_t late_first[GROUPS];
  longint unsigned late_data[GROUPS];
  int unsigned sent_before;
  int unsigned sent;
  longint unsigned line_count;
  longint unsigned doorbell;
  longint unsigned asked;
  longint unsigned first_return;
  longint unsigned first_data;
  longint unsigned limit;
  int unsigned waiting;

  setup(1, 64'd600_000, 64'd4416);
  start();
  producer_batch = LATE_READS_BATCH;
  memory[0].set_backpressure(100, SLOW_READS_QUICK, SLOW_READS_QUICK);
  reg_write(0, REG_PARK_LIMIT, 32'd2);

  // FIVE GROUPS STREAMING, GROUP 11 IDLE
  slow = '{4, 7, 8, 9, 10};
  groups = slow;
  groups.push_back(LATE_READS_QUIET);
  foreach (groups[i]) begin
    source_ring_log2[groups[i]] = LATE_READS_RING_LOG2;
    open_group(groups[i], psn_t'(random.next32()), groups[i] == 4 ? SEG_BYTES_MAX : SLOW_READS_FAST_LENGTH, 1);
  end
  foreach (slow[i]) stream(slow[i], LATE_READS_POSTED);
  wait_cycles(SLOW_READS_WARMUP);
  foreach (slow[i]) begin
    check(model.data_next[slow[i]] != model.start[slow[i]],
          $sformatf("late_reads: group %0d sent no DATA while host memory answered at once", slow[i]));
  end

  // FIVE GROUPS WAIT ON HOST MEMORY
  foreach (slow[i]) memory[0].set_id_latency(slow[i], SLOW_READS_LATENCY, SLOW_READS_LATENCY);
  $display("late_reads: cycle %0d reads of groups 4 and 7 to 10 slowed to %0d cycles", cycle, SLOW_READS_LATENCY);
  wait_cycles(LATE_READS_HOLD);
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0,
          $sformatf("late_reads: group %0d has no read open %0d cycles into the slowdown", slow[i], LATE_READS_HOLD));
  end

  // Group 11 posts
  first = model.producer[LATE_READS_QUIET];
  add_segments(LATE_READS_QUIET, LATE_READS_BATCH);
  doorbell = apb_done_cycle[0];
  first_return = late_reads_first_return(slow);
  $display("late_reads: group %0d DOORBELL at cycle %0d with %0d reads open:%s; the first falls due at cycle %0d",
           LATE_READS_QUIET, doorbell, memory[0].reads.size(), memory[0].reads_text(), first_return);
  stream(LATE_READS_QUIET, LATE_READS_QUIET_COUNT - LATE_READS_BATCH);
  limit = doorbell + 64'(LATE_READS_FIRST_WAIT);
  while (model.data_next[LATE_READS_QUIET] == first && cycle <= limit) @(posedge clk);
  first_data = cycle;
  $display("late_reads: group %0d's first DATA ended at cycle %0d, %0d cycles after its DOORBELL", LATE_READS_QUIET,
           first_data, first_data - doorbell);
  check(model.data_next[LATE_READS_QUIET] != first,
        $sformatf("late_reads: group %0d sent no DATA in the %0d cycles after its DOORBELL, reads open:%s",
                  LATE_READS_QUIET, LATE_READS_FIRST_WAIT, memory[0].reads_text()));

  // Its share while the others wait
  sent_before = model.off(LATE_READS_QUIET, model.data_next[LATE_READS_QUIET]);
  wait_cycles(LATE_READS_SPAN);
  sent = model.off(LATE_READS_QUIET, model.data_next[LATE_READS_QUIET]) - sent_before;
  line_count = slow_reads_line(64'(LATE_READS_SPAN));
  $display("late_reads: group %0d sent %0d DATA in %0d cycles while five groups waited, the line carries %0d; reads open:%s",
           LATE_READS_QUIET, sent, LATE_READS_SPAN, line_count, memory[0].reads_text());
  check(cycle < first_return,
        $sformatf("late_reads: the measured stretch ended at cycle %0d, after a slow read fell due at cycle %0d", cycle,
                  first_return));
  check(64'(sent) * 64'(groups.size()) >= line_count,
        $sformatf("late_reads: group %0d sent %0d DATA in %0d cycles while five groups waited on host memory, expected at least %0d (1/%0d of the line)",
                  LATE_READS_QUIET, sent, LATE_READS_SPAN, line_count / 64'(groups.size()), groups.size()));
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0,
          $sformatf("late_reads: group %0d has no read open at the end of the measured stretch", slow[i]));
  end
  slow_reads_close(groups);

  // EIGHT GROUPS HOLD WHAT THEY CAN
  slow = '{0, 1, 2, 3, 5, 6, 12, 13};
  late = '{4, 7, 8, 9};
  foreach (slow[i]) begin
    open_group(slow[i], psn_t'(random.next32()), SLOW_READS_LATE_LENGTH, 1);
    stream(slow[i], 40);
  end
  foreach (late[i]) begin
    late_first[late[i]] = psn_t'(random.next32());
    open_group(late[i], late_first[late[i]], late[i] == 4 ? SEG_BYTES_MAX : SLOW_READS_FAST_LENGTH, 1);
  end
  wait_cycles(SLOW_READS_WARMUP);
  foreach (slow[i]) memory[0].set_id_latency(slow[i], SLOW_READS_LATENCY, SLOW_READS_LATENCY);
  wait_cycles(2 * SLOW_READS_SETTLE);

  // Four idle groups start together
  foreach (late[i]) begin
    stream(late[i], late[i] == 4 ? LATE_READS_FULL_COUNT : LATE_READS_SHORT_COUNT);
    late_data[late[i]] = 0;
  end
  asked = cycle;
  first_return = late_reads_first_return(slow);
  $display("late_reads: cycle %0d groups 4, 7, 8 and 9 start with %0d reads open:%s; the first falls due at cycle %0d",
           asked, memory[0].reads.size(), memory[0].reads_text(), first_return);
  waiting = late.size();
  while (waiting != 0 && cycle <= asked + 64'(LATE_READS_JOIN_WAIT)) begin
    @(posedge clk);
    foreach (late[i]) begin
      if (late_data[late[i]] == 0 && model.data_next[late[i]] != late_first[late[i]]) begin
        late_data[late[i]] = cycle;
        waiting--;
      end
    end
  end
  foreach (late[i]) begin
    if (late_data[late[i]] != 0) begin
      $display("late_reads: group %0d's first DATA ended %0d cycles after the start", late[i],
               late_data[late[i]] - asked);
    end
    check(late_data[late[i]] != 0,
          $sformatf("late_reads: group %0d sent no DATA in the %0d cycles after the start, reads open:%s", late[i],
                    LATE_READS_JOIN_WAIT, memory[0].reads_text()));
  end
  check(cycle < first_return,
        $sformatf("late_reads: the late groups were watched to cycle %0d, after a slow read fell due at cycle %0d",
                  cycle, first_return));
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0,
          $sformatf("late_reads: group %0d has no read open once the late groups sent", slow[i]));
  end
  foreach (late[i]) slow.push_back(late[i]);
  slow_reads_close(slow);
  finish();
endtask
