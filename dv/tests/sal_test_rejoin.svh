// A leaf is reset in mid-stream and rejoins in join mode at the current PSN. The first
// frame it gets after the enable is an old REPAIR, which must not set its base.
localparam int unsigned REJOIN_LENGTH = 128;
localparam int unsigned REJOIN_SEGMENTS = 1500;
localparam int unsigned REJOIN_LEAF = 4;
localparam int unsigned REJOIN_PARENT = 2;
localparam int unsigned REJOIN_INTERVAL_US = 30;
localparam int unsigned REJOIN_MISSED = 2;
localparam int unsigned REJOIN_REPAIR_BACK = 300;  // PSNs behind the current one

task automatic rejoin_timing(input int node);
  reg_write(node, REG_ACK_INTERVAL, 32'(REJOIN_INTERVAL_US));
  reg_write(node, REG_MISSED_LIMIT, 32'(REJOIN_MISSED));
endtask

// The group configuration of receiver_group, with the network port opened only after the
// enable and behind the REPAIR, so that no DATA can reach the leaf first
task automatic rejoin_enable(input int node, input psn_t near, input psn_t old);
  int up;
  up = parent_of[node];
  group_common(node, 0, receiver_ring_log2, near);
  reg_write(node, group_reg(0, G_PARENT_IP), node_ip(up));
  reg_write(node, group_reg(0, G_PARENT_MAC_LO), node_mac(up)[31:0]);
  reg_write(node, group_reg(0, G_PARENT_MAC_HI), 32'(node_mac(up)[47:32]));
  reg_write(node, group_reg(0, G_TREE), {8'h0, child_mask_of(node), 4'h0, 4'(level_of[node]), 5'h0,
                                         3'(child_of[node])});
  model.ring_log2[node][0] = receiver_ring_log2;
  model.receiver_enable(node, 0, near, 1'b1);
  join_shadow[node][0] = 1'b1;
  reg_write(node, REG_GROUP_JOIN, 32'(join_shadow[node]));
  enable_shadow[node][0] = 1'b1;
  reg_write(node, REG_GROUP_ENABLE, 32'(enable_shadow[node]));
  model.enable_cycle[node][0] = apb_done_cycle[node];
  network.inject_front(node, source_frame(0, OPC_REPAIR, old, '0, 0));
  network.member[0][node] = 1'b1;
endtask

task automatic test_rejoin();
  psn_t first;
  psn_t near;
  psn_t old;
  psn_t reset_at;
  longint unsigned limit;
  int unsigned span;

  setup(5, 64'd3_000_000, 64'd1505);
  start();

  // root 1, nodes 2 and 3 at level 2, leaf 4 under 2 and leaf 5 under 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 2;
  parent_of[5] = 3;
  for (int n = 1; n < int'(nodes); n++) rejoin_timing(n);
  reg_write(REJOIN_PARENT, REG_IRQ_ENABLE, 32'h4);
  first = psn_t'(random.next32());
  open_group(0, first, REJOIN_LENGTH, 1);
  stream(0, REJOIN_SEGMENTS);

  // RESET UNDER TRAFFIC
  wait_prefix(REJOIN_LEAF, 0, psn_add(first, 300));
  network.member[0][REJOIN_LEAF] = 1'b0;
  network.flush(REJOIN_LEAF);
  reset_at = model.data_next[0];
  reset_node(REJOIN_LEAF, 20);
  model.receiver_disable(REJOIN_LEAF, 0);
  $display("rejoin: leaf %0d reset near PSN 0x%06x", REJOIN_LEAF, reset_at);

  // The parent drops the silent leaf and the group streams on without it.
  span = (REJOIN_MISSED + 2) * REJOIN_INTERVAL_US * CYCLES_PER_US;
  limit = cycle + 64'(span);
  while (!host_irq[REJOIN_PARENT] && cycle < limit) @(posedge clk);
  check(host_irq[REJOIN_PARENT] == 1'b1, "the parent never dropped the reset leaf");
  wait_sent(0, reset_at + psn_t'(WINDOW_PSNS + 100));

  // REJOIN
  node_globals(REJOIN_LEAF);
  rejoin_timing(REJOIN_LEAF);
  near = model.data_next[0];
  old = near - psn_t'(REJOIN_REPAIR_BACK);
  $display("rejoin: leaf %0d rejoins near PSN 0x%06x behind a REPAIR of 0x%06x", REJOIN_LEAF, near, old);
  rejoin_enable(REJOIN_LEAF, near, old);
  wait_done(0, 64'd2_500_000);
  model.final_check(0, 0);

  // The base came from DATA after the enable, never from the REPAIR.
  check(model.based[REJOIN_LEAF][0] && model.off(0, model.base[REJOIN_LEAF][0]) > model.off(0, near - 1'b1),
        $sformatf("leaf based at 0x%06x, the source was at 0x%06x when it rejoined", model.base[REJOIN_LEAF][0],
                  near));
  $display("rejoin: leaf %0d took base 0x%06x", REJOIN_LEAF, model.base[REJOIN_LEAF][0]);
  stat_expect(REJOIN_LEAF, ST_DUPLICATE, 1);
  stat_expect(REJOIN_LEAF, ST_LOST, 0);
  stat_expect(REJOIN_LEAF, ST_TX_NACK, 0);
  stat_expect(REJOIN_LEAF, ST_OUT_OF_WINDOW, 0);
  stat_expect(REJOIN_LEAF, ST_RING_FULL, 0);
  stat_expect(REJOIN_PARENT, ST_CHILD_DROP, 1);
  stat_expect(REJOIN_PARENT, ST_CHILD_READMIT, 1);
  for (int n = 1; n < int'(nodes); n++) begin
    if (n != REJOIN_PARENT) stat_expect(n, ST_CHILD_DROP, 0);
    stat_expect(n, ST_LOST, 0);
  end
  finish();
endtask
