// A leaf of a three-level tree falls silent in mid-stream. Its parent drops it from the
// minimum and the group streams on past the window the leaf held.
localparam int unsigned SILENT_CHILD_LENGTH = 256;
localparam int unsigned SILENT_CHILD_SEGMENTS = 1500;
localparam int unsigned SILENT_CHILD_LEAF = 6;
localparam int unsigned SILENT_CHILD_PARENT = 3;
localparam int unsigned SILENT_CHILD_INTERVAL_US = 30;
localparam int unsigned SILENT_CHILD_MISSED = 2;

task automatic test_silent_child();
  psn_t first;
  psn_t held;
  longint unsigned silent_from;
  longint unsigned dropped_at;
  longint unsigned passed_at;
  longint unsigned limit;
  int unsigned span;
  sal_tb_rule silence;

  setup(6, 64'd3_000_000, 64'd1404);
  start();

  // root 1, nodes 2 and 3 at level 2, leaf 4 under 2, leaves 5 and 6 under 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 2;
  parent_of[5] = 3;
  parent_of[6] = 3;
  for (int n = 1; n < int'(nodes); n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'(SILENT_CHILD_INTERVAL_US));
    reg_write(n, REG_MISSED_LIMIT, 32'(SILENT_CHILD_MISSED));
    // sal_host_irq then shows the child-drop cause alone
    reg_write(n, REG_IRQ_ENABLE, 32'h4);
  end
  first = psn_t'(random.next32());
  open_group(0, first, SILENT_CHILD_LENGTH, 1);
  stream(0, SILENT_CHILD_SEGMENTS);

  // SILENCE
  // The leaf keeps receiving and placing, but nothing it sends arrives.
  wait_prefix(SILENT_CHILD_LEAF, 0, psn_add(first, 300));
  silence = network.add_rule(sal_tb_rule::DROP, SILENT_CHILD_LEAF, -1, -1, -1, -1, 1, 0);
  model.live[SILENT_CHILD_LEAF][0] = 1'b0;
  silent_from = cycle;
  held = model.prefix[SILENT_CHILD_LEAF][0];
  $display("silent_child: leaf %0d silent from cycle %0d, its data complete up to 0x%06x", SILENT_CHILD_LEAF,
           silent_from, held);

  // A miss counts at every ACK interval, so the drop comes within MISSED_LIMIT + 1 of them.
  span = (SILENT_CHILD_MISSED + 1) * SILENT_CHILD_INTERVAL_US * CYCLES_PER_US;
  limit = silent_from + 64'(span) + 64'd2000;
  while (!host_irq[SILENT_CHILD_PARENT] && cycle < limit) @(posedge clk);
  dropped_at = cycle;
  check(host_irq[SILENT_CHILD_PARENT] == 1'b1,
        $sformatf("node %0d raised no interrupt within %0d ACK intervals of the silence", SILENT_CHILD_PARENT,
                  SILENT_CHILD_MISSED + 1));
  reg_expect(SILENT_CHILD_PARENT, REG_IRQ_STATUS, 32'h4, 32'h4, "child-drop interrupt");
  stat_expect(SILENT_CHILD_PARENT, ST_CHILD_DROP, 1);

  // The group runs a window and more past anything the silent leaf could hold.
  wait_sent(0, held + psn_t'(2 * WINDOW_PSNS));
  passed_at = cycle;
  $display("silent_child: dropped after %0d us, the source passed 0x%06x %0d us after the silence",
           (dropped_at - silent_from) / 64'(CYCLES_PER_US), held + psn_t'(2 * WINDOW_PSNS),
           (passed_at - silent_from) / 64'(CYCLES_PER_US));
  wait_done(0, 64'd2_500_000);
  model.final_check(0, 0);

  // The silent leaf placed everything it was sent, since it kept consuming.
  check(model.prefix[SILENT_CHILD_LEAF][0] == model.data_next[0],
        $sformatf("the silent leaf completed up to 0x%06x of 0x%06x", model.prefix[SILENT_CHILD_LEAF][0],
                  model.data_next[0]));
  stat_expect(SILENT_CHILD_LEAF, ST_LOST, 0);
  stat_expect(SILENT_CHILD_LEAF, ST_RING_FULL, 0);

  // Only the silent leaf's parent dropped a child.
  for (int n = 1; n < int'(nodes); n++) begin
    if (n != SILENT_CHILD_PARENT) stat_expect(n, ST_CHILD_DROP, 0);
    stat_expect(n, ST_CHILD_READMIT, 0);
    stat_expect(n, ST_LOST, 0);
    if (n != SILENT_CHILD_PARENT) begin
      reg_expect(n, REG_IRQ_STATUS, 32'h4, 32'h0, "no child-drop interrupt");
      check(host_irq[n] == 1'b0, $sformatf("node %0d raises its interrupt", n));
    end
  end
  finish();
endtask
