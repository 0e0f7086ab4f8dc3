// Group 3 sends eight DATA and is disabled a few cycles after the ACK of all
// of them reaches the source, while group 5 keeps the write channel busy with
// its own release records. Software polls GROUP_DISABLE_DONE back to back and
// enables the group again at the same START_PSN as soon as it reads set. From
// then on no release record of the old run may be written.
localparam int unsigned DISABLE_RELEASE_GROUP = 3;
localparam int unsigned DISABLE_RELEASE_BUSY = 5;
localparam int unsigned DISABLE_RELEASE_LENGTH = 64;
localparam int unsigned DISABLE_RELEASE_SEGMENTS = 8;
localparam int unsigned DISABLE_RELEASE_DELAYS = 12;
localparam int unsigned DISABLE_RELEASE_WATCH = 2000;

bit              disable_release_watch;
longint unsigned disable_release_done_at;
int unsigned     disable_release_late;

// Release records of the group sit in the page of its RECORD_BASE
function automatic bit disable_release_record(input logic [ADDR_W-1:0] addr);
  return addr >= record_base(DISABLE_RELEASE_GROUP) - 48'h30 &&
         addr < record_base(DISABLE_RELEASE_GROUP) - 48'h30 + 48'h1000;
endfunction

task automatic disable_release_monitor();
  forever begin
    @(posedge clk);
    if (disable_release_watch && awvalid[0] && awready[0] && disable_release_record(awaddr[0])) begin
      disable_release_late++;
      fail($sformatf("source writes the release record of group %0d at cycle %0d, %0d cycles after GROUP_DISABLE_DONE read set",
                     DISABLE_RELEASE_GROUP, cycle, cycle - disable_release_done_at));
    end
  end
endtask

task automatic test_disable_release();
  psn_t first;
  psn_t busy_first;
  logic [31:0] done;
  longint unsigned disabled_at;
  longint unsigned limit;
  int unsigned polls;

  setup(1, 64'd1_500_000, 64'd404);
  start();
  disable_release_watch = 1'b0;
  disable_release_late = 0;
  fork
    disable_release_monitor();
  join_none

  // Release writes wait on a slow write channel
  memory[0].aw_ready_percent = 25;
  memory[0].w_ready_percent = 50;
  busy_first = psn_t'(random.next32());
  open_group(DISABLE_RELEASE_BUSY, busy_first, DISABLE_RELEASE_LENGTH, 1);
  stream(DISABLE_RELEASE_BUSY, 1_000_000);

  for (int delay = 0; delay < int'(DISABLE_RELEASE_DELAYS); delay++) begin
    first = psn_t'(random.next32());
    plan_tree();
    receiver_group(1, DISABLE_RELEASE_GROUP, first, 1'b0);
    source_group(DISABLE_RELEASE_GROUP, first, DISABLE_RELEASE_LENGTH, 1);
    stream(DISABLE_RELEASE_GROUP, DISABLE_RELEASE_SEGMENTS);

    // The ACK of all eight is taken by the model at its last beat
    limit = cycle + 64'd100_000;
    while (model.cum_ack[DISABLE_RELEASE_GROUP] != first + psn_t'(DISABLE_RELEASE_SEGMENTS) && cycle < limit) begin
      @(posedge clk);
    end
    if (cycle >= limit) begin
      fail($sformatf("group %0d never acknowledged its %0d DATA", DISABLE_RELEASE_GROUP, DISABLE_RELEASE_SEGMENTS));
      break;
    end
    wait_cycles(delay);

    // Disable and poll back to back
    enable_shadow[0][DISABLE_RELEASE_GROUP] = 1'b0;
    reg_write(0, REG_GROUP_ENABLE, 32'(enable_shadow[0]));
    model.source_disable(DISABLE_RELEASE_GROUP, apb_done_cycle[0]);
    disabled_at = apb_done_cycle[0];
    polls = 0;
    do begin
      reg_read(0, REG_GROUP_DISABLE_DONE, done);
      polls++;
    end while (!done[DISABLE_RELEASE_GROUP] && polls < 20_000);
    disable_release_done_at = apb_done_cycle[0];
    disable_release_watch = 1'b1;
    foreach (memory[0].writes[i]) begin
      if (disable_release_record(memory[0].writes[i].addr)) begin
        disable_release_late++;
        fail($sformatf("GROUP_DISABLE_DONE of group %0d reads set at cycle %0d with its release record write open",
                       DISABLE_RELEASE_GROUP, disable_release_done_at));
      end
    end
    $display("disable_release: delay %0d, disabled at cycle %0d, GROUP_DISABLE_DONE set at cycle %0d", delay,
             disabled_at, disable_release_done_at);

    // Enabled again at the same START_PSN, with nothing to send
    source_group(DISABLE_RELEASE_GROUP, first, DISABLE_RELEASE_LENGTH, 1);
    wait_cycles(DISABLE_RELEASE_WATCH);
    disable_release_watch = 1'b0;
    close_source_group(DISABLE_RELEASE_GROUP);
    close_receiver_group(1, DISABLE_RELEASE_GROUP);
  end

  check(disable_release_late == 0,
        $sformatf("%0d release records of group %0d open or written after GROUP_DISABLE_DONE read set",
                  disable_release_late, DISABLE_RELEASE_GROUP));
  finish();
endtask
