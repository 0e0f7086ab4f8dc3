// A leaf loses a segment, its first REPAIR and the CONFIRMs of its block, while a sibling
// keeps forwarding NACKs for later PSNs of the same block through their common parent.
localparam int unsigned LOST_CONFIRM_LENGTH = 1024;
localparam int unsigned LOST_CONFIRM_SEGMENTS = 160;
localparam int unsigned LOST_CONFIRM_LEAF = 3;
localparam int unsigned LOST_CONFIRM_SIBLING = 4;

// NACK frames of a node that ask for psn
function automatic int unsigned lost_confirm_nacks(input int src, input psn_t psn);
  int unsigned count;
  count = 0;
  foreach (network.sent_log[i]) begin
    sal_tb_frame frame;
    frame = network.sent_log[i];
    if (frame.src_node == src && frame.opcode() == OPC_NACK && frame.psn() == block_base(psn) &&
        frame.bitmap()[6'(psn - block_base(psn))]) count++;
  end
  return count;
endfunction

function automatic int unsigned lost_confirm_repairs(input psn_t psn);
  int unsigned count;
  count = 0;
  foreach (network.sent_log[i]) begin
    if (network.sent_log[i].src_node == 0 && network.sent_log[i].opcode() == OPC_REPAIR &&
        network.sent_log[i].psn() == psn) count++;
  end
  return count;
endfunction

task automatic test_lost_confirm();
  psn_t first;
  psn_t victim;
  psn_t block;
  longint unsigned first_nack;
  longint unsigned retry_nack;

  setup(4, 64'd3_000_000, 64'd1202);
  start();
  network.log_on = 1'b1;

  // root 1, node 2 at level 2, leaves 3 and 4 under node 2
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 2;
  parent_of[4] = 2;
  first = psn_t'(random.next32());
  open_group(0, first, LOST_CONFIRM_LENGTH, 1);

  // LOSSES
  // The leaf misses the victim, its first REPAIR and every CONFIRM of the block until the
  // second REPAIR. The sibling misses four later PSNs of the block, so the parent forwards
  // NACKs for other PSNs of this block between the leaf's first NACK and its retry.
  victim = block_base(psn_add(first, 70)) + 24'd2;
  block = block_base(victim);
  void'(network.add_rule(sal_tb_rule::DROP, 0, LOST_CONFIRM_LEAF, OPC_DATA, 0, longint'(victim), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, LOST_CONFIRM_LEAF, OPC_REPAIR, 0, longint'(victim), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, LOST_CONFIRM_LEAF, OPC_CONFIRM, 0, longint'(block), 1, 0));
  for (int i = 1; i <= 4; i++) begin
    psn_t later;
    later = victim + psn_t'(8 * i);
    void'(network.add_rule(sal_tb_rule::DROP, 0, LOST_CONFIRM_SIBLING, OPC_DATA, 0, longint'(later), 1, 1));
  end

  stream(0, LOST_CONFIRM_SEGMENTS);
  wait_done(0, 64'd2_500_000);
  model.final_check(0, 0);

  // The leaf asked twice, RETRY_DELAY apart, and the retry passed both filters.
  check(lost_confirm_nacks(LOST_CONFIRM_LEAF, victim) == 2,
        $sformatf("the leaf sent %0d NACKs for PSN 0x%06x, expected the first and one retry",
                  lost_confirm_nacks(LOST_CONFIRM_LEAF, victim), victim));
  check(lost_confirm_nacks(1, victim) == 2,
        $sformatf("the root forwarded %0d NACKs for PSN 0x%06x, expected 2", lost_confirm_nacks(1, victim), victim));
  check(lost_confirm_repairs(victim) == 2,
        $sformatf("the source sent %0d REPAIRs of PSN 0x%06x, expected 2", lost_confirm_repairs(victim), victim));
  first_nack = 0;
  retry_nack = 0;
  foreach (network.sent_log[i]) begin
    sal_tb_frame frame;
    frame = network.sent_log[i];
    if (frame.src_node == LOST_CONFIRM_LEAF && frame.opcode() == OPC_NACK && frame.psn() == block &&
        frame.bitmap()[6'(victim - block)]) begin
      if (first_nack == 0) first_nack = frame.ready_cycle;
      else retry_nack = frame.ready_cycle;
    end
  end
  // RETRY_DELAY is 80 us; the retry fires on a microsecond tick
  check(retry_nack >= first_nack + 64'd79 * CYCLES_PER_US && retry_nack <= first_nack + 64'd82 * CYCLES_PER_US,
        $sformatf("the retry left %0d cycles after the first NACK", retry_nack - first_nack));

  // Each node completes its lost PSNs once, by REPAIR.
  for (int n = 1; n < int'(nodes); n++) begin
    int unsigned expected;
    expected = n == LOST_CONFIRM_LEAF ? 1 : (n == LOST_CONFIRM_SIBLING ? 4 : 0);
    check(model.records_repair[n] == expected,
          $sformatf("node %0d completed %0d PSNs by REPAIR, expected %0d", n, model.records_repair[n], expected));
    stat_expect(n, ST_LOST, 0);
    stat_expect(n, ST_UNALIGNED, 0);
  end
  stat_expect(0, ST_RELEASED_ERROR, 0);
  stat_expect(0, ST_BEYOND_NEXT_ERROR, 0);
  finish();
endtask
