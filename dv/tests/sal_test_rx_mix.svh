// Segments of several groups and lengths reach two receivers back to back at
// the line rate. Host memory answers at once, so every segment must be taken
// as DATA, with no DROP_NO_BUFFER and no REPAIR (Budgets, segments received).
localparam int unsigned RX_MIX_SEGMENTS = 200;  // per group
localparam int unsigned RX_MIX_SHORT = 256;     // payload bytes of a short segment at most
localparam longint unsigned RX_MIX_SLACK = 2;   // cycles of MAC credit rounding

// Cycles a frame takes on the 10 Gb/s line
function automatic longint unsigned rx_mix_wire_cycles(input sal_tb_frame frame);
  return (64'(frame.size()) + 64'(WIRE_OVERHEAD_BYTES)) * 64'(LINE_COST_PER_BYTE) / 64'(LINE_CREDIT_PER_CYCLE);
endfunction

// Full groups sit just below short ones in group number, so the scheduler's
// ties put a short segment of another group right after a full one. At least
// min_pairs such pairs must reach the wire.
task automatic rx_mix_run(input int unsigned groups[], input int unsigned lengths[], input int unsigned shares[],
                          input int unsigned min_pairs, input longint unsigned run_seed);
  int unsigned segment_length[int unsigned];
  psn_t first[];
  sal_tb_frame previous;
  int unsigned pairs;
  int unsigned adjacent;
  int unsigned data_frames;
  int unsigned total;

  setup(2, 64'd1_000_000, run_seed);
  start();
  network.log_on = 1'b1;
  for (int n = 0; n < 3; n++) memory[n].set_backpressure(100, 0, 0);
  reg_write(0, REG_PARK_LIMIT, 32'h0);
  reg_write(0, REG_PACE_RATE, 32'hFFFF);
  producer_batch = 128;

  // GROUPS
  total = 0;
  first = new[groups.size()];
  foreach (groups[i]) begin
    first[i] = psn_t'(random.next32());
    segment_length[groups[i]] = lengths[i];
    open_group(groups[i], first[i], lengths[i], shares[i]);
    total += RX_MIX_SEGMENTS;
  end
  foreach (groups[i]) stream(groups[i], RX_MIX_SEGMENTS);

  foreach (groups[i]) begin
    wait_done(groups[i], 64'd600_000);
    model.final_check(groups[i], 0);
  end

  // STIMULUS ON THE WIRE
  // A pair counts when the short frame follows the full one within its own
  // time on the line, so nothing else of the source came between them.
  pairs = 0;
  adjacent = 0;
  data_frames = 0;
  previous = null;
  foreach (network.sent_log[k]) begin
    sal_tb_frame frame;
    frame = network.sent_log[k];
    if (frame.src_node != 0 || frame.opcode() != OPC_DATA || !segment_length.exists(frame.group())) continue;
    data_frames++;
    if (previous != null && frame.ready_cycle - previous.ready_cycle <= rx_mix_wire_cycles(frame) + RX_MIX_SLACK) begin
      adjacent++;
      if (segment_length[previous.group()] == SEG_BYTES_MAX && segment_length[frame.group()] <= RX_MIX_SHORT &&
          previous.group() != frame.group())
        pairs++;
    end
    previous = frame;
  end
  $display("rx_mix: %0d DATA sent, %0d back to back, %0d full followed directly by short", data_frames, adjacent,
           pairs);
  check(pairs >= min_pairs,
        $sformatf("rx_mix: %0d full DATA were followed directly by a short DATA of another group, at least %0d wanted",
                  pairs, min_pairs));
  check(data_frames == total && model.sent[0][OPC_DATA] == total,
        $sformatf("rx_mix: the source sent %0d DATA (%0d logged), %0d were streamed", model.sent[0][OPC_DATA],
                  data_frames, total));
  check(model.sent[0][OPC_REPAIR] == 0, $sformatf("rx_mix: the source sent %0d REPAIR", model.sent[0][OPC_REPAIR]));

  // EVERY RECEIVER TAKES EVERY SEGMENT AS DATA
  for (int n = 1; n < 3; n++) begin
    int unsigned no_buffer;
    int unsigned rx_data;
    int unsigned rx_repair;
    stat_read(n, ST_DROP_NO_BUFFER, no_buffer);
    stat_read(n, ST_RX_DATA, rx_data);
    stat_read(n, ST_RX_REPAIR, rx_repair);
    $display("rx_mix: node %0d took %0d DATA and %0d REPAIR, %0d delivered, DROP_NO_BUFFER %0d", n, rx_data, rx_repair,
             model.received[n][OPC_DATA], no_buffer);
    check(no_buffer == 0, $sformatf("rx_mix: node %0d counted %0d DROP_NO_BUFFER", n, no_buffer));
    check(model.received[n][OPC_DATA] == total && rx_data == total,
          $sformatf("rx_mix: node %0d took %0d DATA, the network delivered %0d of %0d", n, rx_data,
                    model.received[n][OPC_DATA], total));
    check(rx_repair == 0 && model.records_repair[n] == 0,
          $sformatf("rx_mix: node %0d took %0d REPAIR and completed %0d PSNs by repair", n, rx_repair,
                    model.records_repair[n]));
    check(model.records_ok[n] == total && model.records_lost[n] == 0,
          $sformatf("rx_mix: node %0d wrote %0d OK and %0d LOST records for %0d segments", n, model.records_ok[n],
                    model.records_lost[n], total));
  end

  expect_clean(0);
  expect_clean(1);
  expect_clean(2);
  finish();
endtask

// Six groups of 256 to 4,096 bytes at equal shares
task automatic test_rx_mix();
  rx_mix_run('{1, 3, 6, 8, 11, 14}, '{4096, 256, 4096, 512, 1500, 1000}, '{1, 1, 1, 1, 1, 1}, 100, 64'd6464);
endtask

// Runs of about 15 segments of 256 bytes behind each full segment, the
// shortest that the specification takes in a mix
task automatic test_rx_run();
  rx_mix_run('{1, 3}, '{4096, 256}, '{1, 15}, 10, 64'd6565);
endtask
