localparam int unsigned BUFFER_MIX_GROUPS = 6;
localparam int unsigned BUFFER_MIX_WARMUP = 300;     // DATA of all groups before the measured stretch
localparam int unsigned BUFFER_MIX_MEASURED = 1500;  // DATA of all groups in it
localparam int unsigned BUFFER_MIX_LATENCY_LOW = 4;
localparam int unsigned BUFFER_MIX_LATENCY_HIGH = 192;  // 2 us
localparam int unsigned BUFFER_MIX_SLOW_GROUP = 3;      // every read after 2 us
localparam int unsigned BUFFER_MIX_READS_TOTAL = 16;
localparam int unsigned BUFFER_MIX_READS_GROUP = 12;
localparam int unsigned BUFFER_MIX_SHARE_SLACK = 2;     // slots per group
localparam int unsigned BUFFER_MIX_BACKLOG = 48;        // PSNs queued beyond what the buffer can hold
localparam int unsigned BUFFER_MIX_TAIL = 160;          // PSNs of each group beyond its share of the run
localparam int unsigned BUFFER_MIX_PACE = 32'h0683;     // half the line

bit buffer_mix_measuring;
bit buffer_mix_dry;
string buffer_mix_dry_reason;

// Cycle of the first read address of each segment, by (group, PSN)
longint unsigned buffer_mix_read_cycle[longint unsigned];

function automatic void buffer_mix_note_reads();
  foreach (memory[0].reads[i]) begin
    sal_tb_burst burst;
    longint unsigned slot_key;
    longint unsigned key;
    int unsigned group;
    burst = memory[0].reads[i];
    group = burst.id;
    if (group >= GROUPS || burst.addr < ring_base(group)) continue;
    slot_key = model.key_group(group, psn_t'((burst.addr - ring_base(group)) >> SLOT_SHIFT));
    if (!model.slot_psn.exists(slot_key)) continue;
    key = model.key_group(group, model.slot_psn[slot_key]);
    if (!buffer_mix_read_cycle.exists(key)) buffer_mix_read_cycle[key] = cycle;
  end
endfunction

// Every group keeps segments queued and its window open through the stretch
function automatic void buffer_mix_note_eligible(input int unsigned groups[BUFFER_MIX_GROUPS]);
  foreach (groups[i]) begin
    int unsigned group;
    int unsigned queued;
    int unsigned window_left;
    group = groups[i];
    queued = psn_offset(model.data_next[group], model.producer[group]);
    window_left = WINDOW_PSNS - psn_offset(block_base(model.cum_ack[group]), model.data_next[group]);
    if (!buffer_mix_dry && (queued < BUFFER_MIX_BACKLOG || window_left < BUFFER_MIX_BACKLOG)) begin
      buffer_mix_dry = 1'b1;
      buffer_mix_dry_reason = $sformatf("group %0d at cycle %0d: %0d PSNs queued, %0d left in the window", group,
                                        cycle, queued, window_left);
    end
  end
endfunction

// Segments of a group seen by a cycle: by their first read, or by their frame
// when they have no payload to read
function automatic int unsigned buffer_mix_seen(input longint unsigned seen_cycle[$], input longint unsigned at);
  int unsigned count;
  count = 0;
  foreach (seen_cycle[k]) if (seen_cycle[k] <= at) count++;
  return count;
endfunction

task automatic buffer_mix_monitor(input int unsigned groups[BUFFER_MIX_GROUPS]);
  forever begin
    @(posedge clk);
    #1ps;
    buffer_mix_note_reads();
    if (buffer_mix_measuring) buffer_mix_note_eligible(groups);
  end
endtask

// Groups of 4,096, 64, 256, 1,000, 1,500 and 0 bytes share the transmit buffer.
// Parking is off, so every group stays eligible, and the pacer at half the
// line keeps the buffer full. The run has no loss, so no repair goes ahead of
// share order.
//
// The share rule counts slots as the scheduler gives them, which the bench
// sees only when the segment's first read is taken, or for an empty segment
// when its frame leaves. A slot given before a cycle is therefore seen no
// later than a wait after it, and each group's slots in the stretch lie
// between the segments seen in the stretch less the wait at its start and
// those seen in the stretch plus the wait at its end.
task automatic test_buffer_mix();
  int unsigned groups[BUFFER_MIX_GROUPS];
  int unsigned lengths[BUFFER_MIX_GROUPS];
  int unsigned shares[BUFFER_MIX_GROUPS];
  psn_t first[BUFFER_MIX_GROUPS];
  psn_t expected[BUFFER_MIX_GROUPS];
  longint unsigned seen_cycle[BUFFER_MIX_GROUPS][$];
  longint unsigned wait_of[BUFFER_MIX_GROUPS];
  int unsigned seen[BUFFER_MIX_GROUPS];
  int unsigned slots_low[BUFFER_MIX_GROUPS];
  int unsigned slots_high[BUFFER_MIX_GROUPS];
  int unsigned repaired[BUFFER_MIX_GROUPS];
  int unsigned weight_total;
  int unsigned total_low;
  int unsigned total_high;
  int unsigned total_seen;
  longint unsigned begin_cycle;
  longint unsigned end_cycle;
  longint unsigned read_wait;
  longint unsigned drain_wait;

  groups = '{2, 5, 7, BUFFER_MIX_SLOW_GROUP, 12, 14};
  lengths = '{4096, 64, 256, 1000, 1500, 0};
  shares = '{2, 1, 3, 1, 2, 0};

  setup(1, 64'd1_500_000, 64'd4141);
  start();
  network.log_on = 1'b1;
  memory[0].set_backpressure(100, BUFFER_MIX_LATENCY_LOW, BUFFER_MIX_LATENCY_HIGH);
  memory[0].set_id_latency(BUFFER_MIX_SLOW_GROUP, BUFFER_MIX_LATENCY_HIGH, BUFFER_MIX_LATENCY_HIGH);
  memory[1].set_backpressure(100, 0, 0);
  reg_write(0, REG_PARK_LIMIT, 32'h0);
  reg_write(0, REG_PACE_RATE, 32'(BUFFER_MIX_PACE));
  producer_batch = 128;

  buffer_mix_read_cycle.delete();
  buffer_mix_dry = 1'b0;
  buffer_mix_measuring = 1'b0;
  fork
    buffer_mix_monitor(groups);
  join_none

  // SHARE 0 counts as 1
  weight_total = 0;
  foreach (groups[i]) weight_total += shares[i] == 0 ? 1 : shares[i];

  // Each group gets enough segments to stay queued past the stretch
  plan_tree();
  foreach (groups[i]) begin
    int unsigned weight;
    weight = shares[i] == 0 ? 1 : shares[i];
    first[i] = psn_t'(random.next32());
    expected[i] = first[i];
    receiver_group(1, groups[i], first[i], 1'b0);
    source_group(groups[i], first[i], lengths[i], shares[i]);
    stream(groups[i], (BUFFER_MIX_WARMUP + BUFFER_MIX_MEASURED) * weight / weight_total + BUFFER_MIX_TAIL);
  end

  // MEASURED STRETCH
  while (model.data_log.size() < BUFFER_MIX_WARMUP) @(posedge clk);
  begin_cycle = cycle;
  buffer_mix_measuring = 1'b1;
  while (model.data_log.size() < BUFFER_MIX_WARMUP + BUFFER_MIX_MEASURED) @(posedge clk);
  end_cycle = cycle;
  buffer_mix_measuring = 1'b0;

  foreach (groups[i]) begin
    wait_done(groups[i], 64'd600_000);
    model.final_check(groups[i], 0);
  end
  expect_clean(1, 1'b1);

  // ORDER ON THE WIRE
  foreach (groups[i]) repaired[i] = 0;
  foreach (network.sent_log[k]) begin
    sal_tb_frame frame;
    frame = network.sent_log[k];
    if (frame.src_node != 0 || (frame.opcode() != OPC_DATA && frame.opcode() != OPC_REPAIR)) continue;
    foreach (groups[i]) begin
      if (frame.group() != groups[i]) continue;
      if (frame.opcode() == OPC_REPAIR) begin
        if (frame.ready_cycle > begin_cycle && frame.ready_cycle <= end_cycle) repaired[i]++;
        continue;
      end
      checks++;
      if (frame.psn() != expected[i]) begin
        fail($sformatf("buffer_mix: group %0d DATA 0x%06x leaves at cycle %0d, the next in PSN order is 0x%06x",
                       groups[i], frame.psn(), frame.ready_cycle, expected[i]));
      end
      expected[i] = frame.psn() + 1'b1;
      if (lengths[i] == 0) seen_cycle[i].push_back(frame.ready_cycle);
    end
  end
  foreach (groups[i]) begin
    if (lengths[i] == 0) continue;
    for (psn_t psn = first[i]; psn != model.data_next[groups[i]]; psn++) begin
      longint unsigned key;
      key = model.key_group(groups[i], psn);
      checks++;
      if (!buffer_mix_read_cycle.exists(key)) begin
        fail($sformatf("buffer_mix: group %0d sent PSN 0x%06x without a read", groups[i], psn));
        continue;
      end
      seen_cycle[i].push_back(buffer_mix_read_cycle[key]);
    end
  end

  // SLOTS OF THE STRETCH
  // A segment given its slot waits for its buffer slots, at most until a full
  // buffer and the frame on the wire have left at the pacer's rate. Its first
  // read can then wait for read tags, at most twice a read's latency and the
  // R beats of 16 reads. An empty segment is seen only when its frame leaves,
  // after the buffer ahead of it has drained once more.
  read_wait = 64'd2 * (64'(BUFFER_MIX_LATENCY_HIGH) + 64'(READS_MAX) * 64'(BURST_BEATS));
  drain_wait = (64'(TX_SLOTS) * 64'd1024 + 64'(SEG_BYTES_MAX) +
                (64'(TX_SLOTS) + 64'd1) * (64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES))) * 64'd256 /
               64'(BUFFER_MIX_PACE);
  total_low = 0;
  total_high = 0;
  total_seen = 0;
  foreach (groups[i]) begin
    wait_of[i] = (lengths[i] == 0 ? 64'd2 : 64'd1) * drain_wait + read_wait;
    seen[i] = buffer_mix_seen(seen_cycle[i], end_cycle) - buffer_mix_seen(seen_cycle[i], begin_cycle) +
              repaired[i];
    slots_low[i] = buffer_mix_seen(seen_cycle[i], end_cycle) -
                   buffer_mix_seen(seen_cycle[i], begin_cycle + wait_of[i]) + repaired[i];
    slots_high[i] = buffer_mix_seen(seen_cycle[i], end_cycle + wait_of[i]) -
                    buffer_mix_seen(seen_cycle[i], begin_cycle) + repaired[i];
    total_low += slots_low[i];
    total_high += slots_high[i];
    total_seen += seen[i];
  end
  $display("buffer_mix: stretch from cycle %0d to %0d, %0d segments seen, %0d to %0d slots given",
           begin_cycle, end_cycle, total_seen, total_low, total_high);
  foreach (groups[i]) begin
    int unsigned weight;
    real share_low;
    real share_high;
    weight = shares[i] == 0 ? 1 : shares[i];
    share_low = real'(total_low) * real'(weight) / real'(weight_total);
    share_high = real'(total_high) * real'(weight) / real'(weight_total);
    $display("buffer_mix: group %0d of %0d bytes, SHARE %0d: %0d seen (%0d REPAIR), %0d to %0d slots against a share of %0.1f to %0.1f, peak %0d reads",
             groups[i], lengths[i], shares[i], seen[i], repaired[i], slots_low[i], slots_high[i], share_low,
             share_high, memory[0].peak_of(groups[i]));
    check(real'(slots_low[i]) <= share_high + real'(BUFFER_MIX_SHARE_SLACK) &&
          real'(slots_high[i]) + real'(BUFFER_MIX_SHARE_SLACK) >= share_low,
          $sformatf("buffer_mix: group %0d with SHARE %0d got %0d to %0d slots, its share is %0.1f to %0.1f within %0d",
                    groups[i], shares[i], slots_low[i], slots_high[i], share_low, share_high,
                    BUFFER_MIX_SHARE_SLACK));
    check(memory[0].peak_of(groups[i]) <= BUFFER_MIX_READS_GROUP,
          $sformatf("buffer_mix: group %0d held %0d reads in flight, at most %0d allowed", groups[i],
                    memory[0].peak_of(groups[i]), BUFFER_MIX_READS_GROUP));
  end
  check(!buffer_mix_dry, $sformatf("buffer_mix: a group stopped being eligible in the measured stretch, %s",
                                   buffer_mix_dry_reason));
  check(memory[0].peak_reads <= BUFFER_MIX_READS_TOTAL,
        $sformatf("buffer_mix: %0d reads in flight, at most %0d allowed", memory[0].peak_reads,
                  BUFFER_MIX_READS_TOTAL));
  check(model.releases != 0, "buffer_mix: no release record was written");
  finish();
endtask
