// The message model's counterexample: a leaf misses only the PSN at an aligned
// reported minimum r while the source fills the window to r + 511, so its ACK
// jumps to r + 512 when the repair arrives.
localparam int unsigned WINDOW_AHEAD_LENGTH = 256;
localparam int unsigned WINDOW_AHEAD_LEAF = 2;

task automatic test_window_ahead();
  psn_t first;
  psn_t held;
  psn_t window_end;
  longint unsigned delivered;
  sal_tb_rule lost_data;
  sal_tb_rule lost_repair;
  sal_tb_rule ahead;
  sal_tb_rule quiet;
  int unsigned ignored;

  setup(2, 64'd600_000, 64'd1110);
  start();
  parent_of[1] = 0;
  parent_of[WINDOW_AHEAD_LEAF] = 1;

  // Aligned start, so the held PSN is an aligned reported minimum
  first = block_base(psn_t'(random.next32()));
  held = psn_add(first, 2 * BLOCK_PSNS);
  window_end = held + psn_t'(WINDOW_PSNS);
  lost_data = network.add_rule(sal_tb_rule::DROP, 0, WINDOW_AHEAD_LEAF, OPC_DATA, 0, longint'(held), 1, 1);
  lost_repair = network.add_rule(sal_tb_rule::DROP, 0, WINDOW_AHEAD_LEAF, OPC_REPAIR, 0, longint'(held), 1, 0);
  open_group(0, first, WINDOW_AHEAD_LENGTH, 1);
  stream(0, 2 * WINDOW_PSNS + 200);

  // The cumulative ACK stops at r and the source stops at the window's end.
  wait_sent(0, window_end);
  wait_prefix(1, 0, window_end);
  wait_cycles(100 * CYCLES_PER_US);
  check(lost_data.applied == 1 && lost_repair.applied >= 1, "the leaf did not miss the held PSN and its repair");
  check(model.cum_ack[0] == held, $sformatf("cumulative ACK 0x%06x, expected the held PSN 0x%06x", model.cum_ack[0],
                                            held));
  check(model.data_next[0] == window_end, $sformatf("source sent up to 0x%06x, the window ends at 0x%06x",
                                                    model.data_next[0], window_end));

  // The repair gets through. The leaf's ACKs are held back until its base has
  // caught up, so its first ACK after the repair is exactly one window ahead. A
  // zero delay counts the leaf's ACKs of that value.
  stat_read(1, ST_ACK_IGNORED, ignored);
  quiet = network.add_rule(sal_tb_rule::DROP, WINDOW_AHEAD_LEAF, 1, OPC_ACK, 0, -1, 1, 0);
  ahead = network.add_rule(sal_tb_rule::DELAY, WINDOW_AHEAD_LEAF, 1, OPC_ACK, 0, longint'(window_end), 1, 0);
  ahead.delay = 0;
  network.retire(lost_repair);
  wait_prefix(WINDOW_AHEAD_LEAF, 0, window_end);
  network.retire(quiet);
  check(model.cum_ack[0] == held, "the cumulative ACK moved while the leaf's ACKs were held back");
  delivered = cycle;
  while (model.cum_ack[0] == held) begin
    wait_cycles(16);
    if (cycle - delivered > 64'd200_000) begin
      fail("the cumulative ACK never left the held PSN after the repair");
      break;
    end
  end
  $display("window_ahead: cumulative ACK moved from 0x%06x to 0x%06x, the leaf sent %0d ACKs of 0x%06x", held,
           model.cum_ack[0], ahead.seen, window_end);
  check(model.cum_ack[0] == window_end, $sformatf("cumulative ACK moved to 0x%06x, expected 0x%06x",
                                                  model.cum_ack[0], window_end));
  check(ahead.seen >= 1, "the leaf never reported one window ahead of the held PSN");
  stat_expect(1, ST_ACK_IGNORED, ignored);
  wait_done(0, 64'd800_000);
  model.final_check(0, 0);
  finish();
endtask
