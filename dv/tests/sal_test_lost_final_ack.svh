// The root's final ACK to the source is lost, once at the end of a burst and once
// when it would have reopened a closed window with more data queued.
localparam int unsigned LOST_FINAL_ACK_LENGTH = 256;
localparam int unsigned LOST_FINAL_ACK_BURST = 100;

// AT THE END OF A BURST
task automatic lost_final_ack_burst(input psn_t first);
  psn_t final_psn;
  longint unsigned last_data;
  sal_tb_rule lost;
  int unsigned probes;

  final_psn = psn_add(first, LOST_FINAL_ACK_BURST);
  lost = network.add_rule(sal_tb_rule::DROP, 1, 0, OPC_ACK, 0, longint'(final_psn), 1, 1);
  stream(0, LOST_FINAL_ACK_BURST);
  wait_sent(0, final_psn);
  last_data = cycle;
  wait_done(0, 64'd300_000);
  model.final_check(0, 0);

  probes = model.syncs_between(0, last_data, cycle);
  $display("lost_final_ack: burst released %0d cycles after its last DATA, %0d probes, %0d ACKs of 0x%06x",
           cycle - last_data, probes, lost.seen, final_psn);
  check(lost.applied == 1, "the root never sent the final ACK, so none was lost");
  check(probes >= 1, "the burst was released without a tail probe");
  check(lost.seen >= 2, "the root did not repeat its final ACK after the probe");
endtask

// WITH THE WINDOW CLOSED
// Every ACK is lost while the source fills its window, so the last one would
// have reopened it. Only the probe's repeated ACK can.
task automatic lost_final_ack_window(input psn_t first);
  psn_t window_end;
  longint unsigned healed;
  sal_tb_rule lost;
  int unsigned probes;

  lost = network.add_rule(sal_tb_rule::DROP, 1, 0, OPC_ACK, 0, -1, 1, 0);
  window_end = block_base(model.cum_ack[0]) + psn_t'(WINDOW_PSNS);
  stream(0, 2 * WINDOW_PSNS);
  wait_sent(0, window_end);
  wait_prefix(1, 0, window_end);
  wait_cycles(20 * CYCLES_PER_US);
  check(model.data_next[0] == window_end, $sformatf("source sent up to 0x%06x with its window ending at 0x%06x",
                                                    model.data_next[0], window_end));
  check(model.producer[0] != window_end, "nothing more was queued behind the closed window");

  network.retire(lost);
  healed = cycle;
  while (model.off(0, model.cum_ack[0]) < model.off(0, window_end)) begin
    wait_cycles(64);
    if (cycle - healed > 64'd200_000) begin
      fail("the closed window never reopened after the link healed");
      return;
    end
  end
  probes = model.syncs_between(0, healed, cycle);
  $display("lost_final_ack: window reopened %0d cycles after the link healed, %0d probes", cycle - healed, probes);
  check(probes >= 1, "the window reopened without a tail probe");
  wait_done(0, 64'd500_000);
  model.final_check(0, 0);
  check(model.off(0, model.data_next[0]) == LOST_FINAL_ACK_BURST + 2 * WINDOW_PSNS, "source stopped short");
endtask

task automatic test_lost_final_ack();
  psn_t first;
  int unsigned value;

  setup(1, 64'd2_000_000, 64'd1101);
  start();
  // A source ring of twice the window keeps data queued behind the closed window.
  source_ring_log2[0] = 10;
  first = psn_t'(random.next32());
  open_group(0, first, LOST_FINAL_ACK_LENGTH, 1);
  lost_final_ack_burst(first);
  lost_final_ack_window(first);
  stat_read(0, ST_TAIL_PROBE, value);
  check(value == model.syncs_between(0, 0, cycle), $sformatf("TAIL_PROBE is %0d, %0d SYNC frames were sent", value,
                                                             model.syncs_between(0, 0, cycle)));
  stat_expect(0, ST_ACK_ERROR, 0);
  finish();
endtask
