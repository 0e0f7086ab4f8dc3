// Back-to-back minimum-size ACKs and NACKs from eight children into one receiver.
localparam int unsigned CONTROL_BURST_LENGTH = 64;
localparam int unsigned CONTROL_BURST_SEGMENTS = 300;

task automatic test_control_burst();
  int unsigned count_before[STATS];
  int unsigned count_after[STATS];
  psn_t first;
  psn_t missing;
  int unsigned acks;

  setup(1, 64'd2_000_000, 64'd707);
  start();
  first = psn_t'(random.next32());
  plan_tree();
  for (int c = 0; c < CHILDREN; c++) begin
    model.set_virtual_child(0, 1, c);
    network.virtual_ip_ok[virtual_child_ip(c)] = 1'b1;
  end

  // The root's children are played by the testbench.
  virtual_mask[1] = 8'hFF;
  receiver_group(1, 0, first, 1'b0);
  source_group(0, first, CONTROL_BURST_LENGTH, 1);
  for (int c = 0; c < CHILDREN; c++) network.inject(1, child_frame(1, c, 0, OPC_ACK, first, '0), 0);
  stream(0, CONTROL_BURST_SEGMENTS);
  wait_sent(0, psn_add(first, CONTROL_BURST_SEGMENTS));
  wait_prefix(1, 0, psn_add(first, CONTROL_BURST_SEGMENTS));
  wait_cycles(2000);

  // EIGHT NACKS FOR ONE PSN
  missing = psn_add(first, CONTROL_BURST_SEGMENTS - 5);
  stats_read(1, count_before);
  for (int c = 0; c < CHILDREN; c++) begin
    network.inject(1, child_frame(1, c, 0, OPC_NACK, block_base(missing),
                                  64'h1 << 32'(missing - block_base(missing))), 0);
  end
  wait_cycles(3000);
  stats_read(1, count_after);
  check(count_after[ST_RX_NACK] - count_before[ST_RX_NACK] == CHILDREN, "child NACKs lost");
  check(count_after[ST_NACK_FORWARDED] + count_after[ST_NACK_ABSORBED] - count_before[ST_NACK_FORWARDED] -
        count_before[ST_NACK_ABSORBED] == CHILDREN, "child NACKs neither forwarded nor absorbed");
  check(count_after[ST_NACK_FORWARDED] - count_before[ST_NACK_FORWARDED] >= 1, "no child NACK forwarded");

  // ACKS AT LINE RATE
  // Every child climbs one PSN per frame, so the last frame of each child sets the result.
  stats_read(1, count_before);
  acks = 0;
  for (int unsigned value = 1; value <= CONTROL_BURST_SEGMENTS; value++) begin
    for (int c = 0; c < CHILDREN; c++) begin
      network.inject(1, child_frame(1, c, 0, OPC_ACK, psn_add(first, value), '0), 0);
      acks++;
    end
  end
  wait_done(0, 64'd500_000);
  wait_cycles(2000);
  stats_read(1, count_after);
  check(count_after[ST_RX_ACK] - count_before[ST_RX_ACK] == acks,
        $sformatf("%0d of %0d child ACKs taken", count_after[ST_RX_ACK] - count_before[ST_RX_ACK], acks));
  check(count_after[ST_ACK_IGNORED] == count_before[ST_ACK_IGNORED], "child ACKs ignored");
  check(count_after[ST_DROP_NO_BUFFER] == 0, "control frames dropped for want of room");
  check(count_after[ST_CHILD_BAD_IP] == 0, "child frames refused");
  reg_expect(1, group_reg(0, G_STATUS_C), 32'hFF_FFFF, 32'(psn_add(first, CONTROL_BURST_SEGMENTS)), "root ACK");
  reg_expect(0, group_reg(0, G_STATUS_A), 32'hFF_FFFF, 32'(psn_add(first, CONTROL_BURST_SEGMENTS)), "source ACK");
  model.final_check(0, 0);
  finish();
endtask
