// Receive tracker: accepts or discards segments, tracks losses and raises NACKs.
module sal_tracker
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  gcfg_t                 regs_track_gcfg,
    input  grp_cfg_t [GROUPS-1:0] regs_track_grp_cfg,
    input  grp_ctl_t [GROUPS-1:0] regs_track_grp_ctl,
    input  logic     [GROUPS-1:0] regs_track_grp_open,
    input  logic     [GROUPS-1:0] regs_track_grp_close,
    output logic                  track_init_done,

    // FRAME RECEIVER
    input  logic                   rx_track_seg_valid,
    input  rx_seg_t                rx_track_seg,
    output logic                   track_rx_seg_ready,
    input  logic                   rx_track_ctl_valid,
    input  ctl_evt_t               rx_track_ctl,
    output logic                   track_rx_ctl_ready,
    output logic                   track_rx_free_valid,
    output buf_slot_t              track_rx_free_slot,
    output epoch_t    [GROUPS-1:0] track_rx_epoch,

    // HOST DMA
    output logic        track_dma_place_valid,
    output place_job_t  track_dma_place,
    input  logic        dma_track_place_ready,
    input  logic        dma_track_done_valid,
    input  place_done_t dma_track_done,
    input  logic        dma_track_error_valid,
    input  group_t      dma_track_error_group,

    // TIMER WHEEL
    output logic                     track_wheel_cmd_valid,
    output wheel_cmd_t               track_wheel_cmd,
    input  logic                     wheel_track_cmd_ready,
    input  logic       [WHEEL_W-1:0] wheel_track_slot_now,
    input  logic                     wheel_track_exp_valid,
    input  expiry_t                  wheel_track_exp,
    output logic                     track_wheel_exp_ready,

    // AGGREGATOR
    output logic                    track_aggr_ack_valid,
    output group_psn_t              track_aggr_ack,
    output logic                    track_aggr_nack_valid,
    output nack_t                   track_aggr_nack,
    input  logic                    aggr_track_nack_ready,
    output psn_t       [GROUPS-1:0] track_aggr_highest,
    output logic                    track_aggr_data_valid,
    output group_t                  track_aggr_data_group,
    output logic                    track_aggr_data_last,
    output logic                    track_aggr_sync_valid,
    output group_t                  track_aggr_sync_group,
    output seg_seq_t                track_aggr_seg_seq,

    // REGISTERS
    output psn_t [    GROUPS-1:0] track_regs_base,
    output logic [    GROUPS-1:0] track_regs_disable_done,
    output logic [    GROUPS-1:0] track_regs_error,
    output logic [     STATS-1:0] track_regs_stat,
    output logic [IRQ_CAUSES-1:0] track_regs_irq
);

  // GROUP STATE
  mode_e [GROUPS-1:0] groups_mode;
  psn_t [GROUPS-1:0] groups_base;
  psn_t [GROUPS-1:0] groups_high;
  epoch_t [GROUPS-1:0] groups_epoch;
  epoch_t [GROUPS-1:0] groups_run;
  logic [GROUPS-1:0] groups_run_low;
  logic [GROUPS-1:0] groups_closing;
  logic [GROUPS-1:0] groups_error;
  block_mask_t [GROUPS-1:0] groups_live;
  prefix_t [GROUPS-1:0][WINDOW_BLOCKS-1:0] groups_prefix;
  logic groups_sweep_active;
  group_t groups_sweep_group;
  psn_t groups_sweep_target;

  // PENDING RANGES
  range_state_e [RANGES-1:0] range_pipe_state;
  logic [RANGES-1:0] range_pipe_timer_set;
  logic [RANGES-1:0][WHEEL_W-1:0] range_pipe_slot;
  logic [GROUPS-1:0] range_pipe_busy;
  logic [$clog2(WORK_DEPTH+1)-1:0] range_pipe_work_count;

  // PLACEMENT
  logic [$clog2(PLACE_DEPTH+1)-1:0] place_pipe_count;
  logic [$clog2(LOST_DEPTH+1)-1:0] place_pipe_lost_count;
  logic [GROUPS-1:0] place_groups_idle;
  logic place_stat_lost;

  // RING LIMIT
  psn_t [GROUPS-1:0] ack_pipe_ring_limit;
  logic [GROUPS-1:0][RING_LOG2_W-1:0] ack_pipe_ring_log2;

  // PIPELINE
  logic issue_valid;
  event_t issue_event;
  logic issue_ram_read;
  logic issue_done_pop;
  seg_seq_t frames_taken_q;
  logic ack_first_pending;
  range_index_t issue_ram_addr;
  logic [PIPE_STAGES-1:0] pipe_stage_valid;
  event_e [PIPE_STAGES-1:0] pipe_stage_kind;
  group_t [PIPE_STAGES-1:0] pipe_stage_group;
  logic pipe_seg_retire;
  logic pipe_ctl_retire;
  logic pipe_seg_wait;
  logic pipe_ctl_wait;
  logic pipe_ram_write;
  range_index_t pipe_ram_addr;
  logic [STATE_W-1:0] pipe_ram_wdata;
  group_update_t pipe_groups_update;
  range_update_t pipe_range_update;
  logic pipe_range_work_valid;
  wheel_work_t pipe_range_work;
  logic pipe_place_push;
  place_job_t pipe_place_job;
  logic pipe_place_lost_push;
  lost_req_t pipe_place_lost;
  logic pipe_place_free_valid;
  buf_slot_t pipe_place_free_slot;
  logic pipe_nack_push;
  nack_t pipe_nack;
  logic [STATS-1:0] pipe_stat;
  logic [$clog2(NACK_DEPTH+1)-1:0] nack_count;
  nack_entry_t nack_in;
  nack_entry_t nack_head;
  logic nack_head_valid;
  logic nack_head_marked;
  logic nack_head_stale;
  logic nack_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic nack_in_ready;  // space reserved at issue
  /* verilator lint_on UNUSEDSIGNAL */

  // STATE RAM
  logic init_active_q;
  range_index_t init_addr_q;
  logic ram_req;
  logic ram_we;
  range_index_t ram_addr;
  logic [STATE_W-1:0] ram_wdata;
  logic [STATE_W-1:0] ram_rdata;

  // INIT SWEEP
  // Every word is cleared once after reset, although a word is only read
  // once its block is marked live.
  sal_reg #(
      .RESET_VALUE(1'b1)
  ) u_init_active (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_active_q && (init_addr_q == range_index_t'(RANGES - 1))),
      .d    (1'b0),
      .q    (init_active_q)
  );

  sal_reg #(
      .WIDTH(RANGE_W)
  ) u_init_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_active_q),
      .d    (init_addr_q + 1'b1),
      .q    (init_addr_q)
  );

  assign track_init_done = !init_active_q;

  assign ram_req = init_active_q || pipe_ram_write || issue_ram_read;
  assign ram_we = init_active_q || pipe_ram_write;
  assign ram_addr = init_active_q ? init_addr_q : (pipe_ram_write ? pipe_ram_addr : issue_ram_addr);
  assign ram_wdata = init_active_q ? '0 : pipe_ram_wdata;

  sal_ram_1p #(
      .WORDS(RANGES),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask('1),
      .rdata(ram_rdata)
  );

  // ISSUE
  sal_tracker_issue u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (track_init_done),
      .rx_track_seg_valid   (rx_track_seg_valid),
      .rx_track_seg         (rx_track_seg),
      .rx_track_ctl_valid   (rx_track_ctl_valid),
      .rx_track_ctl         (rx_track_ctl),
      .frames_taken         (frames_taken_q),
      .wheel_track_exp_valid(wheel_track_exp_valid),
      .wheel_track_exp      (wheel_track_exp),
      .track_wheel_exp_ready(track_wheel_exp_ready),
      .dma_track_done_valid (dma_track_done_valid),
      .dma_track_done       (dma_track_done),
      .groups_run_low       (groups_run_low),
      .dma_track_error_valid(dma_track_error_valid),
      .dma_track_error_group(dma_track_error_group),
      .regs_track_grp_open  (regs_track_grp_open),
      .regs_track_grp_close (regs_track_grp_close),
      .groups_mode          (groups_mode),
      .groups_base          (groups_base),
      .groups_sweep_active  (groups_sweep_active),
      .groups_sweep_group   (groups_sweep_group),
      .range_pipe_busy      (range_pipe_busy),
      .place_pipe_count     (place_pipe_count),
      .place_pipe_lost_count(place_pipe_lost_count),
      .nack_count           (nack_count),
      .range_pipe_work_count(range_pipe_work_count),
      .pipe_stage_valid     (pipe_stage_valid),
      .pipe_stage_kind      (pipe_stage_kind),
      .pipe_stage_group     (pipe_stage_group),
      .pipe_ram_write       (pipe_ram_write),
      .pipe_seg_retire      (pipe_seg_retire),
      .pipe_ctl_retire      (pipe_ctl_retire),
      .pipe_seg_wait        (pipe_seg_wait),
      .pipe_ctl_wait        (pipe_ctl_wait),
      .issue_valid          (issue_valid),
      .issue_event          (issue_event),
      .issue_done_pop       (issue_done_pop),
      .issue_ram_read       (issue_ram_read),
      .issue_ram_addr       (issue_ram_addr)
  );

  // PIPELINE
  sal_tracker_pipe u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_track_grp_ctl   (regs_track_grp_ctl),
      .ack_pipe_ring_limit  (ack_pipe_ring_limit),
      .ack_pipe_ring_log2   (ack_pipe_ring_log2),
      .issue_valid          (issue_valid),
      .issue_event          (issue_event),
      .ram_pipe_rdata       (ram_rdata),
      .pipe_stage_valid     (pipe_stage_valid),
      .pipe_stage_kind      (pipe_stage_kind),
      .pipe_stage_group     (pipe_stage_group),
      .pipe_seg_retire      (pipe_seg_retire),
      .pipe_ctl_retire      (pipe_ctl_retire),
      .pipe_seg_wait        (pipe_seg_wait),
      .pipe_ctl_wait        (pipe_ctl_wait),
      .groups_mode          (groups_mode),
      .groups_base          (groups_base),
      .groups_high          (groups_high),
      .groups_epoch         (groups_epoch),
      .groups_live          (groups_live),
      .groups_prefix        (groups_prefix),
      .groups_sweep_active  (groups_sweep_active),
      .groups_sweep_group   (groups_sweep_group),
      .groups_sweep_target  (groups_sweep_target),
      .range_pipe_state     (range_pipe_state),
      .range_pipe_timer_set (range_pipe_timer_set),
      .range_pipe_slot      (range_pipe_slot),
      .pipe_ram_write       (pipe_ram_write),
      .pipe_ram_addr        (pipe_ram_addr),
      .pipe_ram_wdata       (pipe_ram_wdata),
      .pipe_groups_update   (pipe_groups_update),
      .pipe_range_update    (pipe_range_update),
      .pipe_range_work_valid(pipe_range_work_valid),
      .pipe_range_work      (pipe_range_work),
      .pipe_place_push      (pipe_place_push),
      .pipe_place_job       (pipe_place_job),
      .pipe_place_lost_push (pipe_place_lost_push),
      .pipe_place_lost      (pipe_place_lost),
      .pipe_place_free_valid(pipe_place_free_valid),
      .pipe_place_free_slot (pipe_place_free_slot),
      .pipe_nack_push       (pipe_nack_push),
      .pipe_nack            (pipe_nack),
      .track_rx_seg_ready   (track_rx_seg_ready),
      .track_rx_ctl_ready   (track_rx_ctl_ready),
      .track_aggr_data_valid(track_aggr_data_valid),
      .track_aggr_data_group(track_aggr_data_group),
      .track_aggr_data_last (track_aggr_data_last),
      .track_aggr_sync_valid(track_aggr_sync_valid),
      .track_aggr_sync_group(track_aggr_sync_group),
      .pipe_stat            (pipe_stat)
  );

  // GROUP STATE
  sal_tracker_groups u_groups (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_groups_close  (regs_track_grp_close),
      .pipe_groups_update (pipe_groups_update),
      .groups_mode        (groups_mode),
      .groups_base        (groups_base),
      .groups_high        (groups_high),
      .groups_epoch       (groups_epoch),
      .groups_run         (groups_run),
      .groups_error       (groups_error),
      .groups_live        (groups_live),
      .groups_prefix      (groups_prefix),
      .groups_sweep_active(groups_sweep_active),
      .groups_sweep_group (groups_sweep_group),
      .groups_sweep_target(groups_sweep_target)
  );

  // PENDING RANGES
  sal_tracker_range u_range (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_range_gcfg      (regs_track_gcfg),
      .regs_range_grp_cfg   (regs_track_grp_cfg),
      .pipe_range_update    (pipe_range_update),
      .pipe_range_work_valid(pipe_range_work_valid),
      .pipe_range_work      (pipe_range_work),
      .range_pipe_work_count(range_pipe_work_count),
      .range_pipe_state     (range_pipe_state),
      .range_pipe_timer_set (range_pipe_timer_set),
      .range_pipe_slot      (range_pipe_slot),
      .range_pipe_busy      (range_pipe_busy),
      .track_wheel_cmd_valid(track_wheel_cmd_valid),
      .track_wheel_cmd      (track_wheel_cmd),
      .wheel_track_cmd_ready(wheel_track_cmd_ready),
      .wheel_track_slot_now (wheel_track_slot_now)
  );

  // PLACEMENT
  sal_tracker_place u_place (
      .clk                  (clk),
      .rst_n                (rst_n),
      .groups_run           (groups_run),
      .pipe_place_push      (pipe_place_push),
      .pipe_place_job       (pipe_place_job),
      .pipe_place_lost_push (pipe_place_lost_push),
      .pipe_place_lost      (pipe_place_lost),
      .pipe_place_free_valid(pipe_place_free_valid),
      .pipe_place_free_slot (pipe_place_free_slot),
      .place_pipe_count     (place_pipe_count),
      .place_pipe_lost_count(place_pipe_lost_count),
      .place_groups_idle    (place_groups_idle),
      .place_stat_lost      (place_stat_lost),
      .track_dma_place_valid(track_dma_place_valid),
      .track_dma_place      (track_dma_place),
      .dma_track_place_ready(dma_track_place_ready),
      .dma_track_done_valid (dma_track_done_valid),
      .dma_track_done       (dma_track_done),
      .issue_done_pop       (issue_done_pop),
      .track_rx_free_valid  (track_rx_free_valid),
      .track_rx_free_slot   (track_rx_free_slot)
  );

  // OWN ACK
  sal_tracker_ack u_ack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_ack_grp_cfg    (regs_track_grp_cfg),
      .regs_ack_grp_ctl    (regs_track_grp_ctl),
      .groups_mode         (groups_mode),
      .groups_base         (groups_base),
      .groups_closing      (groups_closing),
      .track_aggr_ack_valid(track_aggr_ack_valid),
      .track_aggr_ack      (track_aggr_ack),
      .ack_first_pending   (ack_first_pending),
      .ack_pipe_ring_limit (ack_pipe_ring_limit),
      .ack_pipe_ring_log2  (ack_pipe_ring_log2)
  );

  // NACKS
  // A NACK that waits while its group is closed, or stopped, leaves the queue
  // at the head without being offered, so no later run of the group sends
  // it. An offered NACK is withdrawn in the cycle the run count moves. The
  // entry takes the epoch, which lags the run count while a close waits, so
  // a NACK decided before the tracker handles the close is stale at once.
  always_comb begin
    nack_in.group  = pipe_nack.group;
    nack_in.epoch  = groups_epoch[pipe_nack.group];
    nack_in.base   = pipe_nack.base;
    nack_in.bitmap = pipe_nack.bitmap;
  end

  sal_fifo_stale #(
      .ENTRY_T(nack_entry_t),
      .DEPTH  (NACK_DEPTH)
  ) u_nack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .epoch_low(groups_run_low),
      .in_valid (pipe_nack_push),
      .in_ready (nack_in_ready),
      .in_data  (nack_in),
      .in_stale (1'b0),
      .out_valid(nack_head_valid),
      .out_ready(nack_pop),
      .out_data (nack_head),
      .out_stale(nack_head_marked),
      .count    (nack_count)
  );

  assign nack_head_stale = nack_head_marked || (nack_head.epoch != groups_run[nack_head.group]);
  assign nack_pop = nack_head_valid && (nack_head_stale || aggr_track_nack_ready);
  assign track_aggr_nack_valid = nack_head_valid && !nack_head_stale;

  always_comb begin
    track_aggr_nack.group  = nack_head.group;
    track_aggr_nack.base   = nack_head.base;
    track_aggr_nack.bitmap = nack_head.bitmap;
  end

  // STATUS
  for (genvar g = 0; g < GROUPS; g++) begin : g_run_low
    assign groups_run_low[g] = groups_run[g][0];
    assign groups_closing[g] = groups_run[g] != groups_epoch[g];
  end

  assign track_aggr_highest = groups_high;
  assign track_rx_epoch     = groups_run;
  assign track_regs_base    = groups_base;
  assign track_regs_error   = groups_error;

  for (genvar g = 0; g < GROUPS; g++) begin : g_disable_done
    assign track_regs_disable_done[g] = (groups_mode[g] == MODE_CLOSED) && place_groups_idle[g];
  end

  always_comb begin
    track_regs_stat          = pipe_stat;
    track_regs_stat[ST_LOST] = place_stat_lost;
  end

  assign track_regs_irq = '0;

  // FRAMES TAKEN
  // Segments, CONFIRMs and SYNCs alike, each as it leaves its queue. Only one
  // event writes back in a cycle.
  sal_reg #(
      .WIDTH(SEG_SEQ_W)
  ) u_frames_taken (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((rx_track_seg_valid && track_rx_seg_ready) || (rx_track_ctl_valid && track_rx_ctl_ready)),
      .d    (frames_taken_q + 1'b1),
      .q    (frames_taken_q)
  );

  // The aggregator compares with its own registered copy of h + 1, so the
  // count it sees moves one cycle after the highest PSN. It also waits while
  // a group that has just joined or opened has not sent its first own ACK,
  // so a child ACK behind the joining frame finds the node's base.
  sal_reg #(
      .WIDTH(SEG_SEQ_W)
  ) u_seg_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((frames_taken_q != track_aggr_seg_seq) && !ack_first_pending),
      .d    (frames_taken_q),
      .q    (track_aggr_seg_seq)
  );

endmodule
