// Payload writes of a receiver answered SLVERR. In group 0 one burst of a 700-byte
// segment fails while later segments of the group wait to be placed. In group 1 every
// burst of a 2,000-byte segment fails, all of them on the bus together. Group 2 runs
// on beside them.
localparam int unsigned WRITE_ERROR_SHORT = 700;
localparam int unsigned WRITE_ERROR_LONG = 2000;
localparam int unsigned WRITE_ERROR_QUEUED = 8;  // segments of group 0 behind the failing one

bit              write_error_watch;
longint unsigned write_error_stop[GROUPS];     // first error B of the group, 0 while none
int unsigned     write_error_responses[GROUPS];  // B responses in error
int unsigned     write_error_bursts[GROUPS];   // AW handshakes of the group
int unsigned     write_error_late[GROUPS];     // writes started after the stop

// Group of a receiver write address, GROUPS when it is none
function automatic int unsigned write_error_group(input addr_t addr);
  int unsigned group;
  if (model.record_slot(1, addr, group) >= 0) return group;
  if (model.ring_slot(1, addr, group) >= 0) return group;
  return GROUPS;
endfunction

// Node 1's writes: when each starts, which group it belongs to and how it is answered.
// B responses return in AW order, so each B belongs to the oldest open write.
task automatic write_error_monitor();
  bit offered;
  int unsigned open_group[$];
  offered = 1'b0;
  forever begin
    @(posedge clk);
    if (!write_error_watch) continue;
    if (awvalid[1] && !offered) begin
      int unsigned group;
      group = write_error_group(awaddr[1]);
      if (group < GROUPS && write_error_stop[group] != 0 &&
          cycle > write_error_stop[group] + sal_tb_model::ERROR_STOP_CYCLES) begin
        write_error_late[group]++;
        fail($sformatf("node 1 starts a write of group %0d at 0x%012x, %0d cycles after its error response", group,
                       awaddr[1], cycle - write_error_stop[group]));
      end
      offered = 1'b1;
    end
    if (awvalid[1] && awready[1]) begin
      int unsigned group;
      group = write_error_group(awaddr[1]);
      open_group.push_back(group);
      if (group < GROUPS) write_error_bursts[group]++;
      offered = 1'b0;
    end
    if (bvalid[1] && bready[1] && open_group.size() != 0) begin
      int unsigned group;
      group = open_group.pop_front();
      if (group < GROUPS && bresp[1] != 2'b00) begin
        write_error_responses[group]++;
        if (write_error_stop[group] == 0) write_error_stop[group] = cycle;
      end
    end
  end
endtask

// A group played by the testbench at both ends, as far as the segments go
task automatic write_error_group_open(input int unsigned group, input psn_t first, input int unsigned length);
  receiver_group(1, group, first, 1'b0);
  consumer_hold[1][group] = 1'b1;
  source_group(group, first, length, 1);
  for (int i = 0; i < 64; i++) model.ring_write(group, psn_add(first, i), salt_for(group, psn_add(first, i)));
  model.set_producer(group, psn_add(first, 64));
endtask

function automatic addr_t write_error_slot(input int unsigned group, input psn_t psn);
  int unsigned slot;
  slot = 32'(psn) & ((32'd1 << receiver_ring_log2) - 1);
  return ring_base(group) + addr_t'(slot) * 4096;
endfunction

task automatic write_error_record(input int unsigned group, input psn_t psn);
  longint unsigned key;
  key = model.key_node(1, group, psn);
  checks++;
  if (model.record_status.exists(key) && model.record_status[key] == 8'd1) begin
    fail($sformatf("group %0d PSN 0x%06x has an OK record at cycle %0d although its payload write failed", group,
                   psn, model.record_cycle[key]));
  end
endtask

task automatic test_write_error();
  psn_t first[3];
  int unsigned axi_before;
  int unsigned axi_after;
  logic [31:0] value;
  longint unsigned began;

  setup(1, 64'd400_000, 64'd3105);
  start();
  producer_on = 1'b0;
  plan_tree();
  receiver_ring_log2 = 10;
  first[0] = '0;
  first[1] = psn_t'(random.next32());
  write_error_group_open(0, first[0], WRITE_ERROR_SHORT);
  write_error_group_open(1, first[1], WRITE_ERROR_LONG);
  first[2] = psn_t'(random.next32());
  write_error_group_open(2, first[2], WRITE_ERROR_SHORT);
  reg_write(1, REG_ACK_INTERVAL, 32'd10);
  for (int g = 0; g < GROUPS; g++) begin
    write_error_stop[g] = 0;
    write_error_responses[g] = 0;
    write_error_bursts[g] = 0;
    write_error_late[g] = 0;
  end
  write_error_watch = 1'b1;
  fork
    write_error_monitor();
  join_none

  // ONE FAILED BURST WITH WRITES QUEUED BEHIND IT
  // B responses wait until the design has every write it may open on the bus,
  // so the later segments' bursts are still queued when the error returns.
  memory[1].add_error(write_error_slot(0, first[0]) + 48'h100, write_error_slot(0, first[0]) + 48'h200, 1'b1, 1);
  memory[1].write_response_hold = 1'b1;
  stat_read(1, ST_AXI_ERROR, axi_before);
  for (int i = 0; i <= int'(WRITE_ERROR_QUEUED); i++) begin
    model.note_sent(0, psn_add(first[0], i));
    network.inject(1, source_frame(0, OPC_DATA, psn_add(first[0], i), '0, 0), 0);
  end
  began = cycle;
  while (memory[1].writes.size() < WRITES_MAX && cycle - began < 4000) @(posedge clk);
  $display("write_error: %0d writes open when the B responses are released", memory[1].writes.size());
  memory[1].write_response_hold = 1'b0;
  wait_cycles(3000);
  check(write_error_stop[0] != 0, "the failing burst of group 0 was never answered in error");
  $display("write_error: group 0 stopped by the error B at cycle %0d", write_error_stop[0]);
  write_error_record(0, first[0]);
  stat_read(1, ST_AXI_ERROR, axi_after);
  $display("write_error: group 0 had %0d bursts, %0d answered in error, %0d started after the stop",
           write_error_bursts[0], write_error_responses[0], write_error_late[0]);
  check(axi_after - axi_before == write_error_responses[0],
        $sformatf("AXI_ERROR moved by %0d for %0d writes of group 0 answered in error", axi_after - axi_before,
                  write_error_responses[0]));
  reg_read(1, REG_GROUP_ERROR, value);
  check(value[1:0] == 2'b01, $sformatf("GROUP_ERROR reads 0x%08x after the write error of group 0", value));

  // EVERY BURST OF ONE SEGMENT FAILS
  memory[1].add_error(write_error_slot(1, first[1]), write_error_slot(1, first[1]) + 48'd4096, 1'b1,
                      (WRITE_ERROR_LONG + BURST_BYTES - 1) / BURST_BYTES);
  memory[1].write_response_hold = 1'b1;
  stat_read(1, ST_AXI_ERROR, axi_before);
  model.note_sent(1, first[1]);
  network.inject(1, source_frame(1, OPC_DATA, first[1], '0, 0), 0);
  began = cycle;
  while (write_error_bursts[1] < (WRITE_ERROR_LONG + BURST_BYTES - 1) / BURST_BYTES && cycle - began < 4000) begin
    @(posedge clk);
  end
  wait_cycles(50);
  memory[1].write_response_hold = 1'b0;
  wait_cycles(2000);
  write_error_record(1, first[1]);
  stat_read(1, ST_AXI_ERROR, axi_after);
  $display("write_error: group 1 had %0d bursts, %0d answered in error", write_error_bursts[1],
           write_error_responses[1]);
  check(write_error_responses[1] == (WRITE_ERROR_LONG + BURST_BYTES - 1) / BURST_BYTES,
        $sformatf("%0d payload bursts of group 1 answered in error, expected every one", write_error_responses[1]));
  check(axi_after - axi_before == write_error_responses[1],
        $sformatf("AXI_ERROR moved by %0d for %0d writes of group 1 answered in error", axi_after - axi_before,
                  write_error_responses[1]));
  reg_read(1, REG_GROUP_ERROR, value);
  check(value[1:0] == 2'b11, $sformatf("GROUP_ERROR reads 0x%08x after the write error of group 1", value));

  // The third group is placed as usual and acknowledged.
  model.note_sent(2, first[2]);
  network.inject(1, source_frame(2, OPC_DATA, first[2], '0, 0), 0);
  wait_cycles(20 * CYCLES_PER_US);
  check(model.prefix[1][2] == psn_add(first[2], 1), "the segment of group 2 was not completed beside the errors");
  check(model.ack_sent_valid[1][2] && model.ack_sent[1][2] == psn_add(first[2], 1),
        "group 2 sent no ACK of its segment");
  write_error_watch = 1'b0;
  finish();
endtask
