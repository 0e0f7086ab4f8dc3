// Group disable and re-enable with reads in flight, and a group stopped by an AXI error.
localparam int unsigned DISABLE_GROUPS = 4;
localparam int unsigned DISABLE_LENGTH = 2048;

// Closes the group at both ends and opens it again from a new PSN with new ring contents
task automatic disable_restart(input int unsigned group, input int unsigned segments);
  psn_t first;
  bit held;
  close_source_group(group);

  // The old run's frames leave the network before the receiver opens the new one
  do begin
    @(posedge clk);
    held = 1'b0;
    foreach (network.queue[1][i]) if (network.queue[1][i].group() == group) held = 1'b1;
  end while (held);
  wait_cycles(2 * FRAME_BYTES_MAX / 16);
  close_receiver_group(1, group);
  first = psn_t'(random.next32());
  $display("disable: group %0d restarts at PSN 0x%06x", group, first);
  plan_tree();
  receiver_group(1, group, first, 1'b0);
  source_group(group, first, DISABLE_LENGTH, group + 1);
  stream(group, segments);
endtask

task automatic test_disable();
  logic [31:0] value;
  psn_t victim;
  addr_t slot;
  int unsigned index;
  int unsigned polls;

  setup(1, 64'd4_000_000, 64'd505);
  start();
  memory[0].set_backpressure(80, 50, 700);
  memory[1].set_backpressure(85, 10, 300);
  for (int g = 0; g < DISABLE_GROUPS; g++) open_group(g, psn_t'(random.next32()), DISABLE_LENGTH, g + 1);
  for (int g = 0; g < DISABLE_GROUPS; g++) stream(g, 150);

  // DISABLE WITH READS IN FLIGHT
  wait_sent(1, psn_add(model.start[1], 40));
  while (memory[0].reads.size() < 2) @(posedge clk);
  disable_restart(1, 80);

  // AXI ERROR ON A READ
  wait_sent(2, psn_add(model.start[2], 30));
  // a PSN written to the ring but some way ahead of the fetches
  victim = psn_add(model.data_next[2], 12);
  check(model.off(2, victim) < model.off(2, model.producer[2]), "victim PSN not in the ring yet");
  index = 32'(victim) % (32'd1 << source_ring_log2[2]);
  slot = ring_base(2) + addr_t'(index) * 48'd4096;
  memory[0].add_error(slot, slot + 48'd4096, 1'b0, 1);
  $display("disable: read error armed on group 2 PSN 0x%06x", victim);
  polls = 0;
  do begin
    wait_cycles(200);
    reg_read(0, REG_GROUP_ERROR, value);
    polls++;
  end while (!value[2] && polls < 2000);
  check(memory[0].reads_failed == 1, $sformatf("%0d reads answered with an error", memory[0].reads_failed));
  check(value == 32'h4, $sformatf("GROUP_ERROR reads 0x%08x after the read error", value));
  stat_expect(0, ST_AXI_ERROR, 1);
  reg_expect(0, REG_IRQ_STATUS, 32'h2, 32'h2, "error interrupt");
  check(host_irq[0] == 1'b1, "sal_host_irq low with the error cause enabled");
  reg_write(0, REG_IRQ_STATUS, 32'h2);
  reg_expect(0, REG_IRQ_STATUS, 32'h2, 32'h0, "error interrupt cleared");
  disable_restart(2, 60);
  reg_expect(0, REG_GROUP_ERROR, '1, 32'h0, "GROUP_ERROR after the enable");

  for (int g = 0; g < DISABLE_GROUPS; g++) wait_done(g, 64'd3_000_000);
  for (int g = 0; g < DISABLE_GROUPS; g++) model.final_check(g, 0);
  finish();
endtask
