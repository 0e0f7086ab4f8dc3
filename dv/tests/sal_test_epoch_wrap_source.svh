localparam int unsigned SOURCE_WRAP_GROUP = 6;
localparam int unsigned SOURCE_WRAP_LENGTH = 1024;
localparam int unsigned SOURCE_WRAP_FIRST_RUN = 8;     // segments sent before the read is held
localparam int unsigned SOURCE_WRAP_RESTARTS = 256;    // disables and enables while the read waits
localparam int unsigned SOURCE_WRAP_DONE_WATCH = 1000; // cycles GROUP_DISABLE_DONE is watched after the first disable
localparam int unsigned SOURCE_WRAP_GAP = 100;         // cycles between a disable and the enable that follows
localparam int unsigned SOURCE_WRAP_DRAIN = 2000;      // cycles watched after the read returns
localparam int unsigned SOURCE_WRAP_NEW_RUN = 8;
localparam int unsigned SOURCE_WRAP_LAST_RUN = 40;

task automatic epoch_wrap_disable();
  enable_shadow[0][SOURCE_WRAP_GROUP] = 1'b0;
  reg_write(0, REG_GROUP_ENABLE, 32'(enable_shadow[0]));
  model.source_disable(SOURCE_WRAP_GROUP, apb_done_cycle[0]);
endtask

// DATA and REPAIR of the group that left from a cycle on: those that are not
// among the given PSNs of the run in force, with the first few of them, and
// the DATA that are
function automatic int unsigned epoch_wrap_foreign(input longint unsigned from, input psn_t run_first,
                                                   input int unsigned run_count, output int unsigned own,
                                                   output string seen);
  int unsigned count;
  count = 0;
  own = 0;
  seen = "";
  foreach (network.sent_log[i]) begin
    sal_tb_frame frame;
    frame = network.sent_log[i];
    if (frame.src_node != 0 || frame.group() != SOURCE_WRAP_GROUP || frame.ready_cycle < from) continue;
    if (frame.opcode() != OPC_DATA && frame.opcode() != OPC_REPAIR) continue;
    if (frame.opcode() == OPC_DATA && psn_offset(run_first, frame.psn()) < run_count &&
        frame.length() == model.seg_len[SOURCE_WRAP_GROUP]) begin
      own++;
      continue;
    end
    count++;
    if (count <= 4) seen = {seen, " ", frame.describe()};
  end
  return count;
endfunction

// Group 6 sends eight segments, and the host read of its ninth is held. While
// that job waits in the host DMA, the group is disabled and enabled at the
// source 256 times, so that a run count of up to eight bits comes back to the
// job's own. Each run starts from another START_PSN and has nothing to send.
// GROUP_DISABLE_DONE cannot set with the read in flight, so software does not
// wait for it here. The receiver is closed throughout, as its restart would
// need the source's GROUP_DISABLE_DONE. Once the read returns, nothing of the
// first run may leave, and the run in force sends its own segments. A last
// restart, made the usual way, checks the group end to end.
task automatic test_epoch_wrap_source();
  psn_t first;
  psn_t held;
  psn_t start_psn;
  logic [31:0] done;
  longint unsigned disabled_at;
  longint unsigned released_at;
  bit done_seen;
  string seen;
  int unsigned stale;
  int unsigned own;

  setup(1, 64'd600_000, 64'd6116);
  start();
  producer_on = 1'b0;
  network.log_on = 1'b1;

  // FIRST RUN
  first = psn_t'(random.next32());
  open_group(SOURCE_WRAP_GROUP, first, SOURCE_WRAP_LENGTH, 1);
  add_segments(SOURCE_WRAP_GROUP, SOURCE_WRAP_FIRST_RUN);
  wait_done(SOURCE_WRAP_GROUP, 64'd100_000);
  model.final_check(SOURCE_WRAP_GROUP, 0);

  // The next segment's read is held in host memory
  memory[0].read_hold_ids[SOURCE_WRAP_GROUP] = 1'b1;
  held = model.producer[SOURCE_WRAP_GROUP];
  add_segments(SOURCE_WRAP_GROUP, 1);
  while (memory[0].reads_of(SOURCE_WRAP_GROUP) == 0) @(posedge clk);
  wait_cycles(100);
  $display("epoch_wrap_source: cycle %0d, %0d reads of group %0d PSN 0x%06x held", cycle,
           memory[0].reads_of(SOURCE_WRAP_GROUP), SOURCE_WRAP_GROUP, held);

  // GROUP_DISABLE_DONE STAYS CLEAR WITH THE READ IN FLIGHT
  epoch_wrap_disable();
  disabled_at = apb_done_cycle[0];
  done_seen = 1'b0;
  while (cycle < disabled_at + 64'(SOURCE_WRAP_DONE_WATCH)) begin
    reg_read(0, REG_GROUP_DISABLE_DONE, done);
    if (done[SOURCE_WRAP_GROUP]) done_seen = 1'b1;
  end
  check(!done_seen, $sformatf("epoch_wrap_source: GROUP_DISABLE_DONE of group %0d sets with its read in flight",
                              SOURCE_WRAP_GROUP));
  close_receiver_group(1, SOURCE_WRAP_GROUP);

  // RESTARTS WHILE THE READ WAITS
  for (int k = 1; k <= int'(SOURCE_WRAP_RESTARTS); k++) begin
    if (k > 1) begin
      epoch_wrap_disable();
      reg_read(0, REG_GROUP_DISABLE_DONE, done);
      check(!done[SOURCE_WRAP_GROUP],
            $sformatf("epoch_wrap_source: GROUP_DISABLE_DONE of group %0d reads set with its read in flight",
                      SOURCE_WRAP_GROUP));
    end
    wait_cycles(SOURCE_WRAP_GAP);
    start_psn = first + psn_t'(24'h80_0000) + psn_t'(k * 256) + psn_t'(random.range(0, 63));
    source_group(SOURCE_WRAP_GROUP, start_psn, k % 2 == 0 ? SOURCE_WRAP_LENGTH : SOURCE_WRAP_LENGTH / 2, 1);
    wait_cycles(SOURCE_WRAP_GAP);
  end
  check(memory[0].reads_of(SOURCE_WRAP_GROUP) != 0,
        $sformatf("epoch_wrap_source: the held read of group %0d is no longer open after %0d restarts", SOURCE_WRAP_GROUP,
                  SOURCE_WRAP_RESTARTS));

  // THE READ RETURNS IN THE LATEST RUN
  memory[0].read_hold_ids[SOURCE_WRAP_GROUP] = 1'b0;
  released_at = cycle;
  $display("epoch_wrap_source: cycle %0d, read released after %0d restarts, the run in force starts at 0x%06x",
           cycle, SOURCE_WRAP_RESTARTS, start_psn);
  while (memory[0].reads_of(SOURCE_WRAP_GROUP) != 0) @(posedge clk);
  wait_cycles(SOURCE_WRAP_DRAIN);
  stale = epoch_wrap_foreign(disabled_at, start_psn, 0, own, seen);
  check(stale == 0, $sformatf("epoch_wrap_source: group %0d sent %0d segments with nothing queued in its run:%s",
                              SOURCE_WRAP_GROUP, stale, seen));

  // The run in force sends its own segments and nothing else
  add_segments(SOURCE_WRAP_GROUP, SOURCE_WRAP_NEW_RUN);
  wait_sent(SOURCE_WRAP_GROUP, start_psn + psn_t'(SOURCE_WRAP_NEW_RUN));
  wait_cycles(SOURCE_WRAP_DRAIN);
  stale = epoch_wrap_foreign(released_at, start_psn, SOURCE_WRAP_NEW_RUN, own, seen);
  check(own == SOURCE_WRAP_NEW_RUN, $sformatf("epoch_wrap_source: group %0d sent %0d DATA of its run, expected %0d",
                                             SOURCE_WRAP_GROUP, own, SOURCE_WRAP_NEW_RUN));
  check(stale == 0, $sformatf("epoch_wrap_source: group %0d sent %0d segments that are not of its run:%s",
                              SOURCE_WRAP_GROUP, stale, seen));

  // LAST RESTART, END TO END
  close_source_group(SOURCE_WRAP_GROUP);
  first = start_psn + psn_t'(24'h10_0000);
  plan_tree();
  receiver_group(1, SOURCE_WRAP_GROUP, first, 1'b0);
  source_group(SOURCE_WRAP_GROUP, first, SOURCE_WRAP_LENGTH, 1);
  add_segments(SOURCE_WRAP_GROUP, SOURCE_WRAP_LAST_RUN);
  wait_done(SOURCE_WRAP_GROUP, 64'd200_000);
  model.final_check(SOURCE_WRAP_GROUP, 0);
  expect_clean(1);
  finish();
endtask
