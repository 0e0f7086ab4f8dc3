// Group 2 of a receiver is disabled and enabled again sixteen times while something of
// its old run waits, and then starts again from the same START_PSN. First a SYNC of
// the old run waits behind another group's sweep, then placements of the old run wait
// for B responses that host memory holds. Nothing of the old run may act in the new run.
localparam int unsigned EPOCH_WRAP_GROUP = 2;
localparam int unsigned EPOCH_WRAP_SWEEPER = 3;
localparam psn_t EPOCH_WRAP_START = 24'd1000;
localparam int unsigned EPOCH_WRAP_LENGTH = 64;
localparam int unsigned EPOCH_WRAP_SEGMENTS = 40;
localparam psn_t EPOCH_WRAP_OLD_SYNC = 24'd3000;
localparam int unsigned EPOCH_WRAP_RESTARTS = 16;
localparam int unsigned EPOCH_WRAP_NEW_SEGMENTS = 48;
localparam int unsigned EPOCH_WRAP_WRITE_LATENCY = 200;  // cycles, so that placements stay open long enough

bit              epoch_wrap_watch;
int unsigned     epoch_wrap_writes;  // write addresses of the group taken while watched
addr_t           epoch_wrap_first_addr;
longint unsigned epoch_wrap_first_cycle;

// Payload and record writes of the group that start at node 1
task automatic epoch_wrap_monitor();
  epoch_wrap_writes = 0;
  forever begin
    @(posedge clk);
    if (epoch_wrap_watch && awvalid[1] && awready[1]) begin
      int unsigned group;
      if (model.record_slot(1, awaddr[1], group) < 0) void'(model.ring_slot(1, awaddr[1], group));
      if (group == EPOCH_WRAP_GROUP) begin
        if (epoch_wrap_writes == 0) begin
          epoch_wrap_first_addr = awaddr[1];
          epoch_wrap_first_cycle = cycle;
        end
        epoch_wrap_writes++;
      end
    end
  end
endtask

// Spaced so that every segment finds a receive-buffer slot
task automatic epoch_wrap_segments(input int unsigned group, input psn_t first, input int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    model.ring_write(group, psn_add(first, i), salt_for(group, psn_add(first, i)));
    model.note_sent(group, psn_add(first, i));
    network.inject(1, source_frame(group, OPC_DATA, psn_add(first, i), '0, 0), longint'(i) * 64);
  end
endtask

// A run of the group at START_PSN with its first segments placed
task automatic epoch_wrap_old_run();
  receiver_group(1, EPOCH_WRAP_GROUP, EPOCH_WRAP_START, 1'b0);
  epoch_wrap_segments(EPOCH_WRAP_GROUP, EPOCH_WRAP_START, EPOCH_WRAP_SEGMENTS);
  wait_prefix(1, EPOCH_WRAP_GROUP, psn_add(EPOCH_WRAP_START, EPOCH_WRAP_SEGMENTS));
  wait_cycles(20 * CYCLES_PER_US);
endtask

// The first disable and fifteen more enables and disables. GROUP_DISABLE_DONE is read
// after every disable: set, or clear while writes of the group are held open.
task automatic epoch_wrap_restarts(input bit done_expected, output longint unsigned first_disable);
  for (int unsigned restart = 0; restart < EPOCH_WRAP_RESTARTS; restart++) begin
    if (restart != 0) receiver_group(1, EPOCH_WRAP_GROUP, EPOCH_WRAP_START, 1'b0);
    if (done_expected) begin
      close_receiver_group(1, EPOCH_WRAP_GROUP);
    end else begin
      enable_shadow[1][EPOCH_WRAP_GROUP] = 1'b0;
      reg_write(1, REG_GROUP_ENABLE, 32'(enable_shadow[1]));
      model.receiver_disable(1, EPOCH_WRAP_GROUP);
      network.member[EPOCH_WRAP_GROUP][1] = 1'b0;
      reg_expect(1, REG_GROUP_DISABLE_DONE, 32'h1 << EPOCH_WRAP_GROUP, 32'h0,
                 $sformatf("disable %0d with writes of the group held open", restart + 1));
    end
    if (restart == 0) first_disable = model.disable_cycle[1][EPOCH_WRAP_GROUP];
  end
  receiver_group(1, EPOCH_WRAP_GROUP, EPOCH_WRAP_START, 1'b0);
  $display("epoch_wrap: group %0d enabled for the %0dth time since cycle %0d at cycle %0d", EPOCH_WRAP_GROUP,
           EPOCH_WRAP_RESTARTS, first_disable, model.enable_cycle[1][EPOCH_WRAP_GROUP]);
endtask

// Nothing of the old run between its disable and the new run's first segment
task automatic epoch_wrap_quiet(input string what);
  logic [31:0] base;
  epoch_wrap_watch = 1'b0;
  check(epoch_wrap_writes == 0,
        $sformatf("%s: %0d writes of group %0d started after its disable, the first at 0x%012x at cycle %0d", what,
                  epoch_wrap_writes, EPOCH_WRAP_GROUP, epoch_wrap_first_addr, epoch_wrap_first_cycle));
  check(model.lost_records(1, EPOCH_WRAP_GROUP) == 0 && model.prefix[1][EPOCH_WRAP_GROUP] == EPOCH_WRAP_START,
        $sformatf("%s: the new run completed up to 0x%06x with %0d LOST records before its first segment", what,
                  model.prefix[1][EPOCH_WRAP_GROUP], model.lost_records(1, EPOCH_WRAP_GROUP)));
  reg_read(1, group_reg(EPOCH_WRAP_GROUP, G_STATUS_A), base);
  check(psn_t'(base) == EPOCH_WRAP_START, $sformatf("%s: the new run's window base reads 0x%06x, expected 0x%06x",
                                                     what, psn_t'(base), EPOCH_WRAP_START));
endtask

// The new run takes its segments from START_PSN as new data and acknowledges them
task automatic epoch_wrap_new_run(input string what);
  int unsigned counts_before[STATS];
  int unsigned counts_after[STATS];
  longint unsigned key;
  psn_t last;
  stats_read(1, counts_before);
  epoch_wrap_segments(EPOCH_WRAP_GROUP, EPOCH_WRAP_START, EPOCH_WRAP_NEW_SEGMENTS);
  last = psn_add(EPOCH_WRAP_START, EPOCH_WRAP_NEW_SEGMENTS);
  wait_cycles(EPOCH_WRAP_NEW_SEGMENTS * 64 + 5000);
  stats_read(1, counts_after);
  check(counts_after[ST_DUPLICATE] == counts_before[ST_DUPLICATE] && counts_after[ST_LOST] == counts_before[ST_LOST],
        $sformatf("%s: the new run counted %0d of its segments as duplicates and %0d PSNs as LOST", what,
                  counts_after[ST_DUPLICATE] - counts_before[ST_DUPLICATE],
                  counts_after[ST_LOST] - counts_before[ST_LOST]));
  for (int i = 0; i < int'(EPOCH_WRAP_NEW_SEGMENTS); i++) begin
    key = model.key_node(1, EPOCH_WRAP_GROUP, psn_add(EPOCH_WRAP_START, i));
    checks++;
    if (!model.record_status.exists(key) || model.record_status[key] != 8'd1) begin
      fail($sformatf("%s: new run PSN 0x%06x completed with status %0d, expected 1 (placed)", what,
                     psn_add(EPOCH_WRAP_START, i), model.record_status.exists(key) ? model.record_status[key] : 0));
    end
  end
  wait_cycles(20 * CYCLES_PER_US);
  reg_expect(1, group_reg(EPOCH_WRAP_GROUP, G_STATUS_A), 32'hFF_FFFF, 32'(last), {what, ": the new run's window base"});
  reg_expect(1, group_reg(EPOCH_WRAP_GROUP, G_STATUS_C), 32'hFF_FFFF, 32'(last), {what, ": the new run's last ACK"});
  check(model.ack_sent_valid[1][EPOCH_WRAP_GROUP] && model.ack_sent[1][EPOCH_WRAP_GROUP] == last,
        $sformatf("%s: the node's last ACK of the new run is 0x%06x, expected 0x%06x", what,
                  model.ack_sent[1][EPOCH_WRAP_GROUP], last));
endtask

// True while a write burst that starts at addr waits for its B response
function automatic bit epoch_wrap_open(input addr_t addr);
  foreach (memory[1].writes[i]) if (memory[1].writes[i].addr == addr && memory[1].writes[i].data_done) return 1'b1;
  return 1'b0;
endfunction

task automatic test_epoch_wrap();
  psn_t sweeper_first;
  psn_t sweep_end;
  longint unsigned first_disable;
  longint unsigned limit;
  int unsigned lost_before;
  addr_t record_addr;
  addr_t payload_addr;
  psn_t recorded;
  int unsigned slot;

  setup(1, 64'd600_000, 64'd4409);
  start();
  producer_on = 1'b0;
  plan_tree();
  reg_write(1, REG_ACK_INTERVAL, 32'd10);
  receiver_ring_log2 = 12;
  source_group(EPOCH_WRAP_GROUP, EPOCH_WRAP_START, EPOCH_WRAP_LENGTH, 1);
  epoch_wrap_watch = 1'b0;
  fork
    epoch_wrap_monitor();
  join_none

  // A SYNC OF THE OLD RUN BEHIND A SWEEP
  // Host memory holds every B response, so the LOST records of group 3's sweep stall
  // the tracker, and the old run's SYNC 3000 waits behind them through the restarts.
  epoch_wrap_old_run();
  sweeper_first = psn_t'(random.next32());
  sweep_end = block_base(psn_add(sweeper_first, 700)) - psn_t'(WINDOW_PSNS - BLOCK_PSNS);
  receiver_group(1, EPOCH_WRAP_SWEEPER, sweeper_first, 1'b0);
  consumer_hold[1][EPOCH_WRAP_SWEEPER] = 1'b1;
  source_group(EPOCH_WRAP_SWEEPER, sweeper_first, 0, 1);
  memory[1].write_response_hold = 1'b1;
  epoch_wrap_segments(EPOCH_WRAP_SWEEPER, psn_add(sweeper_first, 700), 1);
  wait_cycles(100);
  network.inject(1, source_frame(EPOCH_WRAP_GROUP, OPC_SYNC, EPOCH_WRAP_OLD_SYNC, '0, 0), 0);
  wait_cycles(50);
  check(memory[1].writes.size() != 0 && model.prefix[1][EPOCH_WRAP_SWEEPER] != sweep_end,
        $sformatf("the sweep of group %0d is not held: %0d writes open, completed up to 0x%06x of 0x%06x",
                  EPOCH_WRAP_SWEEPER, memory[1].writes.size(), model.prefix[1][EPOCH_WRAP_SWEEPER], sweep_end));
  epoch_wrap_writes = 0;
  epoch_wrap_watch = 1'b1;
  epoch_wrap_restarts(1'b1, first_disable);
  wait_cycles(100);
  memory[1].write_response_hold = 1'b0;
  limit = cycle + 64'd20_000;
  while (model.prefix[1][EPOCH_WRAP_SWEEPER] != sweep_end && cycle < limit) begin
    wait_cycles(64);
  end
  wait_cycles(3000);
  $display("epoch_wrap: group %0d swept to 0x%06x, %0d LOST records in all", EPOCH_WRAP_SWEEPER,
           model.prefix[1][EPOCH_WRAP_SWEEPER], model.records_lost[1]);
  check(model.records_lost[1] == model.lost_records(1, EPOCH_WRAP_SWEEPER),
        $sformatf("%0d LOST records written, only the %0d of group %0d were due", model.records_lost[1],
                  model.lost_records(1, EPOCH_WRAP_SWEEPER), EPOCH_WRAP_SWEEPER));
  epoch_wrap_quiet("SYNC across the restarts");
  epoch_wrap_new_run("SYNC across the restarts");
  close_receiver_group(1, EPOCH_WRAP_SWEEPER);

  // PLACEMENTS OF THE OLD RUN HELD OPEN
  // Every B response comes 200 cycles after its data, and host memory holds them
  // once the record of PSN 1040 is open, when PSN 1041's payload is open as well.
  // The disables cannot complete, so GROUP_DISABLE_DONE reads clear each time.
  close_receiver_group(1, EPOCH_WRAP_GROUP);
  lost_before = model.records_lost[1];
  epoch_wrap_old_run();
  memory[1].set_backpressure(100, EPOCH_WRAP_WRITE_LATENCY, EPOCH_WRAP_WRITE_LATENCY);
  recorded = psn_add(EPOCH_WRAP_START, EPOCH_WRAP_SEGMENTS);
  slot = 32'(recorded) % (1 << receiver_ring_log2);
  record_addr = record_base(EPOCH_WRAP_GROUP) + addr_t'(slot) * 16;
  slot = 32'(psn_add(recorded, 1)) % (1 << receiver_ring_log2);
  payload_addr = ring_base(EPOCH_WRAP_GROUP) + addr_t'(slot) * 4096;
  epoch_wrap_segments(EPOCH_WRAP_GROUP, recorded, 2);
  limit = cycle + 64'd5000;
  while (!epoch_wrap_open(record_addr) && cycle < limit) @(posedge clk);
  memory[1].write_response_hold = 1'b1;
  $display("epoch_wrap: cycle %0d B responses held with %0d writes open, PSN 0x%06x's payload %s", cycle,
           memory[1].writes.size(), recorded + 1'b1, epoch_wrap_open(payload_addr) ? "among them" : "not among them");
  check(epoch_wrap_open(record_addr), $sformatf("the record of PSN 0x%06x is not open when B is held", recorded));
  epoch_wrap_writes = 0;
  epoch_wrap_watch = 1'b1;
  epoch_wrap_restarts(1'b0, first_disable);
  wait_cycles(100);
  memory[1].write_response_hold = 1'b0;
  memory[1].set_backpressure(100, 4, 40);
  limit = cycle + 64'd10_000;
  while (memory[1].writes.size() != 0 && cycle < limit) @(posedge clk);
  wait_cycles(3000);
  check(model.records_lost[1] == lost_before,
        $sformatf("%0d LOST records written after the placements were held", model.records_lost[1] - lost_before));
  epoch_wrap_quiet("placements across the restarts");
  epoch_wrap_new_run("placements across the restarts");

  model.final_check(EPOCH_WRAP_GROUP, 0);
  finish();
endtask
