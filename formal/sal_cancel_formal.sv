// Timer cancellation in the receive tracker, against a timer wheel that may do anything.
module sal_cancel_formal
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     idle,               // held during the init sweeps
    input logic                     tick_us_in,
    input gcfg_t                    gcfg_in,
    input grp_cfg_t   [ GROUPS-1:0] grp_cfg_in,
    input grp_ctl_t   [ GROUPS-1:0] grp_ctl_in,
    input logic       [ GROUPS-1:0] grp_open_in,
    input logic       [ GROUPS-1:0] grp_close_in,
    input logic                     seg_valid_in,
    input rx_seg_t                  seg_in,
    input logic                     ctl_valid_in,
    input ctl_evt_t                 ctl_in,
    input logic                     ctl_before_seg_in,  // order of a tie with a segment
    input logic                     place_ready_in,
    input logic                     done_fire_in,
    input logic                     done_error_in,
    input logic                     stop_valid_in,
    input group_t                   stop_group_in,
    input logic                     nack_ready_in,
    input logic                     cmd_ready_in,
    input logic       [WHEEL_W-1:0] slot_now_in,
    input logic                     exp_valid_in,
    input expiry_t                  exp_in,
    input group_t                   watch_group_in,     // the range under watch
    input block_idx_t               watch_block_in
);

  localparam int unsigned DONE_SLOTS = DONE_DEPTH;
  localparam int unsigned DONE_PTR_W = $clog2(DONE_SLOTS);
  localparam int unsigned ACTIVE_MASK = 3;
  localparam int unsigned OPEN_CYCLE = 200;  // after the init sweep of the tracker
  localparam psn_t START_PSN = 24'hFFFFC5;

  // OPEN AT START
  // Groups 0 and 1 are opened once during the init sweeps, so the bounded
  // run starts with them open.
  logic [$clog2(OPEN_CYCLE+2)-1:0] idle_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles_q <= '0;
    end else if (idle && (idle_cycles_q <= OPEN_CYCLE)) begin
      idle_cycles_q <= idle_cycles_q + 1'b1;
    end
  end

  // STIMULUS
  logic                     tick_us;
  gcfg_t                    gcfg;
  grp_cfg_t   [ GROUPS-1:0] grp_cfg;
  grp_ctl_t   [ GROUPS-1:0] grp_ctl;
  logic       [ GROUPS-1:0] grp_open;
  logic       [ GROUPS-1:0] grp_close;
  logic                     seg_valid;
  rx_seg_t                  seg;
  logic                     ctl_valid;
  ctl_evt_t                 ctl;
  logic                     place_ready;
  logic                     done_fire;
  logic                     done_error;
  logic                     stop_valid;
  group_t                   stop_group;
  logic                     nack_ready;
  logic                     cmd_ready;
  logic       [WHEEL_W-1:0] slot_now;
  logic                     exp_valid;
  expiry_t                  exp;
  group_t                   watch_group;
  block_idx_t               watch_block;

  // Events name groups 0 and 1 only, so the state of the other groups
  // folds to constants and the model stays small.
  function automatic group_t active_group(input group_t group);
    return group_t'(group[0]);
  endfunction

  // FRAME RECEIVER STAMPS
  // A frame takes its group's tracker epoch and, for a control frame, the
  // count of frames ahead of it when it is first offered, and keeps both
  // while it waits. Every control frame before it has been taken, a segment
  // already waiting is ahead of it, and of a segment and a control frame
  // that come together either can be first. No run here is long enough for
  // an epoch to come round, so no frame is marked stale.
  epoch_t   [GROUPS-1:0] track_epoch;
  seg_seq_t              frames_taken_q;
  logic                  seg_valid_q;
  logic                  seg_ready_q;
  rx_seg_t               seg_q;
  logic                  ctl_valid_q;
  logic                  ctl_ready_q;
  ctl_evt_t              ctl_q;
  logic                  seg_held;
  logic                  ctl_held;
  seg_seq_t              ctl_seg_seq;

  always_comb begin
    tick_us     = tick_us_in;
    gcfg        = gcfg_in;
    grp_cfg     = grp_cfg_in;
    grp_ctl     = grp_ctl_in;
    grp_open    = grp_open_in & GROUPS'(ACTIVE_MASK);
    grp_close   = grp_close_in & GROUPS'(ACTIVE_MASK);
    seg_valid   = seg_valid_in;
    seg         = seg_in;
    seg.group   = active_group(seg_in.group);
    seg.epoch   = seg_held ? seg_q.epoch : track_epoch[seg.group];
    seg.stale   = 1'b0;
    ctl_valid   = ctl_valid_in;
    ctl         = ctl_in;
    ctl.group   = active_group(ctl_in.group);
    ctl.epoch   = ctl_held ? ctl_q.epoch : track_epoch[ctl.group];
    ctl.stale   = 1'b0;
    ctl.seg_seq = ctl_held ? ctl_q.seg_seq : ctl_seg_seq;
    place_ready = place_ready_in;
    done_fire   = done_fire_in;
    done_error  = done_error_in;
    stop_valid  = stop_valid_in;
    stop_group  = active_group(stop_group_in);
    nack_ready  = nack_ready_in;
    cmd_ready   = cmd_ready_in;
    slot_now    = slot_now_in;
    exp_valid   = exp_valid_in;
    exp         = exp_in;
    exp.group   = active_group(exp_in.group);
    watch_group = active_group(watch_group_in);
    watch_block = watch_block_in;
    if (idle) begin
      tick_us              = '0;
      gcfg                 = '0;
      grp_cfg              = '0;
      grp_ctl              = '0;
      grp_ctl[0].start_psn = START_PSN;
      grp_ctl[1].start_psn = START_PSN + psn_t'(BLOCK_PSNS);
      grp_ctl[1].join_mode = 1'b1;
      grp_open             = (idle_cycles_q == OPEN_CYCLE) ? GROUPS'(ACTIVE_MASK) : '0;
      grp_close            = '0;
      seg_valid            = '0;
      seg                  = '0;
      ctl_valid            = '0;
      ctl                  = '0;
      place_ready          = '0;
      done_fire            = '0;
      done_error           = '0;
      stop_valid           = '0;
      stop_group           = '0;
      nack_ready           = '0;
      cmd_ready            = '0;
      slot_now             = '0;
      exp_valid            = '0;
      exp                  = '0;
      watch_group          = '0;
      watch_block          = '0;
    end

    // Groups without events keep the reset settings, so their ring limits
    // stay constant.
    for (int g = 0; g < GROUPS; g++) begin
      if (((ACTIVE_MASK >> g) & 1) == 0) begin
        grp_cfg[g]           = '0;
        grp_cfg[g].ring_log2 = RING_LOG2_W'(RING_LOG2_MIN);
        grp_ctl[g]           = '0;
      end
    end
  end

  // TRACKER
  logic                         track_init_done;
  logic                         seg_ready;
  logic                         ctl_ready;
  logic                         free_valid;
  buf_slot_t                    free_slot;
  logic                         place_valid;
  place_job_t                   place_job;
  logic                         done_valid;
  place_done_t                  done;
  logic                         cmd_valid;
  wheel_cmd_t                   cmd;
  logic                         exp_ready;
  logic                         ack_valid;
  group_psn_t                   ack;
  logic                         nack_valid;
  nack_t                        nack;
  psn_t        [    GROUPS-1:0] highest;
  logic                         data_valid;
  group_t                       data_group;
  logic                         data_last;
  logic                         sync_valid;
  group_t                       sync_group;
  psn_t        [    GROUPS-1:0] base;
  logic        [    GROUPS-1:0] disable_done;
  logic        [    GROUPS-1:0] group_error;
  logic        [     STATS-1:0] stat;
  logic        [IRQ_CAUSES-1:0] irq;
  seg_seq_t                     aggr_seg_seq;

  sal_tracker u_tracker (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_track_gcfg        (gcfg),
      .regs_track_grp_cfg     (grp_cfg),
      .regs_track_grp_ctl     (grp_ctl),
      .regs_track_grp_open    (grp_open),
      .regs_track_grp_close   (grp_close),
      .track_init_done        (track_init_done),
      .rx_track_seg_valid     (seg_valid),
      .rx_track_seg           (seg),
      .track_rx_seg_ready     (seg_ready),
      .rx_track_ctl_valid     (ctl_valid),
      .rx_track_ctl           (ctl),
      .track_rx_ctl_ready     (ctl_ready),
      .track_rx_free_valid    (free_valid),
      .track_rx_free_slot     (free_slot),
      .track_rx_epoch         (track_epoch),
      .track_dma_place_valid  (place_valid),
      .track_dma_place        (place_job),
      .dma_track_place_ready  (place_ready),
      .dma_track_done_valid   (done_valid),
      .dma_track_done         (done),
      .dma_track_error_valid  (stop_valid),
      .dma_track_error_group  (stop_group),
      .track_wheel_cmd_valid  (cmd_valid),
      .track_wheel_cmd        (cmd),
      .wheel_track_cmd_ready  (cmd_ready),
      .wheel_track_slot_now   (slot_now),
      .wheel_track_exp_valid  (exp_valid),
      .wheel_track_exp        (exp),
      .track_wheel_exp_ready  (exp_ready),
      .track_aggr_ack_valid   (ack_valid),
      .track_aggr_ack         (ack),
      .track_aggr_nack_valid  (nack_valid),
      .track_aggr_nack        (nack),
      .aggr_track_nack_ready  (nack_ready),
      .track_aggr_highest     (highest),
      .track_aggr_data_valid  (data_valid),
      .track_aggr_data_group  (data_group),
      .track_aggr_data_last   (data_last),
      .track_aggr_sync_valid  (sync_valid),
      .track_aggr_sync_group  (sync_group),
      .track_aggr_seg_seq     (aggr_seg_seq),
      .track_regs_base        (base),
      .track_regs_disable_done(disable_done),
      .track_regs_error       (group_error),
      .track_regs_stat        (stat),
      .track_regs_irq         (irq)
  );

  // HOST DMA MODEL
  // Placements complete in the order they were handed over, at most as many
  // as the tracker lets out.
  place_done_t [DONE_SLOTS-1:0] done_slot_q;
  logic        [DONE_PTR_W-1:0] done_wr_q;
  logic        [DONE_PTR_W-1:0] done_rd_q;
  logic        [  DONE_PTR_W:0] done_count_q;
  logic                         place_take;

  assign place_take = place_valid && place_ready;
  assign done_valid = done_fire && (done_count_q != '0);
  assign done.group = done_slot_q[done_rd_q].group;
  assign done.psn   = done_slot_q[done_rd_q].psn;
  assign done.epoch = done_slot_q[done_rd_q].epoch;
  assign done.stale = 1'b0;
  assign done.error = done_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wr_q    <= '0;
      done_rd_q    <= '0;
      done_count_q <= '0;
    end else begin
      if (place_take) begin
        done_wr_q <= done_wr_q + 1'b1;
      end
      if (done_valid) begin
        done_rd_q <= done_rd_q + 1'b1;
      end
      if (place_take != done_valid) begin
        done_count_q <= place_take ? done_count_q + 1'b1 : done_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (place_take) begin
      done_slot_q[done_wr_q] <= '{
          group: place_job.group,
          psn: place_job.psn,
          epoch: place_job.epoch,
          stale: 1'b0,
          error: 1'b0
      };
    end
  end

  // INPUT HISTORY
  gcfg_t                   gcfg_q;
  grp_cfg_t   [GROUPS-1:0] grp_cfg_q;
  grp_ctl_t   [GROUPS-1:0] grp_ctl_q;
  group_t                  watch_group_q;
  block_idx_t              watch_block_q;
  logic                    idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= 1'b0;
      seg_ready_q <= 1'b0;
      ctl_valid_q <= 1'b0;
      ctl_ready_q <= 1'b0;
      idle_q      <= 1'b1;
    end else begin
      seg_valid_q <= seg_valid;
      seg_ready_q <= seg_ready;
      ctl_valid_q <= ctl_valid;
      ctl_ready_q <= ctl_ready;
      idle_q      <= idle;
    end
  end

  always_ff @(posedge clk) begin
    seg_q         <= seg;
    ctl_q         <= ctl;
    gcfg_q        <= gcfg;
    grp_cfg_q     <= grp_cfg;
    grp_ctl_q     <= grp_ctl;
    watch_group_q <= watch_group;
    watch_block_q <= watch_block;
  end

  assign seg_held = seg_valid_q && !seg_ready_q;
  assign ctl_held = ctl_valid_q && !ctl_ready_q;
  assign ctl_seg_seq = frames_taken_q + seg_seq_t'(seg_valid && (seg_held || !ctl_before_seg_in));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_taken_q <= '0;
    end else if ((seg_valid && seg_ready) || (ctl_valid && ctl_ready)) begin
      frames_taken_q <= frames_taken_q + 1'b1;
    end
  end

  // ENVIRONMENT
  always_comb begin
    assume (rst_n);
    assume (!idle);
    assume ((grp_open & grp_close) == '0);
    assume ((seg.opcode == OP_DATA) || (seg.opcode == OP_REPAIR));
    assume ((ctl.opcode == OP_CONFIRM) || (ctl.opcode == OP_SYNC));
    assume (!place_ready || (done_count_q != (DONE_PTR_W + 1)'(DONE_SLOTS)));
    for (int g = 0; g < GROUPS; g++) begin
      assume ((grp_cfg[g].ring_log2 >= RING_LOG2_W'(RING_LOG2_MIN)) && (grp_cfg[g].ring_log2 <= RING_LOG2_W'(RING_LOG2_MAX)));
    end
  end

  // Frames wait unchanged until taken, and settings hold still.
  always_ff @(posedge clk) begin
    if (!idle_q) begin
      assume (!(seg_valid_q && !seg_ready_q) || (seg_valid && (seg == seg_q)));
      assume (!(ctl_valid_q && !ctl_ready_q) || (ctl_valid && (ctl == ctl_q)));
      assume (gcfg == gcfg_q);
      assume (grp_cfg == grp_cfg_q);
      assume (grp_ctl == grp_ctl_q);
      assume (watch_group == watch_group_q);
      assume (watch_block == watch_block_q);
    end
  end

  // TIMER OF THE WATCHED RANGE
  // A timer lives from the arm the wheel takes until the wheel takes a
  // cancel, the tracker writes the range IDLE, or its expiry is taken.
  range_update_t                   range_update;
  logic                            arm_taken;
  logic                            cancel_taken;
  logic                            idle_written;
  logic                            exp_taken;
  logic                            exp_live;
  logic                            killed;
  logic                            timer_live_q;
  logic          [    WHEEL_W-1:0] timer_slot_q;
  logic          [PIPE_STAGES-1:0] exp_ok_q;
  logic                            nack_watched;

  assign range_update = u_tracker.pipe_range_update;
  assign arm_taken    = cmd_valid && cmd_ready && (cmd.op == WHEEL_ARM)
                        && (cmd.group == watch_group) && (cmd.block == watch_block);
  assign cancel_taken = cmd_valid && cmd_ready && (cmd.op == WHEEL_CANCEL)
                        && (cmd.group == watch_group) && (cmd.block == watch_block);
  assign idle_written = range_update.valid && (range_update.group == watch_group)
                        && range_update.state_en[watch_block]
                        && (range_update.state[watch_block] == RANGE_IDLE);
  assign killed = cancel_taken || idle_written;
  assign exp_taken    = exp_valid && exp_ready && (exp.group == watch_group) && (exp.block == watch_block);
  assign exp_live = exp_taken && timer_live_q && !killed && (exp.slot == timer_slot_q);
  assign nack_watched = u_tracker.pipe_nack_push && (u_tracker.pipe_nack.group == watch_group)
                        && (block_idx(
      u_tracker.pipe_nack.base
  ) == watch_block);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_live_q <= 1'b0;
      timer_slot_q <= '0;
      exp_ok_q     <= '0;
    end else begin
      if (arm_taken) begin
        timer_live_q <= 1'b1;
        timer_slot_q <= cmd.slot;
      end else if (killed || exp_live) begin
        timer_live_q <= 1'b0;
      end
      exp_ok_q <= {exp_ok_q[PIPE_STAGES-2:0] & {(PIPE_STAGES - 1) {!killed}}, exp_live};
    end
  end

  // PROPERTY
  // A NACK of the watched range comes from the expiry of a live timer, taken
  // as many cycles before as the pipeline has stages, with no cancel of the
  // range since.
  always_ff @(posedge clk) begin
    if (nack_watched) begin
      assert (exp_ok_q[PIPE_STAGES-1]);
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (!idle_q) begin
      cover (nack_watched);
      cover (exp_valid && (exp.group == watch_group) && (exp.block == watch_block) && cancel_taken);
      cover (exp_taken && !exp_live);
    end
  end

endmodule
