// Event issue of the receive tracker: picks one event, in arrival order per group.
module sal_tracker_issue
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // SOURCES
    input  logic                     rx_track_seg_valid,
    input  rx_seg_t                  rx_track_seg,
    input  logic                     rx_track_ctl_valid,
    input  ctl_evt_t                 rx_track_ctl,
    input  seg_seq_t                 frames_taken,
    input  logic                     wheel_track_exp_valid,
    input  expiry_t                  wheel_track_exp,
    output logic                     track_wheel_exp_ready,
    input  logic                     dma_track_done_valid,
    input  place_done_t              dma_track_done,
    input  logic        [GROUPS-1:0] groups_run_low,
    input  logic                     dma_track_error_valid,
    input  group_t                   dma_track_error_group,
    input  logic        [GROUPS-1:0] regs_track_grp_open,
    input  logic        [GROUPS-1:0] regs_track_grp_close,

    // STATE
    input mode_e  [               GROUPS-1:0] groups_mode,
    input psn_t   [               GROUPS-1:0] groups_base,
    input logic                               groups_sweep_active,
    input group_t                             groups_sweep_group,
    input logic   [               GROUPS-1:0] range_pipe_busy,
    input logic   [$clog2(PLACE_DEPTH+1)-1:0] place_pipe_count,
    input logic   [ $clog2(LOST_DEPTH+1)-1:0] place_pipe_lost_count,
    input logic   [ $clog2(NACK_DEPTH+1)-1:0] nack_count,
    input logic   [ $clog2(WORK_DEPTH+1)-1:0] range_pipe_work_count,

    // PIPELINE
    input  logic         [PIPE_STAGES-1:0] pipe_stage_valid,
    input  event_e       [PIPE_STAGES-1:0] pipe_stage_kind,
    input  group_t       [PIPE_STAGES-1:0] pipe_stage_group,
    input  logic                           pipe_ram_write,
    input  logic                           pipe_seg_retire,
    input  logic                           pipe_ctl_retire,
    input  logic                           pipe_seg_wait,
    input  logic                           pipe_ctl_wait,
    output logic                           issue_valid,
    output event_t                         issue_event,
    output logic                           issue_done_pop,
    output logic                           issue_ram_read,
    output range_index_t                   issue_ram_addr
);

  typedef enum logic [1:0] {
    CMD_OPEN,
    CMD_CLOSE,
    CMD_STOP
  } command_e;

  logic        [              GROUPS-1:0] busy;
  logic                                   gate;

  // The done queue never fills, and a control event or a done event carries
  // only the fields the tracker acts on.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   done_in_ready;
  logic        [$clog2(DONE_DEPTH+1)-1:0] done_count;
  ctl_evt_t                               ctl_head;
  place_done_t                            done_head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                   done_valid;
  logic                                   done_stale;

  logic        [              GROUPS-1:0] open_pend_q;
  logic        [              GROUPS-1:0] close_pend_q;
  logic        [              GROUPS-1:0] stop_pend_q;
  logic        [              GROUPS-1:0] command_ready;
  group_t                                 command_group;
  command_e                               command_kind;

  logic        [                     2:0] count_seg;
  logic        [                     2:0] count_exp;
  logic        [                     2:0] count_work;
  logic        [                     2:0] count_lost;
  logic                                   place_ok;
  logic                                   nack_ok;
  logic                                   work_ok;
  logic                                   lost_ok;

  logic                                   seg_inflight_q;
  logic                                   ctl_inflight_q;
  logic                                   seg_wait_q;
  logic                                   seg_resumed_q;
  logic                                   seg_swept_q;
  logic                                   ctl_swept_q;
  logic                                   ctl_wait_q;

  logic                                   ok_command;
  logic                                   ok_done;
  logic                                   ok_sweep;
  logic                                   ok_seg;
  logic                                   ok_ctl;
  logic                                   ok_exp;
  logic                                   pick_command;
  logic                                   pick_done;
  logic                                   pick_sweep;
  logic                                   pick_seg;
  logic                                   pick_ctl;
  logic                                   pick_exp;

  logic                                   seg_present;
  logic                                   ctl_present;
  logic                                   exp_present;
  logic                                   seg_waiting_q;
  logic                                   ctl_waiting_q;
  logic                                   exp_waiting_q;
  logic                                   seg_fresh;
  logic                                   ctl_fresh;
  logic                                   exp_fresh;
  logic                                   ctl_first;
  logic                                   seg_before_exp_q;
  logic                                   ctl_before_exp_q;

  // BUSY GROUPS
  always_comb begin
    busy = range_pipe_busy;
    for (int s = 0; s < PIPE_STAGES; s++) begin
      if (pipe_stage_valid[s]) begin
        busy[pipe_stage_group[s]] = 1'b1;
      end
    end
  end

  // The single RAM port is taken by the write back in this cycle.
  assign gate = init_done && !pipe_ram_write;

  // QUEUE SPACE FOR EVENTS IN FLIGHT
  always_comb begin
    count_seg  = '0;
    count_exp  = '0;
    count_work = '0;
    count_lost = '0;
    for (int s = 0; s < PIPE_STAGES; s++) begin
      if (pipe_stage_valid[s]) begin
        count_seg += 3'(pipe_stage_kind[s] == EV_SEG);
        count_exp += 3'(pipe_stage_kind[s] == EV_EXP);
        count_work += 3'(pipe_stage_kind[s] inside {EV_SEG, EV_CTL, EV_EXP, EV_SWEEP});
        count_lost += 3'(pipe_stage_kind[s] inside {EV_CTL, EV_SWEEP});
      end
    end
  end

  assign place_ok = 4'(place_pipe_count) + 4'(count_seg) < 4'(PLACE_DEPTH);
  assign nack_ok  = 4'(nack_count) + 4'(count_exp) < 4'(NACK_DEPTH);
  assign work_ok  = 4'(range_pipe_work_count) + 4'(count_work) < 4'(WORK_DEPTH);
  assign lost_ok  = 4'(place_pipe_lost_count) + 4'(count_lost) < 4'(LOST_DEPTH);

  // PLACEMENT DONE QUEUE
  // A placement counts as outstanding until its done event leaves this
  // queue, and outstanding placements are limited to the queue depth, so the
  // queue never fills. A done event the host DMA marks stale stays stale.
  sal_fifo_stale #(
      .ENTRY_T(place_done_t),
      .DEPTH  (DONE_DEPTH)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .epoch_low(groups_run_low),
      .in_valid (dma_track_done_valid),
      .in_ready (done_in_ready),
      .in_data  (dma_track_done),
      .in_stale (dma_track_done.stale),
      .out_valid(done_valid),
      .out_ready(issue_done_pop),
      .out_data (done_head),
      .out_stale(done_stale),
      .count    (done_count)
  );

  assign ctl_head = rx_track_ctl;

  // GROUP COMMANDS
  for (genvar g = 0; g < GROUPS; g++) begin : g_command
    logic issued;
    logic stop_request;

    assign issued = pick_command && (command_group == group_t'(g));
    assign stop_request = dma_track_error_valid && (dma_track_error_group == group_t'(g))
                          && (groups_mode[g] inside {MODE_JOIN, MODE_ACTIVE});

    sal_reg u_open_pend (
        .clk(clk),
        .rst_n(rst_n),
        .en   (regs_track_grp_open[g] || regs_track_grp_close[g] || (issued && command_kind == CMD_OPEN)),
        .d(regs_track_grp_open[g]),
        .q(open_pend_q[g])
    );

    sal_reg u_close_pend (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_track_grp_close[g] || (issued && command_kind == CMD_CLOSE)),
        .d    (regs_track_grp_close[g]),
        .q    (close_pend_q[g])
    );

    sal_reg u_stop_pend (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (stop_request || regs_track_grp_close[g] || (issued && command_kind == CMD_STOP)),
        .d    (stop_request && !regs_track_grp_close[g]),
        .q    (stop_pend_q[g])
    );

    assign command_ready[g] = (open_pend_q[g] || close_pend_q[g] || stop_pend_q[g]) && !busy[g];
  end

  always_comb begin
    command_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (command_ready[g]) begin
        command_group = group_t'(g);
      end
    end
    if (close_pend_q[command_group]) begin
      command_kind = CMD_CLOSE;
    end else if (stop_pend_q[command_group]) begin
      command_kind = CMD_STOP;
    end else begin
      command_kind = CMD_OPEN;
    end
  end

  // ELIGIBLE SOURCES
  assign seg_present = rx_track_seg_valid && !seg_inflight_q && !(seg_wait_q && groups_sweep_active);
  assign ctl_present = rx_track_ctl_valid && !ctl_inflight_q && !(ctl_wait_q && groups_sweep_active);
  assign exp_present = wheel_track_exp_valid;

  assign ok_command = command_ready != '0;
  assign ok_done = done_valid && !busy[done_head.group];
  assign ok_sweep = groups_sweep_active && !busy[groups_sweep_group] && work_ok && lost_ok;
  assign ok_seg = seg_present && !busy[rx_track_seg.group] && place_ok && work_ok;
  assign ok_ctl = ctl_present && !busy[ctl_head.group] && work_ok && lost_ok;
  assign ok_exp = exp_present && !busy[wheel_track_exp.group] && nack_ok && work_ok;

  // ARRIVAL ORDER
  // Segments and control frames go in the order the frame receiver queued
  // them. The control head is the older one exactly when every frame queued
  // before it has been taken, so a segment that waits for a sweep holds back
  // the control frames behind it, whatever their group.
  assign ctl_first = rx_track_ctl_valid && (rx_track_ctl.seg_seq == frames_taken);

  // Against an expiry, each head remembers which other heads were already
  // waiting when it came. Heads that come together go segment, then control,
  // then expiry, so a repair meeting its own expiry is seen first.
  assign seg_fresh = seg_present && !seg_waiting_q;
  assign ctl_fresh = ctl_present && !ctl_waiting_q;
  assign exp_fresh = exp_present && !exp_waiting_q;

  sal_reg #(
      .WIDTH(3)
  ) u_waiting (
      .clk(clk),
      .rst_n(rst_n),
      .en   (seg_present || ctl_present || exp_present || seg_waiting_q || ctl_waiting_q || exp_waiting_q),
      .d({seg_present && !pick_seg, ctl_present && !pick_ctl, exp_present && !pick_exp}),
      .q({seg_waiting_q, ctl_waiting_q, exp_waiting_q})
  );

  sal_reg u_seg_before_exp (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seg_fresh || exp_fresh),
      .d    (seg_fresh ? !(exp_present && !exp_fresh) : 1'b1),
      .q    (seg_before_exp_q)
  );

  sal_reg u_ctl_before_exp (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctl_fresh || exp_fresh),
      .d    (ctl_fresh ? !(exp_present && !exp_fresh) : 1'b1),
      .q    (ctl_before_exp_q)
  );

  // PICK
  assign pick_command = gate && ok_command;
  assign pick_done    = gate && !ok_command && ok_done;
  assign pick_sweep   = gate && !ok_command && !ok_done && ok_sweep;

  always_comb begin
    logic open;
    open     = gate && !ok_command && !ok_done && !ok_sweep;
    pick_seg = open && ok_seg && !ctl_first && !(ok_exp && !seg_before_exp_q);
    pick_ctl = open && ok_ctl && ctl_first && !(ok_exp && !ctl_before_exp_q);
    pick_exp = open && ok_exp && !pick_seg && !pick_ctl;
  end

  assign issue_done_pop        = pick_done;
  assign track_wheel_exp_ready = pick_exp;

  // EVENT
  always_comb begin
    issue_event      = '0;
    issue_event.kind = EV_SEG;
    if (pick_command) begin
      case (command_kind)
        CMD_CLOSE: issue_event.kind = EV_CLOSE;
        CMD_STOP:  issue_event.kind = EV_STOP;
        default:   issue_event.kind = EV_OPEN;
      endcase
      issue_event.group = command_group;
    end else if (pick_done) begin
      issue_event.kind  = EV_DONE;
      issue_event.group = done_head.group;
      issue_event.psn   = done_head.psn;
      issue_event.block = block_idx(done_head.psn);
      issue_event.epoch = done_head.epoch;
      issue_event.stale = done_stale;
      issue_event.error = done_head.error;
    end else if (pick_sweep) begin
      issue_event.kind  = EV_SWEEP;
      issue_event.group = groups_sweep_group;
      issue_event.block = block_idx(groups_base[groups_sweep_group]);
    end else if (pick_ctl) begin
      issue_event.kind   = EV_CTL;
      issue_event.group  = ctl_head.group;
      issue_event.psn    = ctl_head.psn;
      issue_event.block  = block_idx(ctl_head.psn);
      issue_event.opcode = ctl_head.opcode;
      issue_event.flags  = ctl_head.flags;
      issue_event.bitmap = ctl_head.bitmap;
      issue_event.epoch  = ctl_head.epoch;
      issue_event.stale  = ctl_head.stale;
      issue_event.swept  = ctl_swept_q;
    end else if (pick_exp) begin
      issue_event.kind  = EV_EXP;
      issue_event.group = wheel_track_exp.group;
      issue_event.block = wheel_track_exp.block;
      issue_event.slot  = wheel_track_exp.slot;
    end else begin
      issue_event.group    = rx_track_seg.group;
      issue_event.psn      = rx_track_seg.psn;
      issue_event.block    = block_idx(rx_track_seg.psn);
      issue_event.opcode   = rx_track_seg.opcode;
      issue_event.flags    = rx_track_seg.flags;
      issue_event.len      = rx_track_seg.len;
      issue_event.buf_slot = rx_track_seg.slot;
      issue_event.epoch    = rx_track_seg.epoch;
      issue_event.stale    = rx_track_seg.stale;
      issue_event.resumed  = seg_resumed_q;
      issue_event.swept    = seg_swept_q;
    end
  end

  assign issue_valid = pick_command || pick_done || pick_sweep || pick_seg || pick_ctl || pick_exp;
  assign issue_ram_read = pick_done || pick_sweep || pick_seg || pick_ctl || pick_exp;
  assign issue_ram_addr = {issue_event.group, issue_event.block};

  // HEADS IN FLIGHT
  // A segment or control head leaves its queue at write back, so a head that
  // must wait for the sweep is issued again without being copied.
  sal_reg u_seg_inflight (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pick_seg || pipe_seg_retire),
      .d    (pick_seg),
      .q    (seg_inflight_q)
  );

  sal_reg u_ctl_inflight (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pick_ctl || pipe_ctl_retire),
      .d    (pick_ctl),
      .q    (ctl_inflight_q)
  );

  sal_reg u_seg_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pipe_seg_wait || (seg_wait_q && !groups_sweep_active)),
      .d    (pipe_seg_wait),
      .q    (seg_wait_q)
  );

  // A segment issued again after a wait was already counted beyond the window
  sal_reg u_seg_resumed (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pipe_seg_retire),
      .d    (pipe_seg_wait),
      .q    (seg_resumed_q)
  );

  // A wait behind another group's sweep is not a sweep of its own, so only a
  // wait that started the sweep sends the event on to the next check.
  sal_reg u_seg_swept (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pipe_seg_retire),
      .d    (pipe_seg_wait && !groups_sweep_active),
      .q    (seg_swept_q)
  );

  sal_reg u_ctl_swept (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pipe_ctl_retire),
      .d    (pipe_ctl_wait && !groups_sweep_active),
      .q    (ctl_swept_q)
  );

  sal_reg u_ctl_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pipe_ctl_wait || (ctl_wait_q && !groups_sweep_active)),
      .d    (pipe_ctl_wait),
      .q    (ctl_wait_q)
  );

endmodule
