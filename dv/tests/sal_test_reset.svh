// Reset values and access rules, then a reset of each build alone in mid-traffic.
localparam int unsigned RESET_LENGTH = 1024;

// REGISTER MAP AFTER RESET
task automatic reset_values(input int node);
  reg_info_t regs[$];
  global_regs(node == 0 ? BUILD_SOURCE : BUILD_RECEIVER, regs);
  foreach (regs[i]) reg_expect(node, regs[i].addr, '1, regs[i].reset_value, "reset value");
  for (int g = 0; g < GROUPS; g += 5) begin
    for (int offset = 0; offset < 16'h40; offset += 4) begin
      reg_expect(node, group_reg(g, 16'(offset)), '1, 16'(offset) == G_RING_LOG2 ? RING_LOG2_RESET : 32'h0,
                     "group reset value");
    end
  end

  // RING_LOG2 clamps to 9 to 24
  reg_write(node, group_reg(3, G_RING_LOG2), 32'd3);
  reg_expect(node, group_reg(3, G_RING_LOG2), 32'h1F, 32'd9, "RING_LOG2 clamped up");
  reg_write(node, group_reg(3, G_RING_LOG2), 32'd31);
  reg_expect(node, group_reg(3, G_RING_LOG2), 32'h1F, 32'd24, "RING_LOG2 clamped down");
  reg_write(node, group_reg(3, G_RING_LOG2), 32'd13);
  reg_expect(node, group_reg(3, G_RING_LOG2), 32'h1F, 32'd13, "RING_LOG2 in range");
  reg_write(node, group_reg(3, G_RING_LOG2), RING_LOG2_RESET);
  for (int s = 0; s < STATS; s++) reg_expect(node, STATS_BASE + 16'(4 * s), '1, 32'h0, "counter reset");
  if (node != 0) begin
    for (int c = 0; c < CHILDREN; c++) reg_expect(node, child_reg(7, c), '1, 32'h0, "child address reset");
  end

  // read-only registers and unmapped addresses answer pslverr and keep their value
  foreach (regs[i]) if (regs[i].read_only) reg_expect_error(node, 1'b1, regs[i].addr);
  for (int g = 0; g < GROUPS; g += 7) begin
    reg_expect_error(node, 1'b1, group_reg(g, G_STATUS_A));
    reg_expect_error(node, 1'b1, group_reg(g, G_STATUS_B));
    reg_expect_error(node, 1'b1, group_reg(g, G_STATUS_C));
  end
  reg_expect_error(node, 1'b1, stat_reg(ST_TX_DATA));
  reg_expect_error(node, 1'b0, 16'h060);
  reg_expect_error(node, 1'b1, 16'h0FC);
  reg_expect_error(node, 1'b0, STATS_BASE + 16'(4 * STATS));
  reg_expect_error(node, 1'b0, 16'hFFC);
  if (node == 0) reg_expect_error(node, 1'b0, child_reg(0, 0));
  foreach (regs[i]) reg_expect(node, regs[i].addr, '1, regs[i].reset_value, "value after refused write");

  // read back and byte strobes
  foreach (regs[i]) begin
    logic [31:0] data;
    bit error;
    if (regs[i].read_only || regs[i].mask == '0) continue;
    reg_write(node, regs[i].addr, 32'h5A5A_A5A5 & regs[i].mask);
    reg_expect(node, regs[i].addr, regs[i].mask, 32'h5A5A_A5A5, "read back");
    apb_access(node, 1'b1, regs[i].addr, 32'hFFFF_FFFF, 4'b0010, data, error);
    reg_expect(node, regs[i].addr, regs[i].mask, 32'h5A5A_FFA5, "byte strobe");
    reg_write(node, regs[i].addr, regs[i].reset_value);
  end
endtask

// Reconfigures a node after its reset, in the first cycles that initialisation allows
task automatic reset_rejoin_receiver(input int node, input psn_t near);
  sal_tb_frame probe;
  node_globals(node);
  receiver_group(node, 0, near, 1'b1);

  // A SYNC in the first frame slot after the configuration, behind an old REPAIR that
  // must not set the base
  probe = source_frame(0, OPC_SYNC, model.data_next[0], '0, 0);
  network.inject_front(node, probe);
  probe = source_frame(0, OPC_REPAIR, model.data_next[0] - psn_t'(50), '0, 0);
  network.inject_front(node, probe);
endtask

task automatic test_reset();
  byte unsigned empty[$];
  psn_t first;
  setup(1, 64'd3_000_000, 64'd404);
  start();
  // start() wrote the node addresses, so the map is checked after a second reset.
  for (int n = 0; n < 2; n++) begin
    reset_node(n, 3);
    reset_values(n);
  end
  node_globals(0);
  node_globals(1);

  // RECEIVER RESET IN MID-TRAFFIC
  first = psn_t'(random.next32());
  receiver_ring_log2 = 11;
  open_group(0, first, RESET_LENGTH, 1);
  stream(0, 600);
  wait_prefix(1, 0, psn_add(first, 150));
  wait_cycles(random.range(0, 300));
  $display("reset: receiver reset at PSN 0x%06x", model.data_next[0]);
  model.receiver_disable(1, 0);
  network.member[0][1] = 1'b0;
  reset_node(1, 20);
  // a frame in the first cycle after initialisation, for a group not yet enabled
  network.inject_front(1, source_frame(0, OPC_SYNC, model.data_next[0], '0, 0));
  network.member[0][1] = 1'b1;
  reset_rejoin_receiver(1, model.data_next[0]);
  wait_done(0, 64'd2_000_000);
  model.final_check(0, 0);

  // SOURCE RESET IN MID-TRAFFIC
  // Software restarts the group from the released PSN of its release record.
  stream(0, 600);
  wait_sent(0, psn_add(first, 900));
  wait_cycles(random.range(0, 300));
  $display("reset: source reset at PSN 0x%06x, released 0x%06x", model.data_next[0], model.released[0]);
  model.source_disable(0, cycle);
  reset_node(0, 20);
  network.inject_front(0, sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT,
                                              8'd64, OPC_ACK, 0, 0, 0, 1, model.released[0], '0, empty));
  node_globals(0);
  begin
    psn_t restart;
    psn_t goal;
    logic [31:0] contents;
    restart = model.released[0];
    goal = target[0];
    contents = salt_epoch[0];
    source_group(0, restart, RESET_LENGTH, 1);
    // the ring keeps its contents across the reset
    salt_epoch[0] = contents;
    target[0] = goal;
  end
  wait_done(0, 64'd3_000_000);
  model.final_check(0, 0);
  finish();
endtask
