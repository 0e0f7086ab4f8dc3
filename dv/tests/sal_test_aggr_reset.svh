// An aggregator is reset under traffic while one of its leaves misses a PSN, and rejoins
// ahead of that PSN. It must report its leaf's ACK, not only its own progress.
localparam int unsigned AGGR_RESET_LENGTH = 256;
localparam int unsigned AGGR_RESET_SEGMENTS = 900;
localparam int unsigned AGGR_RESET_NODE = 2;
localparam int unsigned AGGR_RESET_LEAF = 4;
localparam int unsigned AGGR_RESET_INTERVAL_US = 30;

bit aggr_reset_watch;

// The source never holds an ACK past the PSN the leaf misses before the leaf has it.
task automatic aggr_reset_monitor(input psn_t missing);
  while (aggr_reset_watch) begin
    @(posedge clk);
    if (model.off(0, model.cum_ack[0]) > model.off(0, missing) &&
        !model.record_status.exists(model.key_node(AGGR_RESET_LEAF, 0, missing))) begin
      fail($sformatf("the source took ACK 0x%06x while leaf %0d still misses 0x%06x", model.cum_ack[0],
                     AGGR_RESET_LEAF, missing));
      aggr_reset_watch = 1'b0;
    end
  end
endtask

// Group configuration of a node after its reset, in join mode
task automatic aggr_reset_rejoin(input int node);
  node_globals(node);
  reg_write(node, REG_ACK_INTERVAL, 32'(AGGR_RESET_INTERVAL_US));
  enable_shadow[node] = '0;
  join_shadow[node] = '0;
  receiver_group(node, 0, model.data_next[0], 1'b1);
endtask

task automatic test_aggr_reset();
  psn_t first;
  psn_t missing;
  sal_tb_rule quiet;

  setup(6, 64'd3_000_000, 64'd3202);
  start();
  network.log_on = 1'b1;

  // root 1, nodes 2 and 3 at level 2, leaves 4 and 5 under 2 and leaf 6 under 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 2;
  parent_of[5] = 2;
  parent_of[6] = 3;
  for (int n = 1; n < int'(nodes); n++) reg_write(n, REG_ACK_INTERVAL, 32'(AGGR_RESET_INTERVAL_US));
  first = psn_t'(random.next32());
  missing = psn_add(first, 100);
  open_group(0, first, AGGR_RESET_LENGTH, 1);

  // The leaf misses one PSN and its NACKs are lost until its parent is back.
  void'(network.add_rule(sal_tb_rule::DROP, 0, AGGR_RESET_LEAF, OPC_DATA, 0, longint'(missing), 1, 1));
  quiet = network.add_rule(sal_tb_rule::DROP, AGGR_RESET_LEAF, -1, OPC_NACK, 0, -1, 1, 0);
  aggr_reset_watch = 1'b1;
  fork
    aggr_reset_monitor(missing);
  join_none
  stream(0, AGGR_RESET_SEGMENTS);

  // RESET OF THE AGGREGATOR
  wait_sent(0, missing + 24'd40);
  network.member[0][AGGR_RESET_NODE] = 1'b0;
  network.flush(AGGR_RESET_NODE);
  reset_node(AGGR_RESET_NODE, 20);
  model.receiver_disable(AGGR_RESET_NODE, 0);
  $display("aggr_reset: node %0d reset with the source at 0x%06x, leaf %0d misses 0x%06x", AGGR_RESET_NODE,
           model.data_next[0], AGGR_RESET_LEAF, missing);
  aggr_reset_rejoin(AGGR_RESET_NODE);

  // The node's restart gate waits for both leaves, so its first ACK upstream is the
  // leaf's, behind its own base.
  wait_cycles(3 * AGGR_RESET_INTERVAL_US * CYCLES_PER_US);
  reg_expect(AGGR_RESET_NODE, group_reg(0, G_STATUS_C), 32'hFF_FFFF, 32'(missing),
             "the rejoined node's last reported ACK");
  network.retire(quiet);

  wait_done(0, 64'd2_500_000);
  aggr_reset_watch = 1'b0;
  model.final_check(0, 0);
  check(model.record_status.exists(model.key_node(AGGR_RESET_LEAF, 0, missing)) &&
        model.record_status[model.key_node(AGGR_RESET_LEAF, 0, missing)] == 8'd1,
        $sformatf("leaf %0d did not complete 0x%06x by REPAIR", AGGR_RESET_LEAF, missing));
  for (int n = 1; n < int'(nodes); n++) begin
    stat_expect(n, ST_LOST, 0);
    stat_expect(n, ST_CHILD_DROP, 0);
  end
  stat_expect(0, ST_RELEASED_ERROR, 0);
  finish();
endtask
