// A NACK whose block holds both released and live PSNs reaches the source while a leaf
// holds the cumulative ACK inside that block. The group runs on afterwards.
localparam int unsigned RELEASED_NACK_LENGTH = 256;
localparam int unsigned RELEASED_NACK_SEGMENTS = 900;
localparam int unsigned RELEASED_NACK_HOLDER = 3;

// Frames of the source since the mark, by opcode, PSN and RELEASED flag
function automatic int unsigned released_nack_count(input int unsigned mark, input int opcode, input psn_t psn,
                                                     input int released, output bitmap_t bitmap);
  int unsigned count;
  count = 0;
  bitmap = '0;
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    sal_tb_frame frame;
    frame = network.sent_log[i];
    if (frame.src_node == 0 && int'(frame.opcode()) == opcode && frame.psn() == psn &&
        (released < 0 || int'(frame.flags() & 1) == released)) begin
      count++;
      bitmap |= frame.bitmap();
    end
  end
  return count;
endfunction

task automatic test_released_nack();
  psn_t first;
  psn_t held;
  psn_t block;
  bitmap_t asked;
  bitmap_t released_bits;
  bitmap_t live_bits;
  bitmap_t seen;
  byte unsigned empty[$];
  int unsigned mark;
  int unsigned count;

  setup(3, 64'd2_000_000, 64'd1606);
  start();
  network.log_on = 1'b1;

  // Root 1 with leaves 2 and 3. With 512 ring entries a leaf's own ACK is its consumer PSN,
  // so leaf 3 holds the cumulative ACK at an unaligned PSN.
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  receiver_ring_log2 = 9;
  first = psn_t'(random.next32());
  held = block_base(psn_add(first, 100)) + 24'd37;
  block = block_base(held);
  consumer_hold[RELEASED_NACK_HOLDER][0] = 1'b1;
  open_group(0, first, RELEASED_NACK_LENGTH, 1);
  reg_write(RELEASED_NACK_HOLDER, group_reg(0, G_DOORBELL), 32'(held));
  model.set_consumer(RELEASED_NACK_HOLDER, 0, held);
  stream(0, RELEASED_NACK_SEGMENTS);

  // The source fills the window of the held ACK and stops.
  wait_sent(0, block + psn_t'(WINDOW_PSNS));
  while (model.cum_ack[0] != held) @(posedge clk);
  wait_cycles(2000);
  check(model.data_next[0] == block + psn_t'(WINDOW_PSNS), "the source ran past the window of the held ACK");

  // NACK FROM THE ROOT
  // PSNs 5 and 20 of the block are released, 40 and 50 are sent and not yet acknowledged.
  released_bits = (64'h1 << 5) | (64'h1 << 20);
  live_bits = (64'h1 << 40) | (64'h1 << 50);
  asked = released_bits | live_bits;
  reg_write(0, REG_IRQ_STATUS, 32'h7);
  reg_expect(0, REG_IRQ_STATUS, 32'h2, 32'h0, "error interrupt before the NACK");
  mark = network.sent_log.size();
  network.inject(0, sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64,
                                        OPC_NACK, 0, 0, child_of[1], level_of[1], block, asked, empty), 0);
  wait_cycles(30 * CYCLES_PER_US);

  // Counted once, with the error interrupt
  stat_expect(0, ST_RELEASED_ERROR, 1);
  stat_expect(0, ST_BEYOND_NEXT_ERROR, 0);
  stat_expect(0, ST_REPAIR_HELD, 0);
  reg_expect(0, REG_IRQ_STATUS, 32'h2, 32'h2, "error interrupt for a released PSN");

  // Two CONFIRMs that never merge, and REPAIRs of the live PSNs only
  count = released_nack_count(mark, OPC_CONFIRM, block, 1, seen);
  check(count == 1 && seen == released_bits,
        $sformatf("%0d RELEASED CONFIRMs with bitmap 0x%016x, expected one with 0x%016x", count, seen, released_bits));
  count = released_nack_count(mark, OPC_CONFIRM, block, 0, seen);
  check(count == 1 && seen == live_bits,
        $sformatf("%0d plain CONFIRMs with bitmap 0x%016x, expected one with 0x%016x", count, seen, live_bits));
  for (int i = 0; i < BLOCK_PSNS; i++) begin
    count = released_nack_count(mark, OPC_REPAIR, block + psn_t'(i), -1, seen);
    check(count == 32'(live_bits[i]), $sformatf("%0d REPAIRs of PSN 0x%06x", count, block + psn_t'(i)));
  end

  // Every receiver holds all four PSNs, so the REPAIRs are duplicates and nothing is LOST.
  for (int n = 1; n < int'(nodes); n++) begin
    stat_expect(n, ST_DUPLICATE, 2);
    stat_expect(n, ST_LOST, 0);
  end

  // THE GROUP RUNS ON
  consumer_hold[RELEASED_NACK_HOLDER][0] = 1'b0;
  wait_done(0, 64'd1_500_000);
  model.final_check(0, 0);
  stat_expect(0, ST_RELEASED_ERROR, 1);
  for (int n = 1; n < int'(nodes); n++) stat_expect(n, ST_LOST, 0);
  finish();
endtask
