localparam int unsigned CLAIM_ROOM_FULL = 7;           // full segments beside the short groups
localparam int unsigned CLAIM_ROOM_SHORT_LENGTH = 256;
localparam int unsigned CLAIM_ROOM_RING_LOG2 = 10;
localparam int unsigned CLAIM_ROOM_SLOW_LATENCY = 30_000;
localparam int unsigned CLAIM_ROOM_FAST_LOW = 8;
localparam int unsigned CLAIM_ROOM_FAST_HIGH = 16;
localparam int unsigned CLAIM_ROOM_SLOW_SEGMENTS = 2;  // per slow group
localparam int unsigned CLAIM_ROOM_LEAD = 1500;        // first slow read to the streaming start
localparam int unsigned CLAIM_ROOM_SPAN = 20_000;
localparam int unsigned CLAIM_ROOM_STEP = 8;           // segments per DOORBELL write
localparam int unsigned CLAIM_ROOM_LOW = 16;           // queued segments that call for the next write
localparam int unsigned CLAIM_ROOM_PACE = 32'h0CDD;    // PACE_RATE at reset
localparam int unsigned CLAIM_ROOM_TAIL_US = 1000;
localparam int unsigned CLAIM_ROOM_READ_SLACK = 8;     // address handshake and issue choice of a read
localparam int unsigned CLAIM_ROOM_FREE_SLOTS = 4;     // left by the slow groups' jobs
localparam int unsigned CLAIM_ROOM_CREDITED = 5;       // active groups, at most credited by a pick

// The share rule allows two slots per group. On top of that the claimant may
// end the span holding its capped credit, two picks of its own, and one job
// that has not left yet.
localparam int unsigned CLAIM_ROOM_SHARE_SLACK = 5;

// Cycles of one frame with this payload at the pacer's rate, rounded up
function automatic longint unsigned claim_room_frame(input int unsigned payload);
  return (64'(payload) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) * 64'd256 / 64'(CLAIM_ROOM_PACE) + 64'd2;
endfunction

// Latest end of group 7's first DATA after its DOORBELL write. Each pick
// credits group 7 with one of the credited total, so it holds the claim's
// credit, twice that total, after 2 x 5 picks of others, or twelve with the
// two slots of the share rule. Those jobs and the four already in the free slots
// then leave one after another at the pacer's rate, the fetch of the last one
// may still be open, and group 7 fetches its segment over the four reads that
// the slow groups must leave, at one R beat per cycle, and sends it.
function automatic longint unsigned claim_room_bound();
  longint unsigned picks;
  picks = 64'(CLAIM_ROOM_FREE_SLOTS) + 2 * 64'(CLAIM_ROOM_CREDITED) + 64'd2;
  return picks * claim_room_frame(CLAIM_ROOM_SHORT_LENGTH) +
         64'(CLAIM_ROOM_FAST_HIGH) + 64'(BURST_BEATS) + 64'(CLAIM_ROOM_READ_SLACK) +
         64'(BURSTS_PER_SEG) * 64'(BURST_BEATS) + 64'(CLAIM_ROOM_FAST_HIGH) + 64'(CLAIM_ROOM_READ_SLACK) +
         claim_room_frame(SEG_BYTES_MAX) + 64'd64;
endfunction

// Keeps the group at least CLAIM_ROOM_LOW segments ahead of its DATA
task automatic claim_room_supply(input int unsigned group);
  if (psn_offset(model.data_next[group], model.producer[group]) < CLAIM_ROOM_LOW) add_segments(group, CLAIM_ROOM_STEP);
endtask

// Groups 1 and 2 post two full segments each, and every read of theirs takes
// 30,000 cycles, so their waiting jobs hold 12 of the 16 transmit-buffer
// slots. Groups 5 and 6 (256 bytes) and group 7 (full segments) then stream
// from fast host memory. Group 7 must claim the four free slots and send its
// first DATA within the bound, and then get a third of the DATA of the three
// groups, while groups 1 and 2 still wait.
task automatic test_claim_room();
  int unsigned groups[$];
  int unsigned slow[$];
  int unsigned streaming[$];
  psn_t first[GROUPS];
  int unsigned sent_before[GROUPS];
  int unsigned sent[GROUPS];
  int unsigned total;
  int unsigned mark;
  longint unsigned slow_issue;
  longint unsigned first_return;
  longint unsigned started;
  longint unsigned first_offer;
  longint unsigned first_end;
  longint unsigned limit;
  longint unsigned span_end;
  string reads_before;

  setup(1, 64'd400_000, 64'd7207);
  start();
  producer_on = 1'b0;
  memory[0].set_backpressure(100, CLAIM_ROOM_FAST_LOW, CLAIM_ROOM_FAST_HIGH);

  // The slow groups' jobs are scheduled at once and then wait 30,000 cycles.
  // At the default TAIL_INTERVAL their SYNC would leave long before their
  // DATA, which the reference model cannot judge from the wire.
  reg_write(0, REG_TAIL_INTERVAL, 32'(CLAIM_ROOM_TAIL_US));
  model.tail_interval_us = CLAIM_ROOM_TAIL_US;

  // FIVE GROUPS ENABLED
  slow = '{1, 2};
  streaming = '{5, 6, CLAIM_ROOM_FULL};
  groups = slow;
  foreach (streaming[i]) groups.push_back(streaming[i]);
  foreach (groups[i]) begin
    int unsigned g;
    g = groups[i];
    first[g] = psn_t'(random.next32());
    source_ring_log2[g] = CLAIM_ROOM_RING_LOG2;
    open_group(g, first[g], g == 5 || g == 6 ? CLAIM_ROOM_SHORT_LENGTH : SEG_BYTES_MAX, 1);
  end
  foreach (slow[i]) memory[0].set_id_latency(slow[i], CLAIM_ROOM_SLOW_LATENCY, CLAIM_ROOM_SLOW_LATENCY);

  // SLOW FULL SEGMENTS
  foreach (slow[i]) add_segments(slow[i], CLAIM_ROOM_SLOW_SEGMENTS);
  limit = cycle + 64'd2000;
  while (memory[0].reads_of(1) == 0 && cycle < limit) @(posedge clk);
  check(memory[0].reads_of(1) != 0, "claim_room: group 1 issued no read within 2,000 cycles of its DOORBELL write");
  slow_issue = cycle;
  wait_cycles(CLAIM_ROOM_LEAD);
  first_return = 64'hFFFF_FFFF_FFFF_FFFF;
  foreach (memory[0].reads[i]) begin
    if (memory[0].reads[i].ready_cycle < first_return) first_return = memory[0].reads[i].ready_cycle;
  end
  reads_before = memory[0].reads_text();
  $display("claim_room: group 1's first read at cycle %0d, reads open at cycle %0d:%s; the first falls due at cycle %0d",
           slow_issue, cycle, reads_before, first_return);
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0 && model.data_next[slow[i]] == first[slow[i]],
          $sformatf("claim_room: group %0d has %0d reads open and sent up to PSN 0x%06x before the streaming, expected it to wait",
                    slow[i], memory[0].reads_of(slow[i]), model.data_next[slow[i]]));
  end

  // THREE GROUPS STREAM
  // Group 7 is written last, so that groups 5 and 6 hold the free slots
  network.sent_log.delete();
  network.log_on = 1'b1;
  mark = 0;
  memory[0].peak_reads = 0;
  foreach (streaming[i]) begin
    sent_before[streaming[i]] = model.off(streaming[i], model.data_next[streaming[i]]);
    add_segments(streaming[i], CLAIM_ROOM_LOW);
  end
  started = apb_done_cycle[0];
  span_end = started + 64'(CLAIM_ROOM_SPAN);
  first_offer = 0;
  first_end = 0;
  while (cycle < span_end) begin
    @(posedge clk);
    while (mark < network.sent_log.size()) begin
      sal_tb_frame frame;
      frame = network.sent_log[mark];
      mark++;
      if (frame.src_node != 0 || frame.group() != CLAIM_ROOM_FULL || frame.opcode() != OPC_DATA) continue;
      if (first_end == 0) begin
        first_offer = frame.offer_cycle;
        first_end = frame.ready_cycle;
      end
    end
    foreach (streaming[i]) claim_room_supply(streaming[i]);
  end
  network.log_on = 1'b0;
  network.sent_log.delete();

  // FIGURES OF THE SPAN
  total = 0;
  foreach (streaming[i]) begin
    sent[streaming[i]] = model.off(streaming[i], model.data_next[streaming[i]]) - sent_before[streaming[i]];
    total += sent[streaming[i]];
  end
  $display("claim_room: in the %0d cycles from group %0d's DOORBELL write at cycle %0d groups 5, 6 and 7 sent %0d, %0d and %0d DATA",
           CLAIM_ROOM_SPAN, CLAIM_ROOM_FULL, started, sent[5], sent[6], sent[CLAIM_ROOM_FULL]);
  if (first_end != 0) begin
    $display("claim_room: group %0d's first DATA offered %0d and ended %0d cycles after its DOORBELL write, bound %0d",
             CLAIM_ROOM_FULL, first_offer - started, first_end - started, claim_room_bound());
  end else begin
    $display("claim_room: group %0d sent no DATA, bound %0d", CLAIM_ROOM_FULL, claim_room_bound());
  end
  $display("claim_room: reads open before the span:%s, at its end:%s, peak %0d", reads_before, memory[0].reads_text(),
           memory[0].peak_reads);

  // CHECKS
  check(first_end != 0 && first_end <= started + claim_room_bound(),
        $sformatf("claim_room: group %0d's first DATA %s its DOORBELL write, the bound is %0d", CLAIM_ROOM_FULL,
                  first_end == 0 ? $sformatf("had not left %0d cycles after", CLAIM_ROOM_SPAN) :
                                   $sformatf("ended %0d cycles after", first_end - started),
                  claim_room_bound()));
  check(3 * sent[CLAIM_ROOM_FULL] + 3 * CLAIM_ROOM_SHARE_SLACK >= total &&
        3 * sent[CLAIM_ROOM_FULL] <= total + 3 * CLAIM_ROOM_SHARE_SLACK,
        $sformatf("claim_room: group %0d sent %0d of the %0d DATA of groups 5, 6 and 7, expected a third within %0d",
                  CLAIM_ROOM_FULL, sent[CLAIM_ROOM_FULL], total, CLAIM_ROOM_SHARE_SLACK));
  check(cycle < first_return,
        $sformatf("claim_room: the span ended at cycle %0d, after a slow read fell due at cycle %0d", cycle,
                  first_return));
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) != 0 && model.data_next[slow[i]] == first[slow[i]],
          $sformatf("claim_room: group %0d has %0d reads open and sent up to PSN 0x%06x at the end of the span, expected it to wait",
                    slow[i], memory[0].reads_of(slow[i]), model.data_next[slow[i]]));
  end

  // Everything completes once host memory answers at once
  foreach (slow[i]) begin
    memory[0].set_id_latency(slow[i], CLAIM_ROOM_FAST_LOW, CLAIM_ROOM_FAST_HIGH);
    memory[0].answer_now(slow[i]);
  end
  foreach (groups[i]) wait_done(groups[i], 64'd200_000);
  foreach (groups[i]) model.final_check(groups[i], 0);
  expect_clean(1);
  finish();
endtask
