// The window held by an unaligned cumulative ACK, across the PSN wrap.
localparam int unsigned WINDOW_WRAP_LENGTH = 256;
localparam psn_t WINDOW_WRAP_START = 24'hFF_FF9C;
localparam psn_t WINDOW_WRAP_CONSUMER = WINDOW_WRAP_START + 24'd37;  // unaligned, and the last block before the wrap

task automatic test_window_wrap();
  psn_t edge_psn;
  setup(1, 64'd2_000_000, 64'd606);
  start();

  // With 512 ring entries the receiver's own ACK is its consumer PSN.
  receiver_ring_log2 = 9;
  consumer_hold[1][0] = 1'b1;
  open_group(0, WINDOW_WRAP_START, WINDOW_WRAP_LENGTH, 1);
  reg_write(1, group_reg(0, G_DOORBELL), 32'(WINDOW_WRAP_CONSUMER));
  model.set_consumer(1, 0, WINDOW_WRAP_CONSUMER);
  stream(0, 1200);

  // The source fills the window of the unaligned ACK and stops at its edge.
  edge_psn = block_base(WINDOW_WRAP_CONSUMER) + psn_t'(WINDOW_PSNS);
  wait_sent(0, edge_psn);
  wait_cycles(30_000);
  check(model.data_next[0] == edge_psn, $sformatf("source sent up to 0x%06x, the window ends at 0x%06x",
                                                  model.data_next[0], edge_psn));
  reg_expect(0, group_reg(0, G_STATUS_A), 32'hFF_FFFF, 32'(WINDOW_WRAP_CONSUMER),
             "cumulative ACK held by the consumer");
  reg_expect(0, group_reg(0, G_STATUS_B), 32'hFF_FFFF, 32'(edge_psn), "next PSN at the window edge");
  reg_expect(1, group_reg(0, G_STATUS_C), 32'hFF_FFFF, 32'(WINDOW_WRAP_CONSUMER), "receiver ACK");
  reg_expect(1, group_reg(0, G_STATUS_B), 32'hFF_FFFF, 32'(edge_psn - 1'b1), "highest PSN seen");
  stat_expect(1, ST_RING_FULL, 0);

  // Released, the group runs to its end across the wrap.
  consumer_hold[1][0] = 1'b0;
  wait_done(0, 64'd1_500_000);
  model.final_check(0, 0);
  expect_clean(1);
  finish();
endtask
