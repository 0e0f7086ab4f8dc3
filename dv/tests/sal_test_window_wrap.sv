// The window held by an unaligned cumulative ACK, across the PSN wrap.
module sal_test_window_wrap;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  localparam int unsigned LENGTH = 256;
  localparam psn_t START = 24'hFF_FF9C;
  localparam psn_t CONSUMER = START + 24'd37;  // unaligned, and the last block before the wrap

  sal_tb_env #(
    .RECEIVERS      (1),
    .NAME           ("window_wrap"),
    .WATCHDOG_CYCLES(64'd2_000_000),
    .SEED           (64'd606)
  ) env ();

  initial begin
    psn_t edge_psn;
    env.start();

    // With 512 ring entries the receiver's own ACK is its consumer PSN.
    env.receiver_ring_log2 = 9;
    env.consumer_hold[1][0] = 1'b1;
    env.open_group(0, START, LENGTH, 1);
    env.reg_write(1, group_reg(0, G_DOORBELL), 32'(CONSUMER));
    model.set_consumer(1, 0, CONSUMER);
    env.stream(0, 1200);

    // The source fills the window of the unaligned ACK and stops at its edge.
    edge_psn = block_base(CONSUMER) + psn_t'(WINDOW_PSNS);
    env.wait_sent(0, edge_psn);
    env.wait_cycles(30_000);
    check(model.data_next[0] == edge_psn, $sformatf("source sent up to 0x%06x, the window ends at 0x%06x",
                                                    model.data_next[0], edge_psn));
    env.reg_expect(0, group_reg(0, G_STATUS_A), 32'hFF_FFFF, 32'(CONSUMER), "cumulative ACK held by the consumer");
    env.reg_expect(0, group_reg(0, G_STATUS_B), 32'hFF_FFFF, 32'(edge_psn), "next PSN at the window edge");
    env.reg_expect(1, group_reg(0, G_STATUS_C), 32'hFF_FFFF, 32'(CONSUMER), "receiver ACK");
    env.reg_expect(1, group_reg(0, G_STATUS_B), 32'hFF_FFFF, 32'(edge_psn - 1'b1), "highest PSN seen");
    env.stat_expect(1, ST_RING_FULL, 0);

    // Released, the group runs to its end across the wrap.
    env.consumer_hold[1][0] = 1'b0;
    env.wait_done(0, 64'd1_500_000);
    model.final_check(0, 0);
    env.expect_clean(1);
    env.finish();
  end

endmodule
