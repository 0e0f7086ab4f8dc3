localparam int unsigned BUFFER_REPAIR_SHORT = 6;           // group of 256-byte segments
localparam int unsigned BUFFER_REPAIR_FULL = 9;            // group of 4,096-byte segments
localparam int unsigned BUFFER_REPAIR_SHORT_LENGTH = 256;
localparam int unsigned BUFFER_REPAIR_SEGMENTS = 2100;     // per group
localparam int unsigned BUFFER_REPAIR_LEAD = 50;           // PSNs before the first loss
localparam int unsigned BUFFER_REPAIR_SPACING = 100;       // one loss in every 100 PSNs
localparam int unsigned BUFFER_REPAIR_LOSSES = 20;
localparam int unsigned BUFFER_REPAIR_LEAF = 2;
localparam int unsigned BUFFER_REPAIR_LATENCY = 192;       // every host read after 2 us
localparam int unsigned BUFFER_REPAIR_READS_GROUP = 12;
localparam int unsigned BUFFER_REPAIR_PACE = 32'h0CDD;     // PACE_RATE at reset

// Time of one frame with this payload at the pacer's rate, rounded up
function automatic longint unsigned buffer_repair_frame_cycles(input int unsigned payload);
  return (64'(payload) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) * 64'd256 / 64'(BUFFER_REPAIR_PACE) + 64'd2;
endfunction

// Longest wait of a repair from its NACK at the source to its last beat. The
// repair job takes the next slot, but it is taken only after the job ahead of
// it, which can be a full segment waiting for four free slots. That job
// waits at most for the 16 KiB in the buffer and the frame on the wire to
// leave, needs two read latencies and its 256 beats for its 16 reads at 12
// per group, and its frame can leave ahead of the repair. The repair then
// waits for its own read and frame, with a CONFIRM on either side of it.
function automatic longint unsigned buffer_repair_limit();
  longint unsigned limit;
  limit = 64'(TX_SLOTS) * buffer_repair_frame_cycles(1024);
  limit += buffer_repair_frame_cycles(SEG_BYTES_MAX);
  limit += 64'd2 * 64'(BUFFER_REPAIR_LATENCY) + 64'(SEG_BEATS_MAX) + buffer_repair_frame_cycles(SEG_BYTES_MAX);
  limit += 64'(BUFFER_REPAIR_LATENCY) + 64'(BUFFER_REPAIR_SHORT_LENGTH) / 64'(KEEP_W) +
           buffer_repair_frame_cycles(BUFFER_REPAIR_SHORT_LENGTH);
  limit += 64'd2 * buffer_repair_frame_cycles(0);
  return limit;
endfunction

// A group of 256-byte segments loses 1 % of its DATA at one leaf while a group
// of full segments shares the transmit buffer, every host read taking 2 us and
// parking off.
task automatic test_buffer_repair();
  psn_t first_short;
  psn_t first_full;
  sal_tb_trials trials;
  longint unsigned limit;
  longint unsigned worst;
  int unsigned placed;
  int unsigned timed;
  int unsigned unplanned;
  int unsigned buffer_drops;

  setup(2, 64'd2_000_000, 64'd6262);
  start();
  network.tracking = 1'b1;
  memory[0].set_backpressure(100, BUFFER_REPAIR_LATENCY, BUFFER_REPAIR_LATENCY);
  for (int n = 1; n <= 2; n++) memory[n].set_backpressure(100, 0, 0);
  reg_write(0, REG_PARK_LIMIT, 32'h0);
  producer_batch = 128;

  first_short = psn_t'(random.next32());
  first_full = psn_t'(random.next32());
  open_group(BUFFER_REPAIR_SHORT, first_short, BUFFER_REPAIR_SHORT_LENGTH, 1);
  open_group(BUFFER_REPAIR_FULL, first_full, SEG_BYTES_MAX, 1);

  // One loss at a random place in every 100 PSNs of the short group
  trials = new(network);
  for (int i = 0; i < int'(BUFFER_REPAIR_LOSSES); i++) begin
    trials.plan(BUFFER_REPAIR_SHORT,
                psn_add(first_short, BUFFER_REPAIR_LEAD + i * BUFFER_REPAIR_SPACING +
                        random.range(0, BUFFER_REPAIR_SPACING - 1)), BUFFER_REPAIR_LEAF);
  end
  stream(BUFFER_REPAIR_SHORT, BUFFER_REPAIR_SEGMENTS);
  stream(BUFFER_REPAIR_FULL, BUFFER_REPAIR_SEGMENTS);

  wait_done(BUFFER_REPAIR_SHORT, 64'd1_500_000);
  wait_done(BUFFER_REPAIR_FULL, 64'd500_000);
  model.final_check(BUFFER_REPAIR_SHORT, 0);
  model.final_check(BUFFER_REPAIR_FULL, 0);
  for (int n = 1; n <= 2; n++) expect_clean(n, 1'b1);
  trials.evaluate();

  // LOSSES
  placed = 0;
  for (int i = 0; i < int'(trials.size()); i++) begin
    int slowest;
    checks++;
    if (trials.worst_placement(i, model, slowest) != sal_tb_trials::NEVER && trials.repairs[i] != 0) placed++;
    else fail($sformatf("buffer_repair: PSN 0x%06x lost at node %0d was not placed by a REPAIR", trials.psn[i],
                        trials.node[i]));
  end

  // Segments the receivers dropped for want of a buffer slot draw NACKs and
  // repairs of their own, which are timed as well.
  buffer_drops = 0;
  for (int n = 1; n <= 2; n++) begin
    int unsigned value;
    stat_read(n, ST_DROP_NO_BUFFER, value);
    buffer_drops += value;
  end
  unplanned = trials.unplanned_nacks();

  // NACK TO REPAIR AT THE SOURCE
  limit = buffer_repair_limit();
  worst = 0;
  timed = 0;
  foreach (network.nacks_at_source[key]) begin
    longint unsigned held;
    if (key[63:32] != 32'(BUFFER_REPAIR_SHORT)) continue;
    if (!network.repair_sent_cycle.exists(key)) begin
      fail($sformatf("buffer_repair: PSN 0x%06x drew a NACK at the source and no REPAIR", psn_t'(key[23:0])));
      continue;
    end
    timed++;
    held = network.repair_sent_cycle[key] - network.nack_source_cycle[key];
    if (held > worst) worst = held;
    check(network.repair_sent_cycle[key] > network.nack_source_cycle[key] && held <= limit,
          $sformatf("buffer_repair: REPAIR of PSN 0x%06x ended %0d cycles after its NACK reached the source, the bound is %0d",
                    psn_t'(key[23:0]), held, limit));
  end
  $display("buffer_repair: %0d losses planned, %0d placed by REPAIR, %0d PSNs NACKed without a planned loss, %0d segments dropped for want of a receive buffer",
           trials.size(), placed, unplanned, buffer_drops);
  $display("buffer_repair: %0d repairs timed, worst %0d cycles from the NACK at the source to the end of the REPAIR, bound %0d",
           timed, worst, limit);
  $display("buffer_repair: peak reads %0d for the short group, %0d for the full one", memory[0].peak_of(BUFFER_REPAIR_SHORT),
           memory[0].peak_of(BUFFER_REPAIR_FULL));
  check(timed >= trials.size(), $sformatf("buffer_repair: %0d repairs timed for %0d losses", timed, trials.size()));
  check(unplanned <= buffer_drops,
        $sformatf("buffer_repair: %0d PSNs NACKed without a planned loss, the receivers dropped only %0d segments",
                  unplanned, buffer_drops));
  check(network.programmed_drops == trials.size(),
        $sformatf("buffer_repair: %0d losses planned, %0d frames dropped", trials.size(), network.programmed_drops));
  check(memory[0].peak_of(BUFFER_REPAIR_SHORT) <= BUFFER_REPAIR_READS_GROUP &&
        memory[0].peak_of(BUFFER_REPAIR_FULL) <= BUFFER_REPAIR_READS_GROUP,
        $sformatf("buffer_repair: groups held %0d and %0d reads in flight, at most %0d allowed",
                  memory[0].peak_of(BUFFER_REPAIR_SHORT), memory[0].peak_of(BUFFER_REPAIR_FULL),
                  BUFFER_REPAIR_READS_GROUP));
  finish();
endtask
