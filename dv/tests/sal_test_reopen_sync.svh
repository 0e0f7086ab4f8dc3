// A SYNC of a group's old run waits in the receiver while another group's sweep holds
// the tracker, and the group is disabled and enabled again from the same START_PSN
// before the tracker reaches it. The new run must never see that SYNC.
localparam int unsigned REOPEN_SYNC_GROUP = 2;
localparam int unsigned REOPEN_SYNC_SWEEPER = 3;
localparam psn_t REOPEN_SYNC_START = 24'd1000;
localparam int unsigned REOPEN_SYNC_SEGMENTS = 40;
localparam psn_t REOPEN_SYNC_OLD = 24'd3000;  // the old run's SYNC

// Spaced so that every segment finds a receive-buffer slot
task automatic reopen_sync_segments(input int unsigned group, input psn_t first, input int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    model.note_sent(group, psn_add(first, i));
    network.inject(1, source_frame(group, OPC_DATA, psn_add(first, i), '0, 0), longint'(i) * 64);
  end
endtask

task automatic test_reopen_sync();
  psn_t sweeper_first;
  longint unsigned held;
  longint unsigned key;
  int unsigned duplicates_before;
  int unsigned duplicates_after;

  setup(1, 64'd200_000, 64'd3511);
  start();
  producer_on = 1'b0;
  plan_tree();
  reg_write(1, REG_ACK_INTERVAL, 32'd10);
  receiver_ring_log2 = 12;

  // OLD RUN
  receiver_group(1, REOPEN_SYNC_GROUP, REOPEN_SYNC_START, 1'b0);
  source_group(REOPEN_SYNC_GROUP, REOPEN_SYNC_START, 0, 1);
  for (int i = 0; i < 64; i++) begin
    model.ring_write(REOPEN_SYNC_GROUP, psn_add(REOPEN_SYNC_START, i),
                     salt_for(REOPEN_SYNC_GROUP, psn_add(REOPEN_SYNC_START, i)));
  end
  sweeper_first = psn_t'(random.next32());
  receiver_group(1, REOPEN_SYNC_SWEEPER, sweeper_first, 1'b0);
  consumer_hold[1][REOPEN_SYNC_SWEEPER] = 1'b1;
  source_group(REOPEN_SYNC_SWEEPER, sweeper_first, 0, 1);
  model.ring_write(REOPEN_SYNC_SWEEPER, psn_add(sweeper_first, 700),
                   salt_for(REOPEN_SYNC_SWEEPER, psn_add(sweeper_first, 700)));
  reopen_sync_segments(REOPEN_SYNC_GROUP, REOPEN_SYNC_START, REOPEN_SYNC_SEGMENTS);
  wait_prefix(1, REOPEN_SYNC_GROUP, psn_add(REOPEN_SYNC_START, REOPEN_SYNC_SEGMENTS));
  wait_cycles(20 * CYCLES_PER_US);

  // THE SYNC WAITS BEHIND A SWEEP
  // Host memory holds every B response, so the sweeper's LOST records stall the
  // tracker while the old run's SYNC arrives.
  memory[1].write_response_hold = 1'b1;
  held = cycle;
  reopen_sync_segments(REOPEN_SYNC_SWEEPER, psn_add(sweeper_first, 700), 1);
  wait_cycles(100);
  network.inject(1, source_frame(REOPEN_SYNC_GROUP, OPC_SYNC, REOPEN_SYNC_OLD, '0, 0), 0);
  wait_cycles(50);
  close_receiver_group(1, REOPEN_SYNC_GROUP);
  receiver_group(1, REOPEN_SYNC_GROUP, REOPEN_SYNC_START, 1'b0);
  while (cycle - held < 500) @(posedge clk);
  $display("reopen_sync: group %0d enabled again %0d cycles after the B responses were held", REOPEN_SYNC_GROUP,
           cycle - held);
  memory[1].write_response_hold = 1'b0;
  wait_cycles(5000);
  checks++;
  if (model.records_lost[1] != model.lost_records(1, REOPEN_SYNC_SWEEPER)) begin
    fail($sformatf("%0d LOST records written, only the %0d of group %0d were due", model.records_lost[1],
                   model.lost_records(1, REOPEN_SYNC_SWEEPER), REOPEN_SYNC_SWEEPER));
  end

  // NEW RUN
  // The same PSNs are placed again and acknowledged from START_PSN.
  stat_read(1, ST_DUPLICATE, duplicates_before);
  reopen_sync_segments(REOPEN_SYNC_GROUP, REOPEN_SYNC_START, REOPEN_SYNC_SEGMENTS);
  wait_cycles(5000);
  stat_read(1, ST_DUPLICATE, duplicates_after);
  check(duplicates_after == duplicates_before, $sformatf("the new run counted %0d of its segments as duplicates",
                                                         duplicates_after - duplicates_before));
  for (int i = 0; i < int'(REOPEN_SYNC_SEGMENTS); i++) begin
    key = model.key_node(1, REOPEN_SYNC_GROUP, psn_add(REOPEN_SYNC_START, i));
    checks++;
    if (!model.record_status.exists(key) || model.record_status[key] != 8'd1) begin
      fail($sformatf("new run PSN %0d completed with status %0d, expected 1 (placed)", REOPEN_SYNC_START + psn_t'(i),
                     model.record_status.exists(key) ? model.record_status[key] : 0));
    end
  end
  wait_cycles(20 * CYCLES_PER_US);
  reg_expect(1, group_reg(REOPEN_SYNC_GROUP, G_STATUS_C), 32'hFF_FFFF,
             32'(psn_add(REOPEN_SYNC_START, REOPEN_SYNC_SEGMENTS)), "the new run's last ACK");
  finish();
endtask
