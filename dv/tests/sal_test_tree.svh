// A two-level tree of seven receivers: a loss upstream of every node, losses at
// single nodes, and a silent leaf that is dropped from the minimum.
localparam int unsigned TREE_LENGTH = 512;
localparam int unsigned TREE_SEGMENTS = 200;
localparam int unsigned TREE_SILENT = 7;

task automatic test_tree();
  psn_t first;
  psn_t upstream;
  int unsigned value;

  setup(7, 64'd3_000_000, 64'd909);
  start();

  // root 1 at level 1, nodes 2 and 3 at level 2, leaves 4 to 7 at level 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 2;
  parent_of[5] = 2;
  parent_of[6] = 3;
  parent_of[7] = 3;

  // Short ACK intervals, so that the silent leaf is dropped within the run
  for (int n = 1; n < 8; n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'd40);
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end

  first = psn_t'(random.next32());
  open_group(0, first, TREE_LENGTH, 1);

  // LOSSES
  upstream = first + 24'd40;
  void'(network.add_rule(sal_tb_rule::DROP, 0, -1, OPC_DATA, 0, longint'(upstream), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, 5, OPC_DATA, 0, longint'(psn_add(first, 90)), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, 2, OPC_DATA, 0, longint'(psn_add(first, 120)), 1, 1));

  // The silent leaf still receives, but nothing it sends arrives.
  void'(network.add_rule(sal_tb_rule::DROP, TREE_SILENT, -1, -1, -1, -1, 1, 0));
  model.live[TREE_SILENT][0] = 1'b0;

  stream(0, TREE_SEGMENTS);
  wait_done(0, 64'd2_500_000);
  model.final_check(0, 0);
  for (int n = 1; n < 8; n++) begin
    if (n == TREE_SILENT) continue;
    check(model.records_repair[n] == (n == 5 || n == 2 ? 2 : 1),
          $sformatf("node %0d completed %0d PSNs by REPAIR", n, model.records_repair[n]));
  end
  stat_read(0, ST_RX_NACK, value);
  $display("tree: the source took %0d NACKs and sent %0d repairs", value, model.sent[0][OPC_REPAIR]);
  check(model.sent[0][OPC_REPAIR] == 3, $sformatf("%0d repairs for three lost PSNs", model.sent[0][OPC_REPAIR]));
  stat_expect(3, ST_CHILD_DROP, 1);
  reg_expect(3, REG_IRQ_STATUS, 32'h4, 32'h4, "child-drop interrupt");
  finish();
endtask
