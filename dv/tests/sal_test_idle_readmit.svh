// Idle activity of both builds with 16 groups open, after a leaf was dropped from
// the minimum and admitted again. Needs the tasks of the idle test.
localparam int unsigned IDLE_READMIT_LEAF = 2;
localparam int unsigned IDLE_READMIT_TAIL_US = 50;   // TAIL_INTERVAL at its default

// Waits until the root's last ACK to the source carries no PARTIAL in any group
task automatic idle_readmit_wait_whole(input longint unsigned limit);
  longint unsigned began;
  bit partial;
  began = cycle;
  do begin
    wait_cycles(CYCLES_PER_US * 10);
    partial = 1'b0;
    for (int g = 0; g < GROUPS; g++) partial |= network.partial_at_source[g];
    if (cycle - began > limit) begin
      fail($sformatf("idle readmit: the root still reports PARTIAL %0d us after the leaf spoke again",
                     (cycle - began) / 64'(CYCLES_PER_US)));
      return;
    end
  end while (partial);
endtask

task automatic test_idle_readmit();
  psn_t first[GROUPS];
  sal_tb_rule silence;
  int unsigned drops;
  int unsigned readmits;
  int unsigned longest;

  setup(2, 64'd2_000_000, 64'd7171);
  start();
  parent_of[1] = 0;
  parent_of[IDLE_READMIT_LEAF] = 1;
  for (int g = 0; g < GROUPS; g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], IDLE_LENGTH, 1);
  end
  for (int g = 0; g < GROUPS; g++) stream(g, 4);
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd200_000);

  // SILENT LEAF
  // Nothing the leaf sends arrives, so with PSNs outstanding the root drops it
  // after MISSED_LIMIT ACK intervals and reports PARTIAL from then on.
  silence = network.add_rule(sal_tb_rule::DROP, IDLE_READMIT_LEAF, -1, -1, -1, -1, 1, 0);
  for (int g = 0; g < GROUPS; g++) model.live[IDLE_READMIT_LEAF][g] = 1'b0;
  network.tracking = 1'b1;
  for (int g = 0; g < GROUPS; g++) stream(g, IDLE_SEGMENTS);
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd400_000);
  stat_read(1, ST_CHILD_DROP, drops);
  check(drops == GROUPS, $sformatf("idle readmit: the root dropped the silent leaf %0d times, expected once per group", drops));

  // The leaf speaks again. It is admitted at the next probe, and the source
  // stops probing once an ACK without PARTIAL reaches it.
  silence.active = 1'b0;
  for (int g = 0; g < GROUPS; g++) model.live[IDLE_READMIT_LEAF][g] = 1'b1;
  idle_readmit_wait_whole(64'd1_200_000);
  stat_read(1, ST_CHILD_READMIT, readmits);
  check(readmits == GROUPS, $sformatf("idle readmit: the leaf was admitted again %0d times, expected once per group",
                                      readmits));
  for (int g = 0; g < GROUPS; g++) begin
    longint unsigned gap;
    longint unsigned previous_gap;
    previous_gap = 0;
    longest = 0;
    for (int i = 1; i < network.sync_cycle[g].size(); i++) begin
      gap = network.sync_cycle[g][i] - network.sync_cycle[g][i-1];
      if (gap / 64'(CYCLES_PER_US) > 64'(longest)) longest = 32'(gap / 64'(CYCLES_PER_US));
      check(gap + 64'(2 * CYCLES_PER_US) >= previous_gap,
            $sformatf("idle readmit: group %0d probe interval shrank from %0d to %0d us while unacknowledged", g,
                      previous_gap / 64'(CYCLES_PER_US), gap / 64'(CYCLES_PER_US)));
      previous_gap = gap;
    end
    $display("idle readmit: group %0d sent %0d tail probes, longest interval %0d us", g, network.sync_cycle[g].size(),
             longest);
    check(longest > 8 * IDLE_READMIT_TAIL_US + 2,
          $sformatf("idle readmit: group %0d probe interval never passed 8 x TAIL_INTERVAL while only PARTIAL held", g));
    check(longest <= 256 * IDLE_READMIT_TAIL_US + 2,
          $sformatf("idle readmit: group %0d probe interval of %0d us passes 256 x TAIL_INTERVAL", g, longest));
  end
  wait_cycles(IDLE_SETTLE_US * CYCLES_PER_US);
  idle_measure("after readmission");
  finish();
endtask
