// Segments and SYNCs beyond the window of a receiver whose software holds its consumer
// PSN, with zero-length segments played by the testbench. Each case sweeps thousands
// of PSNs to LOST while later frames of the group wait in the tracker.
localparam int unsigned SWEEP_ORDER_GROUP_LONG = 6;   // 2^24 ring entries
localparam int unsigned SWEEP_ORDER_GROUP_SHORT = 5;  // 4,096 ring entries
localparam int unsigned SWEEP_ORDER_GROUP_BURST = 4;
localparam int unsigned SWEEP_ORDER_GROUP_CONFIRM = 3;
localparam bitmap_t SWEEP_ORDER_RELEASED = (64'h1 << 3) | (64'h1 << 17);
localparam psn_t SWEEP_ORDER_START_LONG = 24'hFE49B4;
localparam psn_t SWEEP_ORDER_START_SHORT = 24'h8BB551;
localparam longint unsigned SWEEP_ORDER_QUIET_CYCLES = 300_000;

// A group of node 1 whose source only the testbench plays
task automatic sweep_order_open(input int unsigned group, input psn_t first, input int unsigned ring_log2);
  receiver_ring_log2 = ring_log2;
  receiver_group(1, group, first, 1'b0);
  consumer_hold[1][group] = 1'b1;
  source_group(group, first, 0, 1);
endtask

task automatic sweep_order_send(input int unsigned group, input int unsigned opcode, input psn_t psn,
                                input longint unsigned delay);
  if (opcode != OPC_SYNC) begin
    model.ring_write(group, psn, salt_for(group, psn));
    model.note_sent(group, psn);
  end
  network.inject(1, source_frame(group, opcode, psn, '0, 0), delay);
endtask

// The record of a segment that was delivered inside the window says placed
task automatic sweep_order_placed(input int unsigned group, input psn_t psn);
  longint unsigned key;
  key = model.key_node(1, group, psn);
  checks++;
  if (!model.record_status.exists(key)) fail($sformatf("group %0d PSN 0x%06x has no completion record", group, psn));
  else if (model.record_status[key] != 8'd1) begin
    fail($sformatf("group %0d PSN 0x%06x completed with status %0d at cycle %0d, expected 1 (placed)", group, psn,
                   model.record_status[key], model.record_cycle[key]));
  end
endtask

// Waits for the group's completions to reach psn, then for the tracker to settle
task automatic sweep_order_settle(input int unsigned group, input psn_t psn, input longint unsigned limit);
  longint unsigned began;
  began = cycle;
  while (model.off(group, model.prefix[1][group]) < model.off(group, psn) && cycle - began < limit) wait_cycles(64);
  wait_cycles(2000);
endtask

// The window base as the node reports it, against the first PSN with no record
task automatic sweep_order_base(input int unsigned group, input psn_t expected, input string what);
  logic [31:0] value;
  reg_read(1, group_reg(group, G_STATUS_A), value);
  checks++;
  if (psn_t'(value) != expected || model.prefix[1][group] != expected) begin
    fail($sformatf("%s: STATUS_A reads 0x%06x at cycle %0d, records complete up to 0x%06x, expected 0x%06x", what,
                   psn_t'(value), cycle, model.prefix[1][group], expected));
  end
endtask

task automatic sweep_order_counts(input int unsigned counts_before[STATS], input int unsigned beyond,
                                  input int unsigned lost, input string what);
  int unsigned after[STATS];
  stats_read(1, after);
  checks += 2;
  if (after[ST_OUT_OF_WINDOW] - counts_before[ST_OUT_OF_WINDOW] != beyond) begin
    fail($sformatf("%s: OUT_OF_WINDOW moved by %0d, expected %0d", what,
                   after[ST_OUT_OF_WINDOW] - counts_before[ST_OUT_OF_WINDOW], beyond));
  end
  if (after[ST_LOST] - counts_before[ST_LOST] != lost) begin
    fail($sformatf("%s: LOST moved by %0d, expected %0d", what, after[ST_LOST] - counts_before[ST_LOST], lost));
  end
endtask

task automatic test_sweep_order();
  int unsigned counts_before[STATS];
  psn_t first;
  psn_t q;
  psn_t sweep_end;
  longint unsigned sent_at;

  setup(1, 64'd1_500_000, 64'd3201);
  start();
  producer_on = 1'b0;
  plan_tree();
  reg_write(1, REG_ACK_INTERVAL, 32'd10);

  // Every write is answered after exactly four cycles, so a sweep writes its LOST
  // records at the pace that lets the SYNC meet the segments queued behind it.
  memory[1].set_backpressure(100, 4, 4);

  // A SYNC BEHIND A SWEEP
  // DATA 0xfe7883 sweeps about 11,500 PSNs, DATA 0xfe7900 follows 27 cycles later
  // and sweeps again, and the SYNC arrives 78 us after the first while its records
  // are still written. Each sweep leaves the received segments alone.
  first = SWEEP_ORDER_START_LONG;
  sweep_order_open(SWEEP_ORDER_GROUP_LONG, first, 24);
  stats_read(1, counts_before);
  sweep_order_send(SWEEP_ORDER_GROUP_LONG, OPC_DATA, 24'hFE7883, 0);
  sweep_order_send(SWEEP_ORDER_GROUP_LONG, OPC_DATA, 24'hFE7900, 27);
  sent_at = cycle;
  sweep_order_send(SWEEP_ORDER_GROUP_LONG, OPC_SYNC, 24'hFE7B3E, 64'd7517);
  sweep_end = block_base(24'hFE7B3D) - psn_t'(WINDOW_PSNS - BLOCK_PSNS);
  sweep_order_settle(SWEEP_ORDER_GROUP_LONG, sweep_end, SWEEP_ORDER_QUIET_CYCLES);
  $display("sweep_order: group %0d completed up to 0x%06x %0d cycles after the first DATA", SWEEP_ORDER_GROUP_LONG,
           model.prefix[1][SWEEP_ORDER_GROUP_LONG], cycle - sent_at);
  sweep_order_placed(SWEEP_ORDER_GROUP_LONG, 24'hFE7883);
  sweep_order_placed(SWEEP_ORDER_GROUP_LONG, 24'hFE7900);
  sweep_order_counts(counts_before, 2, psn_offset(first, sweep_end) - 2, "SYNC behind a sweep");
  sweep_order_base(SWEEP_ORDER_GROUP_LONG, sweep_end, "SYNC behind a sweep");

  // A PLACEMENT DONE DURING SWEEPS
  // DATA q sweeps and is placed, REPAIR q + 0x41 sweeps to q - 0x180 and SYNC q + 0x1ff
  // sweeps to q, each sent once the records of the one before are written. The base
  // then stops at the first PSN after q.
  first = SWEEP_ORDER_START_SHORT;
  q = 24'h8BB900;
  sweep_order_open(SWEEP_ORDER_GROUP_SHORT, first, 12);
  stats_read(1, counts_before);
  sweep_order_send(SWEEP_ORDER_GROUP_SHORT, OPC_DATA, q, 0);
  sweep_order_settle(SWEEP_ORDER_GROUP_SHORT, block_base(q) - psn_t'(WINDOW_PSNS - BLOCK_PSNS),
                     SWEEP_ORDER_QUIET_CYCLES);
  sweep_order_send(SWEEP_ORDER_GROUP_SHORT, OPC_REPAIR, q + 24'h41, 0);
  sweep_order_settle(SWEEP_ORDER_GROUP_SHORT, q - 24'h180, SWEEP_ORDER_QUIET_CYCLES);
  sweep_order_send(SWEEP_ORDER_GROUP_SHORT, OPC_SYNC, q + 24'h1FF, 0);
  sweep_order_settle(SWEEP_ORDER_GROUP_SHORT, q + 1'b1, SWEEP_ORDER_QUIET_CYCLES);
  sweep_order_placed(SWEEP_ORDER_GROUP_SHORT, q);
  sweep_order_placed(SWEEP_ORDER_GROUP_SHORT, q + 24'h41);
  sweep_order_counts(counts_before, 2, psn_offset(first, q), "placement during sweeps");
  sweep_order_base(SWEEP_ORDER_GROUP_SHORT, q + 1'b1, "placement during sweeps");
  wait_cycles(30 * CYCLES_PER_US);
  checks++;
  if (!model.ack_sent_valid[1][SWEEP_ORDER_GROUP_SHORT] || model.ack_sent[1][SWEEP_ORDER_GROUP_SHORT] != q + 1'b1) begin
    fail($sformatf("placement during sweeps: the node's last ACK is 0x%06x, expected 0x%06x",
                   model.ack_sent[1][SWEEP_ORDER_GROUP_SHORT], q + 1'b1));
  end

  // DATA, REPAIR AND SYNC BACK TO BACK
  // Both segments lie beyond the window in turn, so each counts OUT_OF_WINDOW.
  first = psn_t'(random.next32());
  sweep_order_open(SWEEP_ORDER_GROUP_BURST, first, 12);
  stats_read(1, counts_before);
  q = block_base(first) + psn_t'(640);
  sweep_order_send(SWEEP_ORDER_GROUP_BURST, OPC_DATA, q, 0);
  sweep_order_send(SWEEP_ORDER_GROUP_BURST, OPC_REPAIR, q + 24'd128, 0);
  sweep_order_send(SWEEP_ORDER_GROUP_BURST, OPC_SYNC, q + 24'd330, 0);
  sweep_end = block_base(q + 24'd329) - psn_t'(WINDOW_PSNS - BLOCK_PSNS);
  sweep_order_settle(SWEEP_ORDER_GROUP_BURST, sweep_end, SWEEP_ORDER_QUIET_CYCLES);
  sweep_order_placed(SWEEP_ORDER_GROUP_BURST, q);
  sweep_order_placed(SWEEP_ORDER_GROUP_BURST, q + 24'd128);
  sweep_order_counts(counts_before, 2, psn_offset(first, sweep_end), "DATA, REPAIR and SYNC back to back");
  sweep_order_base(SWEEP_ORDER_GROUP_BURST, sweep_end, "DATA, REPAIR and SYNC back to back");

  // A RELEASED CONFIRM RIGHT BEHIND A SEGMENT
  // DATA first + 520 sweeps to first + 64, DATA first + 640 waits behind it and
  // then moves the window base to first + 192. The CONFIRM that follows them lists
  // two PSNs of the block at first + 576, which lies inside the moved window only.
  // Both PSNs complete as LOST.
  first = block_base(psn_t'(random.next32()));
  sweep_order_open(SWEEP_ORDER_GROUP_CONFIRM, first, 12);
  stats_read(1, counts_before);
  q = first + psn_t'(640);
  sweep_order_send(SWEEP_ORDER_GROUP_CONFIRM, OPC_DATA, first + psn_t'(520), 0);
  sweep_order_send(SWEEP_ORDER_GROUP_CONFIRM, OPC_DATA, q, 0);
  network.inject(1, source_frame(SWEEP_ORDER_GROUP_CONFIRM, OPC_CONFIRM, first + psn_t'(576), SWEEP_ORDER_RELEASED, 1),
                 0);
  sweep_order_settle(SWEEP_ORDER_GROUP_CONFIRM, first + psn_t'(192), SWEEP_ORDER_QUIET_CYCLES);
  for (int i = 0; i < BLOCK_PSNS; i++) begin
    longint unsigned key;
    if (!SWEEP_ORDER_RELEASED[i]) continue;
    key = model.key_node(1, SWEEP_ORDER_GROUP_CONFIRM, first + psn_t'(576 + i));
    checks++;
    if (!model.record_status.exists(key) || model.record_status[key] != 8'd2) begin
      fail($sformatf("RELEASED CONFIRM behind a segment: PSN 0x%06x is still missing, expected a LOST record",
                     first + psn_t'(576 + i)));
    end
  end
  sweep_order_counts(counts_before, 2, 192 + 2, "RELEASED CONFIRM behind a segment");
  finish();
endtask
