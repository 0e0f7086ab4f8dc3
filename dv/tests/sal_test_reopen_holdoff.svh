// A group closed and opened again from the same start PSN within the holdoff repairs a PSN that its
// old epoch repaired, and holds a repeated NACK off within the new epoch.
localparam int unsigned REOPEN_HOLDOFF_US = 200;
localparam int unsigned REOPEN_SEGMENTS = 40;
localparam int unsigned REOPEN_BIT = 5;

// REPAIRs of one PSN sent by the source since the mark
function automatic int unsigned reopen_repairs(input int unsigned mark, input psn_t psn);
  int unsigned count;
  count = 0;
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    sal_tb_frame frame;
    frame = network.sent_log[i];
    if (frame.src_node == 0 && frame.opcode() == OPC_REPAIR && frame.psn() == psn) count++;
  end
  return count;
endfunction

// The root asks the source for one PSN of the block
task automatic reopen_nack(input psn_t block);
  byte unsigned empty[$];
  network.inject(0, sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64,
                                        OPC_NACK, 0, 0, child_of[1], level_of[1], block, 64'h1 << REOPEN_BIT,
                                        empty), 0);
endtask

task automatic test_reopen_holdoff();
  psn_t first;
  psn_t lost;
  int unsigned mark;
  int unsigned count;
  longint unsigned nack_cycle;

  setup(1, 64'd2_000_000, 64'd2207);
  start();
  network.log_on = 1'b1;
  reg_write(0, REG_HOLDOFF, 32'(REOPEN_HOLDOFF_US));

  // With 512 ring entries the leaf's ACK is its consumer PSN, so holding the consumer keeps the
  // cumulative ACK at the start and every PSN sent stays live.
  receiver_ring_log2 = 9;
  consumer_hold[1][0] = 1'b1;
  first = block_base(psn_t'(random.next32()));
  lost = first + psn_t'(REOPEN_BIT);

  // FIRST EPOCH
  open_group(0, first, 64, 1);
  stream(0, REOPEN_SEGMENTS);
  wait_sent(0, first + psn_t'(REOPEN_SEGMENTS));
  mark = network.sent_log.size();
  reopen_nack(first);
  nack_cycle = cycle;
  wait_cycles(20 * CYCLES_PER_US);
  count = reopen_repairs(mark, lost);
  check(count == 1, $sformatf("%0d REPAIRs of PSN 0x%06x in the first epoch, expected one", count, lost));

  // SAME PSNS IN A NEW EPOCH
  close_source_group(0);
  close_receiver_group(1, 0);
  open_group(0, first, 64, 1);
  stream(0, REOPEN_SEGMENTS);
  wait_sent(0, first + psn_t'(REOPEN_SEGMENTS));
  mark = network.sent_log.size();
  reopen_nack(first);
  check(cycle - nack_cycle < longint'(REOPEN_HOLDOFF_US * CYCLES_PER_US),
        $sformatf("the second NACK came %0d cycles after the first, past the holdoff", cycle - nack_cycle));
  wait_cycles(20 * CYCLES_PER_US);
  count = reopen_repairs(mark, lost);
  check(count == 1, $sformatf("%0d REPAIRs of PSN 0x%06x after the reopen, expected one", count, lost));
  stat_expect(0, ST_REPAIR_HELD, 0);

  // The new epoch holds its own repair off
  mark = network.sent_log.size();
  reopen_nack(first);
  wait_cycles(20 * CYCLES_PER_US);
  count = reopen_repairs(mark, lost);
  check(count == 0, $sformatf("%0d REPAIRs of PSN 0x%06x within the new epoch's holdoff", count, lost));
  stat_expect(0, ST_REPAIR_HELD, 1);

  consumer_hold[1][0] = 1'b0;
  wait_done(0, 64'd1_000_000);
  model.final_check(0, 0);
  finish();
endtask
