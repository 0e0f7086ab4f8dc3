// A source group stopped by an AXI read error while its REPAIR jobs wait for host data.
localparam int unsigned ERROR_REPAIR_LENGTH = 1024;
localparam int unsigned ERROR_REPAIR_SEGMENTS = 300;
localparam int unsigned ERROR_REPAIR_LOST = 40;   // offset of the first lost PSN
localparam int unsigned ERROR_REPAIR_FAILING = 2;  // the REPAIR whose read fails, from the first

function automatic addr_t error_repair_slot(input psn_t psn);
  int unsigned slot;
  slot = 32'(psn) % (32'd1 << source_ring_log2[0]);
  return ring_base(0) + addr_t'(slot) * 48'd4096;
endfunction

// Reads of the source open on the ring slots of the lost PSNs
function automatic int unsigned error_repair_open(input psn_t lost);
  int unsigned count;
  count = 0;
  foreach (memory[0].reads[i]) begin
    for (int unsigned k = 0; k < 4; k++) begin
      addr_t slot;
      slot = error_repair_slot(lost + psn_t'(k));
      if (memory[0].reads[i].addr >= slot && memory[0].reads[i].addr < slot + 48'd4096) count++;
    end
  end
  return count;
endfunction

// True when the oldest open read of group 0 lies on a lost PSN's slot, so every DATA read
// ahead of the REPAIRs has returned
function automatic bit error_repair_at_head(input psn_t lost);
  foreach (memory[0].reads[i]) begin
    if (memory[0].reads[i].id != 0) continue;
    for (int unsigned k = 0; k < 4; k++) begin
      addr_t slot;
      slot = error_repair_slot(lost + psn_t'(k));
      if (memory[0].reads[i].addr >= slot && memory[0].reads[i].addr < slot + 48'd4096) return 1'b1;
    end
    return 1'b0;
  end
  return 1'b0;
endfunction

// The memory model reports a read error to the reference model at the first beat answered in
// error, and the group stops a fixed number of cycles later.
task automatic error_repair_follow();
  while (!model.stopped[0]) @(posedge clk);
  $display("error_repair: read error returned at cycle %0d", cycle);

  // The model stops following the group's frames at once, while frames that start within
  // its grace are still sent. They are checked and counted as sent here.
  begin
    int unsigned next;
    longint unsigned stop_at;
    next = network.sent_log.size();
    stop_at = model.stop_cycle[0] + 64'(8 * SEG_BEATS_MAX);
    while (cycle < stop_at) begin
      @(posedge clk);
      while (next < network.sent_log.size()) begin
        sal_tb_frame frame;
        frame = network.sent_log[next];
        next++;
        if (frame.src_node != 0 || frame.group() != 0) continue;
        if (frame.opcode() != OPC_DATA && frame.opcode() != OPC_REPAIR) continue;
        $display("error_repair: %s sent in the stop grace", frame.describe());
        model.check_payload(frame);
        if (frame.opcode() == OPC_DATA) model.note_sent(0, frame.psn());
      end
    end
  end
endtask

task automatic test_error_repair();
  psn_t first;
  psn_t lost;
  psn_t failing;
  psn_t again;
  logic [31:0] value;
  longint unsigned limit;
  int unsigned open_reads;
  int unsigned repairs;
  int unsigned latency;

  setup(1, 64'd2_000_000, 64'd2202);
  start();
  if ($value$plusargs("READ_LATENCY_MIN=%d", latency)) memory[0].latency_min = latency;
  if ($value$plusargs("READ_LATENCY_MAX=%d", latency)) memory[0].latency_max = latency;
  $display("error_repair: source reads take %0d to %0d cycles", memory[0].latency_min,
           memory[0].latency_max);
  network.log_on = 1'b1;
  first = psn_t'(random.next32());
  lost = psn_add(first, ERROR_REPAIR_LOST);
  failing = lost + psn_t'(ERROR_REPAIR_FAILING);
  open_group(0, first, ERROR_REPAIR_LENGTH, 1);

  // Four PSNs lost in one block's worth of segments, so four REPAIR jobs at once
  for (int k = 0; k < 4; k++) begin
    psn_t psn;
    psn = lost + psn_t'(k);
    void'(network.add_rule(sal_tb_rule::DROP, 0, 1, OPC_DATA, 0, longint'(psn), 1, 1));
  end
  stream(0, ERROR_REPAIR_SEGMENTS);

  // The DATA read of the failing slot is done once it is on the wire; the next read of it is
  // the REPAIR's.
  wait_sent(0, lost + 24'd8);
  memory[0].add_error(error_repair_slot(failing), error_repair_slot(failing) + 48'd4096, 1'b0, 1);
  fork
    error_repair_follow();
  join_none

  // HOLD THE REPAIR READS
  // Group 0's read data is held only once a REPAIR read is the group's oldest. Held earlier,
  // DATA jobs waiting for host data fill the parking limit and no REPAIR read is ever issued.
  // The watchdog bounds both waits.
  while (model.received[0][OPC_NACK] == 0) @(posedge clk);
  while (!error_repair_at_head(lost)) @(posedge clk);
  memory[0].read_hold_ids[0] = 1'b1;
  $display("error_repair: REPAIR reads held from cycle %0d", cycle);
  while (error_repair_open(lost) < 3) @(posedge clk);
  open_reads = error_repair_open(lost);
  $display("error_repair: %0d REPAIR reads open when the host answers", open_reads);
  check(open_reads >= 2, $sformatf("only %0d REPAIR reads in flight when the error comes", open_reads));
  memory[0].read_hold_ids[0] = 1'b0;

  // THE ERROR STOPS THE GROUP
  limit = cycle + 64'd20_000;
  do begin
    wait_cycles(100);
    reg_read(0, REG_GROUP_ERROR, value);
  end while (!value[0] && cycle < limit);
  check(value == 32'h1, $sformatf("GROUP_ERROR reads 0x%08x after the read error", value));
  check(memory[0].reads_failed == 1, $sformatf("%0d reads answered with an error", memory[0].reads_failed));
  stat_expect(0, ST_AXI_ERROR, 1);
  reg_expect(0, REG_IRQ_STATUS, 32'h2, 32'h2, "error interrupt");
  wait_cycles(20 * CYCLES_PER_US);

  // The failing PSN never goes out, and only PSNs that were sent complete.
  repairs = 0;
  foreach (network.sent_log[i]) begin
    if (network.sent_log[i].src_node == 0 && network.sent_log[i].opcode() == OPC_REPAIR) begin
      repairs++;
      check(network.sent_log[i].psn() != failing, "the REPAIR whose read failed was sent");
    end
  end
  $display("error_repair: %0d REPAIRs left before the group stopped", repairs);
  for (int k = 0; k < 4; k++) begin
    longint unsigned key;
    key = model.key_node(1, 0, lost + psn_t'(k));
    if (model.record_status.exists(key)) begin
      check(model.record_status[key] == 8'd1, $sformatf("PSN 0x%06x completed LOST", lost + psn_t'(k)));
    end
  end
  stat_expect(1, ST_LOST, 0);

  // RESTART
  close_source_group(0);
  close_receiver_group(1, 0);
  reg_expect(0, REG_GROUP_ERROR, '1, 32'h1, "GROUP_ERROR while disabled");
  again = first + 24'h00_2000;
  plan_tree();
  receiver_group(1, 0, again, 1'b0);
  source_group(0, again, ERROR_REPAIR_LENGTH, 1);
  reg_expect(0, REG_GROUP_ERROR, '1, 32'h0, "GROUP_ERROR after the enable");
  stream(0, 100);
  wait_done(0, 64'd1_000_000);
  model.final_check(0, 0);
  finish();
endtask
