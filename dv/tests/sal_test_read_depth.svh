// One group of 256-byte segments with every host read answered after 192
// cycles. The group may hold 12 reads of 256 bytes in flight, which cover that
// latency, so DATA must leave at the line rate once the fetch has filled.
localparam int unsigned READ_DEPTH_LENGTH = 256;
localparam int unsigned READ_DEPTH_LATENCY = 192;
localparam int unsigned READ_DEPTH_SEGMENTS = 2400;
localparam int unsigned READ_DEPTH_WARMUP = 400;
localparam int unsigned READ_DEPTH_MEASURED = 1500;
localparam int unsigned READ_DEPTH_PERCENT = 95;  // of the line rate, for MAC credit rounding
localparam int unsigned READ_DEPTH_READS = 12;  // one group's reads in flight
localparam int unsigned READ_DEPTH_GROUP = 0;

task automatic test_read_depth();
  psn_t first;
  longint unsigned begin_cycle;
  longint unsigned span;
  longint unsigned line_span;
  int unsigned peak;
  int unsigned peak_filling;
  int unsigned peak_draining;

  setup(1, 64'd400_000, 64'd808);
  start();
  memory[0].set_backpressure(100, READ_DEPTH_LATENCY, READ_DEPTH_LATENCY);
  reg_write(0, REG_PARK_LIMIT, 32'h0);
  reg_write(0, REG_PACE_RATE, 32'hFFFF);
  producer_batch = 128;

  first = psn_t'(random.next32());
  open_group(0, first, READ_DEPTH_LENGTH, 1);
  stream(0, READ_DEPTH_SEGMENTS);

  // RATE ONCE THE FETCH HAS FILLED
  wait_sent(0, first + psn_t'(READ_DEPTH_WARMUP));
  peak_filling = memory[0].peak_of(READ_DEPTH_GROUP);
  memory[0].peak_reads = 0;
  memory[0].clear_read_peaks();
  begin_cycle = cycle;
  wait_sent(0, first + psn_t'(READ_DEPTH_WARMUP + READ_DEPTH_MEASURED));
  span = cycle - begin_cycle;
  peak = memory[0].peak_of(READ_DEPTH_GROUP);

  // A DATA takes its bytes plus the Ethernet, IP, UDP and transport headers
  // and the wire overhead on the 10 Gb/s line.
  line_span = 64'(READ_DEPTH_MEASURED) * (64'(READ_DEPTH_LENGTH) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) *
              64'(LINE_COST_PER_BYTE) / 64'(LINE_CREDIT_PER_CYCLE);
  $display("read_depth: %0d DATA in %0d cycles, %0d at the line rate, peak %0d reads in flight",
           READ_DEPTH_MEASURED, span, line_span, peak);
  // With the buffer full the frames on the wire, not the reads, set the pace,
  // so fewer than 12 reads can cover the latency in the measured stretch.
  check(peak_filling == READ_DEPTH_READS,
        $sformatf("group %0d held at most %0d reads in flight while its fetch filled, expected %0d",
                  READ_DEPTH_GROUP, peak_filling, READ_DEPTH_READS));
  check(span * READ_DEPTH_PERCENT <= line_span * 100,
        $sformatf("%0d DATA of %0d bytes took %0d cycles, the line carries them in %0d (%0d %% of the line rate)",
                  READ_DEPTH_MEASURED, READ_DEPTH_LENGTH, span, line_span, line_span * 100 / span));

  wait_done(0, 64'd200_000);
  model.final_check(0, 0);

  // Never above 12, while the fetch fills and after the measured stretch as well
  peak_draining = memory[0].peak_of(READ_DEPTH_GROUP);
  $display("read_depth: peak %0d reads in flight before the measured stretch, %0d from its start to the end",
           peak_filling, peak_draining);
  check(peak_filling <= READ_DEPTH_READS && peak_draining <= READ_DEPTH_READS,
        $sformatf("group %0d held %0d reads in flight while its fetch filled and %0d later, at most %0d allowed",
                  READ_DEPTH_GROUP, peak_filling, peak_draining, READ_DEPTH_READS));
  finish();
endtask
