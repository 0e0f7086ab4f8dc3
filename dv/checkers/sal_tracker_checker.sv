// Assertions bound to the receive tracker.
module sal_tracker_checker
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        track_init_done,
    input logic                        rx_track_seg_valid,
    input rx_seg_t                     rx_track_seg,
    input logic                        track_rx_seg_ready,
    input logic                        rx_track_ctl_valid,
    input ctl_evt_t                    rx_track_ctl,
    input logic                        track_rx_ctl_ready,
    input seg_seq_t                    track_aggr_seg_seq,
    input seg_seq_t                    seg_taken,
    input logic                        ack_first_pending,
    input logic                        pipe_done_stale,
    input logic                        place_load,
    input logic                        place_head_stale,
    input logic                        lost_load,
    input logic                        lost_stale,
    input logic                        seg_issue,
    input logic                        ctl_issue,
    input logic                        dma_track_done_valid,
    input logic                        done_queue_ready,
    input logic                        wheel_track_exp_valid,
    input logic                        track_wheel_exp_ready,
    input logic                        track_dma_place_valid,
    input place_job_t                  track_dma_place,
    input logic                        dma_track_place_ready,
    input logic                        track_aggr_nack_valid,
    input nack_t                       track_aggr_nack,
    input logic                        aggr_track_nack_ready,
    input logic                        nack_head_stale,
    input logic                        track_wheel_cmd_valid,
    input wheel_cmd_t                  track_wheel_cmd,
    input logic                        wheel_track_cmd_ready,
    input logic          [WHEEL_W-1:0] wheel_track_slot_now,
    input logic                        issue_ram_read,
    input logic                        pipe_ram_write,
    input logic          [PIPE_STAGES-1:0] pipe_stage_valid,
    input group_t        [PIPE_STAGES-1:0] pipe_stage_group,
    input event_e        [PIPE_STAGES-1:0] pipe_stage_kind,
    input group_update_t               pipe_groups_update,
    input logic                        pipe_seg_retire,
    input logic                        pipe_seg_wait,
    input logic                        pipe_ctl_retire,
    input logic                        pipe_ctl_wait,
    input logic                        pipe_place_lost_push,
    input logic                        track_aggr_sync_valid,
    input logic                        pipe_place_push,
    input logic                        pipe_place_free_valid,
    input mode_e         [ GROUPS-1:0] groups_mode,
    input psn_t          [ GROUPS-1:0] groups_base,
    input psn_t          [ GROUPS-1:0] groups_high,
    input epoch_t        [ GROUPS-1:0] groups_epoch,
    input epoch_t        [ GROUPS-1:0] groups_run,
    input logic          [ GROUPS-1:0] close_pend,
    input logic                        groups_sweep_active,
    input group_t                      groups_sweep_group,
    input logic          [ RANGES-1:0] range_pipe_timer_set,
    input range_state_e  [ RANGES-1:0] range_pipe_state,
    input logic                        pipe_nack_push,
    input nack_t                       pipe_nack,
    input range_update_t               pipe_range_update,
    input expiry_t                     wheel_track_exp,
    input grp_cfg_t      [ GROUPS-1:0] regs_track_grp_cfg,
    input grp_ctl_t      [ GROUPS-1:0] regs_track_grp_ctl,
    input psn_t          [ GROUPS-1:0] ack_pipe_ring_limit,
    input logic          [ GROUPS-1:0][RING_LOG2_W-1:0] ack_pipe_ring_log2
);

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic checks_on = 1'b0;

  // Assertions sample this flop instead of the reset, which the flops of the
  // design take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // INIT
  a_no_segment_before_init :
  assert property (@(posedge clk) disable iff (!checks_on) !track_init_done |-> !track_rx_seg_ready && !track_rx_ctl_ready && !track_wheel_exp_ready);

  // HANDSHAKES
  a_seg_ready_with_valid :
  assert property (@(posedge clk) disable iff (!checks_on) track_rx_seg_ready |-> rx_track_seg_valid);

  a_ctl_ready_with_valid :
  assert property (@(posedge clk) disable iff (!checks_on) track_rx_ctl_ready |-> rx_track_ctl_valid);

  a_exp_ready_with_valid :
  assert property (@(posedge clk) disable iff (!checks_on) track_wheel_exp_ready |-> wheel_track_exp_valid);

  a_place_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      track_dma_place_valid && !dma_track_place_ready |=> track_dma_place_valid && $stable(
      track_dma_place
  ));

  // An offered NACK is only withdrawn when its group's epoch has moved.
  a_nack_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      track_aggr_nack_valid && !aggr_track_nack_ready
      |=> (track_aggr_nack_valid && $stable(track_aggr_nack)) || nack_head_stale);

  a_nack_aligned :
  assert property (@(posedge clk) disable iff (!checks_on)
      track_aggr_nack_valid |-> track_aggr_nack.base[BLOCK_SHIFT-1:0] == '0 && track_aggr_nack.bitmap != '0);

  // The slot of an arm follows the wheel's pointer, so a command is only
  // raised in a cycle the wheel takes it.
  a_wheel_command_taken :
  assert property (@(posedge clk) disable iff (!checks_on) track_wheel_cmd_valid |-> wheel_track_cmd_ready);

  a_arm_ahead_of_now :
  assert property (@(posedge clk) disable iff (!checks_on)
      track_wheel_cmd_valid && track_wheel_cmd.op == WHEEL_ARM |-> track_wheel_cmd.slot != wheel_track_slot_now);

  // PIPELINE
  a_single_port :
  assert property (@(posedge clk) disable iff (!checks_on) !(issue_ram_read && pipe_ram_write));

  for (genvar a = 0; a < PIPE_STAGES; a++) begin : g_stage
    for (genvar b = a + 1; b < PIPE_STAGES; b++) begin : g_other
      a_one_event_per_group :
      assert property (@(posedge clk) disable iff (!checks_on)
          pipe_stage_valid[a] && pipe_stage_valid[b] |-> pipe_stage_group[a] != pipe_stage_group[b]);
    end
  end

  // GROUP STATE
  // The base only moves forward, except when a group opens or joins.
  a_base_forward :
  assert property (@(posedge clk) disable iff (!checks_on)
      pipe_groups_update.valid && pipe_groups_update.base_en && groups_mode[pipe_groups_update.group] == MODE_ACTIVE
      |-> !psn_before(
      pipe_groups_update.base, groups_base[pipe_groups_update.group]
  ));

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    a_high_not_behind_base :
    assert property (@(posedge clk) disable iff (!checks_on)
        groups_mode[g] == MODE_ACTIVE |-> !psn_before(
        groups_high[g], groups_base[g] - 1'b1
    ));

    a_high_inside_window :
    assert property (@(posedge clk) disable iff (!checks_on)
        groups_mode[g] == MODE_ACTIVE && !(groups_sweep_active && groups_sweep_group == group_t'(g))
        |-> psn_t'(groups_high[g] - block_base(
        groups_base[g]
    )) < psn_t'(WINDOW_PSNS) || groups_high[g] == groups_base[g] - 1'b1);

    // The registered ring limit is the consumer PSN plus the ring entries of
    // the cycle before.
    a_limit_follows_consumer :
    assert property (@(posedge clk) disable iff (!checks_on)
        1'b1 |=> (ack_pipe_ring_log2[g] == $past(regs_track_grp_cfg[g].ring_log2))
        && (ack_pipe_ring_limit[g] == $past(regs_track_grp_ctl[g].doorbell_psn
                                            + (psn_t'(1) << regs_track_grp_cfg[g].ring_log2))));

    for (genvar k = 0; k < WINDOW_BLOCKS; k++) begin : g_range
      a_closed_group_idle :
      assert property (@(posedge clk) disable iff (!checks_on)
          groups_mode[g] == MODE_CLOSED |-> range_pipe_state[g*WINDOW_BLOCKS+k] == RANGE_IDLE);
    end
  end

  // EPOCHS
  // The segment at write back is still the queue head, and no other event of
  // its group has changed the epoch since the fetch. A head marked stale is
  // of an old epoch whatever its epoch field says. The mark can set while
  // the head is in the pipeline, when the run count moves at a disable, and
  // the tracker acts on the mark it issued with.
  logic seg_issue_stale_q;
  logic ctl_issue_stale_q;

  always_ff @(posedge clk) begin
    if (seg_issue) begin
      seg_issue_stale_q <= rx_track_seg.stale;
    end
    if (ctl_issue) begin
      ctl_issue_stale_q <= rx_track_ctl.stale;
    end
  end

  a_stale_segment_freed :
  assert property (@(posedge clk) disable iff (!checks_on)
      pipe_seg_retire && rx_track_seg_valid
      && (seg_issue_stale_q || (rx_track_seg.epoch != groups_epoch[rx_track_seg.group]))
      |-> track_rx_seg_ready && pipe_place_free_valid && !pipe_place_push && !pipe_ram_write && !pipe_seg_wait
      && !pipe_groups_update.mode_en && !pipe_groups_update.base_en && !pipe_groups_update.high_en);

  a_stale_control_ignored :
  assert property (@(posedge clk) disable iff (!checks_on)
      pipe_ctl_retire && rx_track_ctl_valid
      && (ctl_issue_stale_q || (rx_track_ctl.epoch != groups_epoch[rx_track_ctl.group]))
      |-> track_rx_ctl_ready && !pipe_ram_write && !pipe_ctl_wait && !pipe_place_lost_push && !pipe_nack_push
      && !track_aggr_sync_valid && !pipe_groups_update.mode_en && !pipe_groups_update.base_en
      && !pipe_groups_update.high_en);

  // The run count leads the epoch exactly while a close waits or is in the
  // pipeline.
  for (genvar g = 0; g < GROUPS; g++) begin : g_run
    logic closing;

    always_comb begin
      closing = close_pend[g];
      for (int s = 0; s < PIPE_STAGES; s++) begin
        closing |= pipe_stage_valid[s] && (pipe_stage_kind[s] == EV_CLOSE) && (pipe_stage_group[s] == group_t'(g));
      end
    end

    a_run_settles :
    assert property (@(posedge clk) disable iff (!checks_on)
        !closing |-> groups_run[g] == groups_epoch[g]);
  end

  a_stale_done_ignored :
  assert property (@(posedge clk) disable iff (!checks_on)
      pipe_stage_valid[PIPE_STAGES-1] && (pipe_stage_kind[PIPE_STAGES-1] == EV_DONE) && pipe_done_stale
      |-> !pipe_ram_write && !pipe_groups_update.mode_en && !pipe_groups_update.base_en
      && !pipe_groups_update.epoch_step && !pipe_groups_update.error_set);

  // A placement or LOST job marked stale is never offered to the host DMA.
  a_stale_job_dropped :
  assert property (@(posedge clk) disable iff (!checks_on) place_load |-> !place_head_stale);

  a_stale_lost_dropped :
  assert property (@(posedge clk) disable iff (!checks_on) lost_load |-> !lost_stale);

  // ARRIVAL ORDER
  // A control event stamped with more segments than were taken has those
  // segments still queued, at most one per receive-buffer slot.
  seg_seq_t ctl_segs_ahead;

  assign ctl_segs_ahead = rx_track_ctl.seg_seq - seg_taken;

  a_ctl_segments_queued :
  assert property (@(posedge clk) disable iff (!checks_on)
      rx_track_ctl_valid && (ctl_segs_ahead != '0)
      |-> rx_track_seg_valid && (ctl_segs_ahead <= seg_seq_t'(BUF_SLOTS)));

  // Checked at issue as well as when taken, because a head that starts a
  // sweep acts before it leaves its queue.
  a_ctl_after_older_segments :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_issue || track_rx_ctl_ready |-> ctl_segs_ahead == '0);

  a_seg_after_older_ctl :
  assert property (@(posedge clk) disable iff (!checks_on)
      seg_issue || track_rx_seg_ready |-> !(rx_track_ctl_valid && (ctl_segs_ahead == '0)));

  // FRAMES TAKEN
  // The count moves with every segment, CONFIRM and SYNC that leaves its
  // queue, in the cycle the frame's effect on the highest PSN shows, and
  // reaches the aggregator one cycle later, or once every group that has
  // just become active has sent its first own ACK.
  a_seg_taken_counts :
  assert property (@(posedge clk) disable iff (!checks_on)
      1'b1 |=> seg_taken == $past(seg_taken + seg_seq_t'(rx_track_seg_valid && track_rx_seg_ready)
                                  + seg_seq_t'(rx_track_ctl_valid && track_rx_ctl_ready)));

  a_seg_seq_after_high :
  assert property (@(posedge clk) disable iff (!checks_on)
      1'b1 |=> track_aggr_seg_seq == $past(ack_first_pending ? track_aggr_seg_seq : seg_taken));

  a_seg_high_when_taken :
  assert property (@(posedge clk) disable iff (!checks_on)
      pipe_seg_retire && pipe_groups_update.high_en |-> track_rx_seg_ready);

  // DONE QUEUE
  a_done_never_refused :
  assert property (@(posedge clk) disable iff (!checks_on) dma_track_done_valid |-> done_queue_ready);

  a_sweep_group_active :
  assert property (@(posedge clk) disable iff (!checks_on)
      groups_sweep_active |-> groups_mode[groups_sweep_group] == MODE_ACTIVE);

  // TIMER LIVENESS
  // A range's timer lives from the arm the wheel takes until a cancel is
  // taken, the range is written IDLE, or its expiry is taken.
  logic         [RANGES-1:0]              timer_live_q;
  logic         [RANGES-1:0][WHEEL_W-1:0] timer_slot_q;
  logic         [RANGES-1:0]              range_killed;
  range_index_t                           cmd_index;
  range_index_t                           exp_index;
  logic                                   cmd_taken;
  logic                                   exp_live;
  logic         [PIPE_STAGES-1:0]         exp_ok_q;
  range_index_t [PIPE_STAGES-1:0]         exp_index_q;

  assign cmd_index = {track_wheel_cmd.group, track_wheel_cmd.block};
  assign exp_index = {wheel_track_exp.group, wheel_track_exp.block};
  assign cmd_taken = track_wheel_cmd_valid && wheel_track_cmd_ready;

  always_comb begin
    for (int r = 0; r < RANGES; r++) begin
      range_killed[r] = (cmd_taken && (track_wheel_cmd.op == WHEEL_CANCEL) && (cmd_index == range_index_t'(r)))
          || (pipe_range_update.valid && (pipe_range_update.group == group_t'(r / WINDOW_BLOCKS))
              && pipe_range_update.state_en[r%WINDOW_BLOCKS]
              && (pipe_range_update.state[r%WINDOW_BLOCKS] == RANGE_IDLE));
    end
  end

  assign exp_live = wheel_track_exp_valid && track_wheel_exp_ready && timer_live_q[exp_index]
      && !range_killed[exp_index] && (wheel_track_exp.slot == timer_slot_q[exp_index]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_live_q <= '0;
      exp_ok_q     <= '0;
    end else begin
      for (int r = 0; r < RANGES; r++) begin
        if (cmd_taken && (track_wheel_cmd.op == WHEEL_ARM) && (cmd_index == range_index_t'(r))) begin
          timer_live_q[r] <= 1'b1;
        end else if (range_killed[r] || (exp_live && (exp_index == range_index_t'(r)))) begin
          timer_live_q[r] <= 1'b0;
        end
      end
      exp_ok_q[0] <= exp_live;
      for (int s = 1; s < PIPE_STAGES; s++) begin
        exp_ok_q[s] <= exp_ok_q[s-1] && !range_killed[exp_index_q[s-1]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_taken && (track_wheel_cmd.op == WHEEL_ARM)) begin
      timer_slot_q[cmd_index] <= track_wheel_cmd.slot;
    end
    exp_index_q <= {exp_index_q[PIPE_STAGES-2:0], exp_index};
  end

  // CANCELLATION
  a_nack_from_live_timer :
  assert property (@(posedge clk) disable iff (!checks_on)
      pipe_nack_push |-> exp_ok_q[PIPE_STAGES-1]
      && (exp_index_q[PIPE_STAGES-1] == {pipe_nack.group, block_idx(pipe_nack.base)}));

endmodule
