// Group 4 fetches full segments from a host memory that answers its ARID after
// 30,000 cycles, while group 11 streams 256-byte segments with fast reads.
// Group 4 parks behind PARK_LIMIT, and group 11 must keep sending meanwhile.
localparam int unsigned SLOW_GROUP_SLOW = 4;
localparam int unsigned SLOW_GROUP_FAST = 11;
localparam int unsigned SLOW_GROUP_LATENCY = 30_000;
localparam int unsigned SLOW_GROUP_SPAN = 29_000;
localparam int unsigned SLOW_GROUP_SLOW_LENGTH = 4096;
localparam int unsigned SLOW_GROUP_FAST_LENGTH = 256;
localparam int unsigned SLOW_GROUP_PERCENT = 50;  // of the line rate for the fast group

task automatic test_slow_group();
  psn_t first_slow;
  psn_t first_fast;
  int unsigned sent_before;
  int unsigned sent;
  longint unsigned line_count;

  setup(1, 64'd400_000, 64'd707);
  start();
  memory[0].set_id_latency(SLOW_GROUP_SLOW, SLOW_GROUP_LATENCY, SLOW_GROUP_LATENCY);
  reg_write(0, REG_PARK_LIMIT, 32'h2);

  // The slow group starts first and has segments queued throughout
  first_slow = psn_t'(random.next32());
  open_group(SLOW_GROUP_SLOW, first_slow, SLOW_GROUP_SLOW_LENGTH, 1);
  stream(SLOW_GROUP_SLOW, 64);
  wait_cycles(400);
  first_fast = psn_t'(random.next32());
  open_group(SLOW_GROUP_FAST, first_fast, SLOW_GROUP_FAST_LENGTH, 1);
  stream(SLOW_GROUP_FAST, 4000);

  // FAST GROUP WHILE THE SLOW ONE WAITS
  wait_cycles(1000);
  sent_before = model.off(SLOW_GROUP_FAST, model.data_next[SLOW_GROUP_FAST]);
  wait_cycles(SLOW_GROUP_SPAN);
  sent = model.off(SLOW_GROUP_FAST, model.data_next[SLOW_GROUP_FAST]) - sent_before;
  line_count = 64'(SLOW_GROUP_SPAN) * 64'(LINE_CREDIT_PER_CYCLE) /
               (64'(SLOW_GROUP_FAST_LENGTH) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) /
               64'(LINE_COST_PER_BYTE);
  $display("slow_group: group %0d sent %0d DATA in %0d cycles, the line carries %0d; group %0d sent %0d, peak %0d reads",
           SLOW_GROUP_FAST, sent, SLOW_GROUP_SPAN, line_count, SLOW_GROUP_SLOW,
           model.off(SLOW_GROUP_SLOW, model.data_next[SLOW_GROUP_SLOW]), memory[0].peak_reads);
  check(64'(sent) * 100 >= line_count * SLOW_GROUP_PERCENT,
        $sformatf("group %0d sent %0d DATA in %0d cycles while group %0d waited on host memory, expected at least %0d",
                  SLOW_GROUP_FAST, sent, SLOW_GROUP_SPAN, SLOW_GROUP_SLOW, line_count * SLOW_GROUP_PERCENT / 100));

  // The slow group's reads are still out, so the run ends here
  finish();
endtask
