// Read-modify-write pipeline of the receive tracker: fetch, classify, decide, write back.
module sal_tracker_pipe
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input grp_ctl_t [GROUPS-1:0]                  regs_track_grp_ctl,
    input psn_t     [GROUPS-1:0]                  ack_pipe_ring_limit,
    input logic     [GROUPS-1:0][RING_LOG2_W-1:0] ack_pipe_ring_log2,

    // ISSUE
    input  logic                     issue_valid,
    input  event_t                   issue_event,
    input  logic   [    STATE_W-1:0] ram_pipe_rdata,
    output logic   [PIPE_STAGES-1:0] pipe_stage_valid,
    output event_e [PIPE_STAGES-1:0] pipe_stage_kind,
    output group_t [PIPE_STAGES-1:0] pipe_stage_group,
    output logic                     pipe_seg_retire,
    output logic                     pipe_ctl_retire,
    output logic                     pipe_seg_wait,
    output logic                     pipe_ctl_wait,

    // STATE
    input mode_e        [GROUPS-1:0]                    groups_mode,
    input psn_t         [GROUPS-1:0]                    groups_base,
    input psn_t         [GROUPS-1:0]                    groups_high,
    input epoch_t       [GROUPS-1:0]                    groups_epoch,
    input block_mask_t  [GROUPS-1:0]                    groups_live,
    input prefix_t      [GROUPS-1:0][WINDOW_BLOCKS-1:0] groups_prefix,
    input logic                                         groups_sweep_active,
    input group_t                                       groups_sweep_group,
    input psn_t                                         groups_sweep_target,
    input range_state_e [RANGES-1:0]                    range_pipe_state,
    input logic         [RANGES-1:0]                    range_pipe_timer_set,
    input logic         [RANGES-1:0][      WHEEL_W-1:0] range_pipe_slot,

    // WRITE BACK
    output logic                        pipe_ram_write,
    output range_index_t                pipe_ram_addr,
    output logic          [STATE_W-1:0] pipe_ram_wdata,
    output group_update_t               pipe_groups_update,
    output range_update_t               pipe_range_update,
    output logic                        pipe_range_work_valid,
    output wheel_work_t                 pipe_range_work,
    output logic                        pipe_place_push,
    output place_job_t                  pipe_place_job,
    output logic                        pipe_place_lost_push,
    output lost_req_t                   pipe_place_lost,
    output logic                        pipe_place_free_valid,
    output buf_slot_t                   pipe_place_free_slot,
    output logic                        pipe_nack_push,
    output nack_t                       pipe_nack,
    output logic                        track_rx_seg_ready,
    output logic                        track_rx_ctl_ready,
    output logic                        track_aggr_data_valid,
    output group_t                      track_aggr_data_group,
    output logic                        track_aggr_data_last,
    output logic                        track_aggr_sync_valid,
    output group_t                      track_aggr_sync_group,
    output logic          [  STATS-1:0] pipe_stat
);

  logic        s1_valid_q;
  event_t      s1_q;
  fetched_t    s2_d;
  logic        s2_valid_q;
  fetched_t    s2_q;
  classified_t s3_d;
  logic        s3_valid_q;
  classified_t s3_q;
  decided_t    s4_d;
  logic        s4_valid_q;
  decided_t    s4_q;

  // STAGE 1: FETCH
  // The RAM word read at issue arrives here, and the group's state is copied
  // beside it.
  sal_reg u_s1_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (issue_valid || s1_valid_q),
      .d    (issue_valid),
      .q    (s1_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(event_t))
  ) u_s1 (
      .clk(clk),
      .en (issue_valid),
      .d  (issue_event),
      .q  (s1_q)
  );

  always_comb begin
    group_t       group;
    range_index_t index;
    logic         is_sync;

    group = s1_q.group;
    index = {group, s1_q.block};
    is_sync = (s1_q.kind == EV_CTL) && (s1_q.opcode == OP_SYNC);

    s2_d = '0;
    s2_d.ev = s1_q;
    s2_d.target = is_sync ? psn_diff(s1_q.psn, psn_t'(1)) : s1_q.psn;
    // Taken from the frame's PSN, so that it does not wait for the SYNC's PSN - 1
    s2_d.released = {
      s1_q.psn[PSN_W-1:BLOCK_SHIFT] - block_num_t'(SWEEP_LEAD_BLOCKS)
                                    - block_num_t'(is_sync && (s1_q.psn[BLOCK_SHIFT-1:0] == '0)),
      {BLOCK_SHIFT{1'b0}}
    };
    s2_d.state.mode = groups_mode[group];
    s2_d.state.base = groups_base[group];
    s2_d.state.high = groups_high[group];
    s2_d.state.epoch = groups_epoch[group];
    s2_d.state.live = groups_live[group];
    s2_d.state.prefix = groups_prefix[group];
    s2_d.state.sweep_mine = groups_sweep_active && (groups_sweep_group == group);
    s2_d.state.sweep_target = groups_sweep_target;
    s2_d.state.ring_limit = ack_pipe_ring_limit[group];
    s2_d.state.ring_log2 = ack_pipe_ring_log2[group];
    s2_d.state.start_psn = regs_track_grp_ctl[group].start_psn;
    s2_d.state.join_mode = regs_track_grp_ctl[group].join_mode;
    s2_d.window_end = psn_sum(block_base(groups_base[group]), psn_t'(WINDOW_PSNS - 1));
    s2_d.limit_offset = psn_diff(ack_pipe_ring_limit[group], block_base(groups_base[group]));
    // The landing search takes its own copy of the base's slot, to split the
    // fan-out of the base register in the classify stage.
    s2_d.land_slot = block_idx(groups_base[group]);
    for (int j = 0; j < WINDOW_BLOCKS; j++) begin
      s2_d.state.idle_or_wait[j] = range_pipe_state[{group, block_idx_t'(j)}] inside {RANGE_IDLE, RANGE_WAIT};
      s2_d.state.non_idle[j] = range_pipe_state[{group, block_idx_t'(j)}] != RANGE_IDLE;
    end
    s2_d.state.timer_match = (range_pipe_state[index] != RANGE_IDLE) && range_pipe_timer_set[index]
                             && (range_pipe_slot[index] == s1_q.slot);

    // State bits of a block that is not in the window yet read as zero.
    if (groups_live[group][s1_q.block]) begin
      {s2_d.done, s2_d.seen} = ram_pipe_rdata;
    end
  end

  // STAGE 2: CLASSIFY
  sal_reg u_s2_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s1_valid_q || s2_valid_q),
      .d    (s1_valid_q),
      .q    (s2_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(fetched_t))
  ) u_s2 (
      .clk(clk),
      .en (s1_valid_q),
      .d  (s2_d),
      .q  (s2_q)
  );

  sal_tracker_classify u_classify (
      .fetched   (s2_q),
      .classified(s3_d)
  );

  // STAGE 3: DECIDE
  sal_reg u_s3_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s2_valid_q || s3_valid_q),
      .d    (s2_valid_q),
      .q    (s3_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(classified_t))
  ) u_s3 (
      .clk(clk),
      .en (s2_valid_q),
      .d  (s3_d),
      .q  (s3_q)
  );

  sal_tracker_decide u_decide (
      .classified(s3_q),
      .decided   (s4_d)
  );

  // STAGE 4: WRITE BACK
  sal_reg u_s4_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s3_valid_q || s4_valid_q),
      .d    (s3_valid_q),
      .q    (s4_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(decided_t))
  ) u_s4 (
      .clk(clk),
      .en (s3_valid_q),
      .d  (s4_d),
      .q  (s4_q)
  );

  // APPLY
  logic sweep_start;

  // The sweep is started here rather than when decided, because an event
  // ahead of this one may have just taken it.
  assign sweep_start = s4_valid_q && s4_q.want_sweep && !groups_sweep_active;

  // The highest PSN seen never falls behind the base. High is before base - 1
  // when base - high lies in [2, 2^23], that is when high is before base and
  // base is not high + 1, or when base is high + 2^23. Base is high + 1 when
  // the bits that differ form a low mask whose top bit is the lowest zero of
  // high, or when high is all ones and base is zero. No test waits for a
  // carry chain, because the result selects 384 group flops.
  function automatic logic high_trails(input psn_t base, input psn_t high);
    psn_t differ;
    logic earlier;
    logic next;
    logic opposite;
    differ = base ^ high;
    earlier = psn_earlier(high, base);
    next     = ((differ != '0) && (((differ >> 1) & ~differ) == '0) &&
                ((high & differ) == (differ >> 1))) || ((&high) && (base == '0));
    opposite = base == {~high[PSN_W-1], high[PSN_W-2:0]};
    return (earlier && !next) || opposite;
  endfunction

  always_comb begin
    pipe_groups_update = s4_q.update;
    pipe_groups_update.valid = s4_valid_q;
    pipe_groups_update.sweep_start = sweep_start;
    if (s4_q.update.base_en && high_trails(s4_q.update.base, s4_q.update.high)) begin
      pipe_groups_update.high_en = 1'b1;
      pipe_groups_update.high    = psn_diff(s4_q.update.base, psn_t'(1));
    end
  end

  always_comb begin
    pipe_range_update       = s4_q.range;
    pipe_range_update.valid = s4_valid_q;
  end

  assign pipe_range_work_valid = s4_valid_q && s4_q.work_valid;
  assign pipe_range_work       = s4_q.work;
  assign pipe_ram_write        = s4_valid_q && s4_q.ram_write;
  assign pipe_ram_addr         = {s4_q.ev.group, s4_q.ev.block};
  assign pipe_ram_wdata        = s4_q.ram_wdata;
  assign pipe_place_push       = s4_valid_q && s4_q.place_push;
  assign pipe_place_job        = s4_q.place;
  assign pipe_place_lost_push  = s4_valid_q && s4_q.lost_push;
  assign pipe_place_lost       = s4_q.lost;
  assign pipe_place_free_valid = s4_valid_q && s4_q.free;
  assign pipe_place_free_slot  = s4_q.ev.buf_slot;
  assign pipe_nack_push        = s4_valid_q && s4_q.nack_push;
  assign pipe_nack             = s4_q.nack;

  assign track_rx_seg_ready    = s4_valid_q && (s4_q.ev.kind == EV_SEG) && s4_q.retire;
  assign track_rx_ctl_ready    = s4_valid_q && (s4_q.ev.kind == EV_CTL) && s4_q.retire;
  assign pipe_seg_retire       = s4_valid_q && (s4_q.ev.kind == EV_SEG);
  assign pipe_ctl_retire       = s4_valid_q && (s4_q.ev.kind == EV_CTL);
  assign pipe_seg_wait         = s4_valid_q && (s4_q.ev.kind == EV_SEG) && s4_q.want_sweep;
  assign pipe_ctl_wait         = s4_valid_q && (s4_q.ev.kind == EV_CTL) && s4_q.want_sweep;

  assign track_aggr_data_valid = s4_valid_q && s4_q.data_pulse;
  assign track_aggr_data_group = s4_q.ev.group;
  assign track_aggr_data_last  = s4_q.ev.flags.last;
  assign track_aggr_sync_valid = s4_valid_q && s4_q.sync_pulse;
  assign track_aggr_sync_group = s4_q.ev.group;

  always_comb begin
    pipe_stat                   = '0;
    pipe_stat[ST_DUPLICATE]     = s4_valid_q && s4_q.stat_duplicate;
    pipe_stat[ST_RING_FULL]     = s4_valid_q && s4_q.stat_ring_full;
    pipe_stat[ST_UNALIGNED]     = s4_valid_q && s4_q.stat_unaligned;
    pipe_stat[ST_OUT_OF_WINDOW] = s4_valid_q && s4_q.stat_out_of_window;
  end

  // STAGES IN FLIGHT
  assign pipe_stage_valid = {s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q};
  assign pipe_stage_kind  = {s4_q.ev.kind, s3_q.ev.kind, s2_q.ev.kind, s1_q.kind};
  assign pipe_stage_group = {s4_q.ev.group, s3_q.ev.group, s2_q.ev.group, s1_q.group};

endmodule
