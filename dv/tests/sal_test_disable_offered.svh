localparam int unsigned DISABLE_OFFERED_FILL = 2;         // group whose frames fill the buffer
localparam int unsigned DISABLE_OFFERED_GROUP = 9;        // group disabled with a job offered
localparam int unsigned DISABLE_OFFERED_FILL_LENGTH = 1024;
localparam int unsigned DISABLE_OFFERED_FILL_COUNT = 13;  // three slots stay free, a slot short of a full segment
localparam int unsigned DISABLE_OFFERED_NEW_LENGTH = 512;
localparam int unsigned DISABLE_OFFERED_NEW_SEGMENTS = 8;
localparam int unsigned DISABLE_OFFERED_PACE = 32'h0CDD;  // PACE_RATE at reset
localparam int unsigned DISABLE_OFFERED_DONE = 2000;      // cycles allowed for GROUP_DISABLE_DONE
localparam int unsigned DISABLE_OFFERED_TAIL_US = 100;

// Time for the full segment to be offered, which may wait for the pacer's
// share of the 13 segments picked ahead of it
function automatic longint unsigned disable_offered_offer();
  return 64'(DISABLE_OFFERED_FILL_COUNT) *
         (64'(DISABLE_OFFERED_FILL_LENGTH) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) * 64'd256 /
         64'(DISABLE_OFFERED_PACE) + 64'd500;
endfunction

int unsigned disable_offered_slots[longint unsigned];  // ring slots of the filling group read so far

task automatic disable_offered_monitor();
  forever begin
    @(posedge clk);
    if (arvalid[0] && arready[0] && arid[0] == AXI_ID_W'(DISABLE_OFFERED_FILL)) begin
      disable_offered_slots[64'(araddr[0]) >> 12] = 1;
    end
  end
endtask

// Behind a stalled MAC the transmit buffer holds 13 segments of group 2, and
// group 9 gets a full segment queued, which the three free slots cannot take
// until a frame leaves. Group 9 is disabled with that job offered. Its
// GROUP_DISABLE_DONE must set while the MAC still stalls, once any read it
// started has returned. The group then restarts from a new PSN with shorter
// segments, and after the MAC resumes only group 2's frames and the new run's
// may leave.
task automatic test_disable_offered();
  psn_t first_fill;
  psn_t first_old;
  psn_t first_new;
  logic [31:0] done;
  longint unsigned disabled_at;
  longint unsigned limit;
  bit done_stalled;
  int unsigned mark;
  int unsigned new_data;

  setup(1, 64'd600_000, 64'd9292);
  start();
  producer_on = 1'b0;
  network.log_on = 1'b1;

  // Group 2's DATA leave close to TAIL_INTERVAL after they were picked, and a
  // tail probe that follows them cannot be judged from the wire, so the
  // interval is set beyond the stall.
  reg_write(0, REG_TAIL_INTERVAL, 32'(DISABLE_OFFERED_TAIL_US));
  model.tail_interval_us = DISABLE_OFFERED_TAIL_US;

  disable_offered_slots.delete();
  fork
    disable_offered_monitor();
  join_none
  first_fill = psn_t'(random.next32());
  first_old = psn_t'(random.next32());
  open_group(DISABLE_OFFERED_FILL, first_fill, DISABLE_OFFERED_FILL_LENGTH, 1);
  open_group(DISABLE_OFFERED_GROUP, first_old, SEG_BYTES_MAX, 1);

  // BUFFER FULL BEHIND THE STALLED MAC
  mac_ready_percent[0] = 0;
  add_segments(DISABLE_OFFERED_FILL, DISABLE_OFFERED_FILL_COUNT);
  limit = cycle + 64'd20_000;
  while ((disable_offered_slots.size() < DISABLE_OFFERED_FILL_COUNT || memory[0].reads.size() != 0) &&
         cycle < limit) begin
    @(posedge clk);
  end
  check(disable_offered_slots.size() == DISABLE_OFFERED_FILL_COUNT && memory[0].reads.size() == 0,
        $sformatf("disable_offered: group %0d fetched %0d of its %0d segments behind the stalled MAC",
                  DISABLE_OFFERED_FILL, disable_offered_slots.size(), DISABLE_OFFERED_FILL_COUNT));

  // A full segment of group 9 is offered and cannot be placed
  add_segments(DISABLE_OFFERED_GROUP, 1);
  wait_cycles(32'(disable_offered_offer()));
  check(network.sent_log.size() == 0,
        $sformatf("disable_offered: %0d frames left before the disable with the MAC stalled", network.sent_log.size()));

  // DISABLE WITH THE JOB OFFERED
  enable_shadow[0][DISABLE_OFFERED_GROUP] = 1'b0;
  reg_write(0, REG_GROUP_ENABLE, 32'(enable_shadow[0]));
  disabled_at = apb_done_cycle[0];
  model.source_disable(DISABLE_OFFERED_GROUP, disabled_at);
  done_stalled = 1'b0;
  do begin
    reg_read(0, REG_GROUP_DISABLE_DONE, done);
    done_stalled = done[DISABLE_OFFERED_GROUP];
  end while (!done_stalled && cycle < disabled_at + 64'(DISABLE_OFFERED_DONE));
  $display("disable_offered: group %0d disabled at cycle %0d, GROUP_DISABLE_DONE %s",
           DISABLE_OFFERED_GROUP, disabled_at,
           done_stalled ? $sformatf("set at cycle %0d with the MAC stalled", apb_done_cycle[0]) :
                          $sformatf("still clear after %0d cycles with the MAC stalled", DISABLE_OFFERED_DONE));
  check(done_stalled,
        $sformatf("disable_offered: GROUP_DISABLE_DONE of group %0d stays clear for %0d cycles behind the stalled MAC, with %0d reads of the group open",
                  DISABLE_OFFERED_GROUP, DISABLE_OFFERED_DONE, memory[0].reads_of(DISABLE_OFFERED_GROUP)));
  check(network.sent_log.size() == 0, "disable_offered: a frame left while the MAC held tready low");
  if (!done_stalled) begin
    mac_ready_percent[0] = 100;
    wait_disabled(0, DISABLE_OFFERED_GROUP);
  end

  // RESTART FROM A NEW PSN
  // Nothing of group 9 was sent, so the receiver can follow at once.
  close_receiver_group(1, DISABLE_OFFERED_GROUP);
  first_new = first_old + psn_t'(24'h40_0000) + psn_t'(random.range(0, 1000));
  plan_tree();
  receiver_group(1, DISABLE_OFFERED_GROUP, first_new, 1'b0);
  source_group(DISABLE_OFFERED_GROUP, first_new, DISABLE_OFFERED_NEW_LENGTH, 1);
  add_segments(DISABLE_OFFERED_GROUP, DISABLE_OFFERED_NEW_SEGMENTS);
  wait_cycles(100);
  mac_ready_percent[0] = 100;

  wait_done(DISABLE_OFFERED_FILL, 64'd200_000);
  wait_done(DISABLE_OFFERED_GROUP, 64'd200_000);
  model.final_check(DISABLE_OFFERED_FILL, 0);
  model.final_check(DISABLE_OFFERED_GROUP, 0);
  expect_clean(1);

  // WHAT LEFT
  // Group 2 sent its 13 DATA and group 9 only the new run's, each once
  new_data = 0;
  for (mark = 0; mark < network.sent_log.size(); mark++) begin
    sal_tb_frame frame;
    frame = network.sent_log[mark];
    if (frame.src_node != 0 || frame.group() != DISABLE_OFFERED_GROUP) continue;
    if (frame.opcode() != OPC_DATA && frame.opcode() != OPC_REPAIR) continue;
    checks++;
    if (frame.opcode() != OPC_DATA || psn_offset(first_new, frame.psn()) >= DISABLE_OFFERED_NEW_SEGMENTS ||
        frame.length() != DISABLE_OFFERED_NEW_LENGTH) begin
      fail($sformatf("disable_offered: group %0d sends %s at cycle %0d, which is not of its new run",
                     DISABLE_OFFERED_GROUP, frame.describe(), frame.ready_cycle));
    end else begin
      new_data++;
    end
  end
  check(new_data == DISABLE_OFFERED_NEW_SEGMENTS,
        $sformatf("disable_offered: group %0d sent %0d DATA of its new run, expected %0d", DISABLE_OFFERED_GROUP,
                  new_data, DISABLE_OFFERED_NEW_SEGMENTS));
  check(network.logged(0, OPC_DATA, DISABLE_OFFERED_FILL) == DISABLE_OFFERED_FILL_COUNT,
        $sformatf("disable_offered: group %0d sent %0d DATA, expected %0d", DISABLE_OFFERED_FILL,
                  network.logged(0, OPC_DATA, DISABLE_OFFERED_FILL), DISABLE_OFFERED_FILL_COUNT));
  finish();
endtask
