// Reset values and access rules, then a reset of each build alone in mid-traffic.
module sal_test_reset;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  localparam int unsigned LENGTH = 1024;

  sal_tb_env #(
    .RECEIVERS      (1),
    .NAME           ("reset"),
    .WATCHDOG_CYCLES(64'd3_000_000),
    .SEED           (64'd404)
  ) env ();

  // REGISTER MAP AFTER RESET
  task automatic reset_values(input int node);
    reg_info_t regs[$];
    global_regs(node == 0 ? BUILD_SOURCE : BUILD_RECEIVER, regs);
    foreach (regs[i]) env.reg_expect(node, regs[i].addr, '1, regs[i].reset_value, "reset value");
    for (int g = 0; g < GROUPS; g += 5) begin
      for (int offset = 0; offset < 16'h40; offset += 4) begin
        env.reg_expect(node, group_reg(g, 16'(offset)), '1, 16'(offset) == G_RING_LOG2 ? RING_LOG2_RESET : 32'h0,
                       "group reset value");
      end
    end

    // RING_LOG2 clamps to 9 to 24
    env.reg_write(node, group_reg(3, G_RING_LOG2), 32'd3);
    env.reg_expect(node, group_reg(3, G_RING_LOG2), 32'h1F, 32'd9, "RING_LOG2 clamped up");
    env.reg_write(node, group_reg(3, G_RING_LOG2), 32'd31);
    env.reg_expect(node, group_reg(3, G_RING_LOG2), 32'h1F, 32'd24, "RING_LOG2 clamped down");
    env.reg_write(node, group_reg(3, G_RING_LOG2), 32'd13);
    env.reg_expect(node, group_reg(3, G_RING_LOG2), 32'h1F, 32'd13, "RING_LOG2 in range");
    env.reg_write(node, group_reg(3, G_RING_LOG2), RING_LOG2_RESET);
    for (int s = 0; s < STATS; s++) env.reg_expect(node, STATS_BASE + 16'(4 * s), '1, 32'h0, "counter reset");
    if (node != 0) begin
      for (int c = 0; c < CHILDREN; c++) env.reg_expect(node, child_reg(7, c), '1, 32'h0, "child address reset");
    end

    // read-only registers and unmapped addresses answer pslverr and keep their value
    foreach (regs[i]) if (regs[i].read_only) env.reg_expect_error(node, 1'b1, regs[i].addr);
    for (int g = 0; g < GROUPS; g += 7) begin
      env.reg_expect_error(node, 1'b1, group_reg(g, G_STATUS_A));
      env.reg_expect_error(node, 1'b1, group_reg(g, G_STATUS_B));
      env.reg_expect_error(node, 1'b1, group_reg(g, G_STATUS_C));
    end
    env.reg_expect_error(node, 1'b1, stat_reg(ST_TX_DATA));
    env.reg_expect_error(node, 1'b0, 16'h060);
    env.reg_expect_error(node, 1'b1, 16'h0FC);
    env.reg_expect_error(node, 1'b0, STATS_BASE + 16'(4 * STATS));
    env.reg_expect_error(node, 1'b0, 16'hFFC);
    if (node == 0) env.reg_expect_error(node, 1'b0, child_reg(0, 0));
    foreach (regs[i]) env.reg_expect(node, regs[i].addr, '1, regs[i].reset_value, "value after refused write");

    // read back and byte strobes
    foreach (regs[i]) begin
      logic [31:0] data;
      bit error;
      if (regs[i].read_only || regs[i].mask == '0) continue;
      env.reg_write(node, regs[i].addr, 32'h5A5A_A5A5 & regs[i].mask);
      env.reg_expect(node, regs[i].addr, regs[i].mask, 32'h5A5A_A5A5, "read back");
      env.apb_access(node, 1'b1, regs[i].addr, 32'hFFFF_FFFF, 4'b0010, data, error);
      env.reg_expect(node, regs[i].addr, regs[i].mask, 32'h5A5A_FFA5, "byte strobe");
      env.reg_write(node, regs[i].addr, regs[i].reset_value);
    end
  endtask

  // Reconfigures a node after its reset, in the first cycles that initialisation allows
  task automatic rejoin_receiver(input int node, input psn_t near);
    sal_tb_frame probe;
    env.node_globals(node);
    env.receiver_group(node, 0, near, 1'b1);

    // A SYNC in the first frame slot after the configuration, behind an old REPAIR that
    // must not set the base
    probe = env.source_frame(0, OPC_SYNC, model.data_next[0], '0, 0);
    network.inject_front(node, probe);
    probe = env.source_frame(0, OPC_REPAIR, model.data_next[0] - psn_t'(50), '0, 0);
    network.inject_front(node, probe);
  endtask

  byte unsigned empty[$];

  initial begin
    psn_t start;
    env.start();
    // start() wrote the node addresses, so the map is checked after a second reset.
    for (int n = 0; n < 2; n++) begin
      env.reset_node(n, 3);
      reset_values(n);
    end
    env.node_globals(0);
    env.node_globals(1);

    // RECEIVER RESET IN MID-TRAFFIC
    start = psn_t'(env.random.next32());
    env.receiver_ring_log2 = 11;
    env.open_group(0, start, LENGTH, 1);
    env.stream(0, 600);
    env.wait_prefix(1, 0, psn_add(start, 150));
    env.wait_cycles(env.random.range(0, 300));
    $display("reset: receiver reset at PSN 0x%06x", model.data_next[0]);
    model.receiver_disable(1, 0);
    network.member[0][1] = 1'b0;
    env.reset_node(1, 20);
    // a frame in the first cycle after initialisation, for a group not yet enabled
    network.inject_front(1, env.source_frame(0, OPC_SYNC, model.data_next[0], '0, 0));
    network.member[0][1] = 1'b1;
    rejoin_receiver(1, model.data_next[0]);
    env.wait_done(0, 64'd2_000_000);
    model.final_check(0, 0);

    // SOURCE RESET IN MID-TRAFFIC
    // Software restarts the group from the released PSN of its release record.
    env.stream(0, 600);
    env.wait_sent(0, psn_add(start, 900));
    env.wait_cycles(env.random.range(0, 300));
    $display("reset: source reset at PSN 0x%06x, released 0x%06x", model.data_next[0], model.released[0]);
    model.source_disable(0, cycle);
    env.reset_node(0, 20);
    network.inject_front(0, sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT,
                                                8'd64, OPC_ACK, 0, 0, 0, 1, model.released[0], '0, empty));
    env.node_globals(0);
    begin
      psn_t restart;
      psn_t goal;
      logic [31:0] contents;
      restart = model.released[0];
      goal = env.target[0];
      contents = env.salt_epoch[0];
      env.source_group(0, restart, LENGTH, 1);
      // the ring keeps its contents across the reset
      env.salt_epoch[0] = contents;
      env.target[0] = goal;
    end
    env.wait_done(0, 64'd3_000_000);
    model.final_check(0, 0);
    env.finish();
  end

endmodule
