// The only receiver, the root, is held in reset for longer than the window. It
// rejoins in join mode from the source's SYNC while the source's window is closed.
localparam int unsigned ROOT_REJOIN_LENGTH = 256;
localparam int unsigned ROOT_REJOIN_SEGMENTS = 900;
localparam int unsigned ROOT_REJOIN_RESET_CYCLES = 500 * 96;  // the window fills in about 150 us

task automatic test_root_rejoin();
  psn_t first;
  psn_t window_end;
  psn_t joined;
  longint unsigned released_cycle;
  int unsigned probes;

  setup(1, 64'd1_000_000, 64'd1104);
  start();
  first = psn_t'(random.next32());
  open_group(0, first, ROOT_REJOIN_LENGTH, 1);
  stream(0, ROOT_REJOIN_SEGMENTS);
  wait_prefix(1, 0, psn_add(first, 100));

  // RESET
  // The node's records stop with its reset, so the model lets it go a cycle later.
  $display("root_rejoin: root reset at next PSN 0x%06x", model.data_next[0]);
  fork
    reset_node(1, ROOT_REJOIN_RESET_CYCLES);
  join_none
  wait_cycles(2);
  model.receiver_disable(1, 0);
  network.member[0][1] = 1'b0;
  wait_cycles(ROOT_REJOIN_RESET_CYCLES / 2);
  window_end = block_base(model.cum_ack[0]) + psn_t'(WINDOW_PSNS);
  check(model.data_next[0] == window_end, $sformatf("source sent up to 0x%06x with its window ending at 0x%06x",
                                                    model.data_next[0], window_end));
  wait fork;
  released_cycle = cycle;

  // REJOIN
  node_globals(1);
  receiver_group(1, 0, model.data_next[0], 1'b1);
  while (!model.based[1][0]) begin
    wait_cycles(16);
    if (cycle - released_cycle > 64'd200_000) begin
      fail("the root never took a base after its reset");
      finish();
    end
  end
  joined = model.base[1][0];
  probes = model.syncs_between(0, released_cycle, cycle);
  $display("root_rejoin: root joined at 0x%06x after %0d probes", joined, probes);
  check(joined == window_end, $sformatf("root joined at 0x%06x, the source's next PSN was 0x%06x", joined,
                                        window_end));
  check(model.received[1][OPC_SYNC] >= 1, "the root joined without a SYNC");
  wait_done(0, 64'd500_000);
  model.final_check(0, 0);
  check(model.off(0, model.data_next[0]) == ROOT_REJOIN_SEGMENTS, "source stopped short");
  stat_expect(1, ST_LOST, 0);
  finish();
endtask
