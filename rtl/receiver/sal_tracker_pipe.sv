// Read-modify-write pipeline of the receive tracker: RAM read, classify, decide, write back.
module sal_tracker_pipe
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input grp_ctl_t [GROUPS-1:0] regs_track_grp_ctl,
    input psn_t     [GROUPS-1:0] ack_pipe_ring_limit,
    input logic     [GROUPS-1:0][RING_LOG2_W-1:0] ack_pipe_ring_log2,

    // ISSUE
    input  logic                 issue_valid,
    input  event_t               issue_event,
    input  logic   [STATE_W-1:0] ram_pipe_rdata,
    output logic   [        2:0] pipe_stage_valid,
    output event_e [        2:0] pipe_stage_kind,
    output group_t [        2:0] pipe_stage_group,
    output logic                 pipe_seg_retire,
    output logic                 pipe_ctl_retire,
    output logic                 pipe_seg_wait,
    output logic                 pipe_ctl_wait,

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

  localparam int unsigned BLOCK_NUM_W = PSN_W - BLOCK_SHIFT;
  localparam int unsigned REL_W = WINDOW_W + 1;  // 0 to 512
  localparam prefix_t FULL_BLOCK = prefix_t'(BLOCK_PSNS);

  typedef logic [BLOCK_NUM_W-1:0] block_num_t;
  typedef logic [REL_W-1:0] rel_t;

  // Classified event, as the decide stage sees it
  typedef struct packed {
    event_t     ev;
    bitmap_t    seen;
    bitmap_t    done;
    block_idx_t block;
    block_idx_t position;      // block position in the window
    block_num_t window_block;  // block number of floor64(base)
    psn_t       base;
    psn_t       high;
    psn_t       target;        // segment PSN, or SYNC PSN - 1
    rel_t       target_rel;    // target - floor64(base) inside the window
    rel_t       high_rel;      // high + 1 - floor64(base)
    logic       before_base;
    logic       in_window;
    logic       after_high;
    logic       ring_full;     // target at or beyond the ring limit
    prefix_t    ring_cut;
    logic       sweep_wanted;  // base before the sweep bound
    psn_t       sweep_bound;   // floor64(target) - 448, or the ring limit if that is before
    logic       sync_raise;    // highest PSN before the SYNC bound
    psn_t       sync_high;     // SYNC bound: target, window end or ring limit - 1
    rel_t       sync_rel;
    mode_e      mode;
    logic       epoch_ok;
    logic       timer_match;
  } classified_t;

  // Decided event, applied at write back
  typedef struct packed {
    event_t             ev;
    logic               ram_write;
    logic [STATE_W-1:0] ram_wdata;
    group_update_t      update;
    range_update_t      range;
    logic               work_valid;
    wheel_work_t        work;
    logic               place_push;
    place_job_t         place;
    logic               lost_push;
    lost_req_t          lost;
    logic               free;
    logic               nack_push;
    nack_t              nack;
    logic               stat_duplicate;
    logic               stat_ring_full;
    logic               stat_out_of_window;
    logic               stat_unaligned;
    logic               want_sweep;
    logic               data_pulse;
    logic               sync_pulse;
    logic               retire;
  } decided_t;

  logic        s1_valid_q;
  event_t      s1_q;
  logic        s2_valid_q;
  classified_t s2_q;
  classified_t s2_d;
  logic        s3_valid_q;
  decided_t    s3_q;
  decided_t    s3_d;

  // STAGE 1: RAM READ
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

  // CLASSIFY
  always_comb begin
    group_t                 s1_group;
    psn_t                   base;
    psn_t                   high;
    psn_t                   window_start;
    psn_t                   window_end;
    psn_t                   target;
    psn_t                   rel;
    psn_t                   ring_limit;
    logic [RING_LOG2_W-1:0] ring_log2;
    psn_t                   limit_last;
    psn_t                   limit_ahead;
    psn_t                   released;
    psn_t                   block_start;
    psn_t                   limit_rel;
    logic                   unlimited;
    logic                   end_full;
    logic                   released_full;
    logic                   is_sync;
    range_index_t           index;
    range_state_e           state;

    s1_group = s1_q.group;
    base = groups_base[s1_group];
    high = groups_high[s1_group];
    window_start = block_base(base);
    window_end = window_start + psn_t'(WINDOW_PSNS - 1);
    is_sync = (s1_q.kind == EV_CTL) && (s1_q.opcode == OP_SYNC);
    target = is_sync ? s1_q.psn - 1'b1 : s1_q.psn;
    rel = target - window_start;
    ring_limit = ack_pipe_ring_limit[s1_group];
    ring_log2 = ack_pipe_ring_log2[s1_group];
    unlimited = ring_log2 >= RING_LOG2_W'(RING_LOG2_MAX);
    limit_last = ring_limit - 1'b1;
    // floor64(target) - 448, taken from the frame's PSN so that it does not
    // wait for the SYNC's PSN - 1
    released = {
      s1_q.psn[PSN_W-1:BLOCK_SHIFT] - BLOCK_NUM_W'(SWEEP_LEAD_BLOCKS)
                                    - BLOCK_NUM_W'(is_sync && (s1_q.psn[BLOCK_SHIFT-1:0] == '0)),
      {BLOCK_SHIFT{1'b0}}
    };
    limit_ahead = ring_limit - high;

    s2_d.ev = s1_q;
    s2_d.block = s1_q.block;
    s2_d.position = s1_q.block - block_idx(base);
    s2_d.window_block = base[PSN_W-1:BLOCK_SHIFT];
    s2_d.base = base;
    s2_d.high = high;
    s2_d.target = target;
    s2_d.target_rel = rel_t'(rel);
    s2_d.high_rel = rel_t'(high + 1'b1 - window_start);
    s2_d.before_base = psn_before(target, base);
    s2_d.in_window = rel < psn_t'(WINDOW_PSNS);
    s2_d.after_high = psn_before(high, target);
    s2_d.mode = groups_mode[s1_group];
    s2_d.epoch_ok = s1_q.epoch == groups_epoch[s1_group];

    // RING LIMIT
    s2_d.ring_full = at_limit(target, ring_limit, ring_log2);
    end_full = at_limit(window_end, ring_limit, ring_log2);
    released_full = at_limit(released, ring_limit, ring_log2);

    // SWEEP BOUND
    s2_d.sweep_bound = released_full ? ring_limit : released;
    s2_d.sweep_wanted = released_full ? psn_before(base, ring_limit) : psn_before(base, released);

    // SYNC BOUND
    if (s2_d.in_window && !s2_d.ring_full) begin
      s2_d.sync_high  = target;
      s2_d.sync_raise = s2_d.after_high;
      s2_d.sync_rel   = rel_t'(rel);
    end else if (s2_d.in_window || end_full) begin
      s2_d.sync_high  = limit_last;
      // high before limit - 1, from one subtraction
      s2_d.sync_raise = s2_d.after_high && (limit_ahead >= psn_t'(2)) && (limit_ahead <= (psn_t'(1) << (PSN_W - 1)));
      s2_d.sync_rel   = rel_t'(limit_last - window_start);
    end else begin
      s2_d.sync_high  = window_end;
      s2_d.sync_raise = s2_d.after_high && psn_before(high, window_end);
      s2_d.sync_rel   = rel_t'(WINDOW_PSNS - 1);
    end

    // State bits of a block that is not in the window yet read as zero.
    if (groups_live[s1_group][s1_q.block]) begin
      {s2_d.done, s2_d.seen} = ram_pipe_rdata;
    end else begin
      s2_d.done = '0;
      s2_d.seen = '0;
    end

    // Ring limit inside the block, for NACKs and RELEASED CONFIRMs
    block_start = window_start + psn_t'({s2_d.position, {BLOCK_SHIFT{1'b0}}});
    limit_rel   = ring_limit - block_start;
    if (unlimited) begin
      s2_d.ring_cut = FULL_BLOCK;
    end else if (limit_rel[PSN_W-1]) begin
      s2_d.ring_cut = '0;
    end else if (limit_rel >= psn_t'(BLOCK_PSNS)) begin
      s2_d.ring_cut = FULL_BLOCK;
    end else begin
      s2_d.ring_cut = prefix_t'(limit_rel);
    end

    index = {s1_group, s1_q.block};
    state = range_pipe_state[index];
    s2_d.timer_match = (state != RANGE_IDLE) && range_pipe_timer_set[index]
                       && (range_pipe_slot[index] == s1_q.slot);
  end

  // STAGE 2
  sal_reg u_s2_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s1_valid_q || s2_valid_q),
      .d    (s1_valid_q),
      .q    (s2_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(classified_t))
  ) u_s2 (
      .clk(clk),
      .en (s1_valid_q),
      .d  (s2_d),
      .q  (s2_q)
  );

  // DECIDE
  group_t                          group;
  block_idx_t                      base_slot;
  block_mask_t                     live;
  prefix_t     [WINDOW_BLOCKS-1:0] prefix;
  block_mask_t                     idle_or_wait;
  block_mask_t                     non_idle;
  prefix_t                         low;
  prefix_t                         high_cut;
  prefix_t                         high_cut_new;
  rel_t                            high_rel_new;
  bitmap_t                         window_bits;
  bitmap_t                         missing;
  bitmap_t                         missing_new;
  bitmap_t                         target_bit;
  bitmap_t                         below_base;
  bitmap_t                         seen_new;
  bitmap_t                         done_new;
  bitmap_t                         lost;
  logic                            write_block;
  logic                            join_write;
  logic                            advance;
  logic                            sweeping;
  prefix_t                         sweep_cut;
  logic                            gap;
  // Only the block bits of the gap ends are used
  /* verilator lint_off UNUSEDSIGNAL */
  rel_t                            gap_first;
  rel_t                            gap_last;
  /* verilator lint_on UNUSEDSIGNAL */
  block_mask_t                     gap_positions;
  block_mask_t                     arm_slots;
  logic                            retry_block;
  logic                            idle_block;
  logic                            idle_cancel;
  logic                            reset_ranges;
  prefix_t                         lead_ones;
  block_idx_t                      land_position;
  logic                            land_found;
  logic        [  BLOCK_SHIFT-1:0] land_offset;
  block_mask_t                     passed_positions;
  psn_t                            new_base;

  always_comb begin
    group     = s2_q.ev.group;
    base_slot = block_idx(s2_q.base);
    live      = groups_live[group];
    prefix    = groups_prefix[group];
    for (int j = 0; j < WINDOW_BLOCKS; j++) begin
      idle_or_wait[j] = range_pipe_state[{group, block_idx_t'(j)}] inside {RANGE_IDLE, RANGE_WAIT};
      non_idle[j]     = range_pipe_state[{group, block_idx_t'(j)}] != RANGE_IDLE;
    end

    // Window bits of the event block: at or above the base, at or below high
    low                  = (s2_q.position == '0) ? prefix_t'(s2_q.base[BLOCK_SHIFT-1:0]) : '0;
    high_cut             = cut_high(s2_q.high_rel, s2_q.position);
    window_bits          = span_mask(low, high_cut);
    missing              = ~s2_q.seen & window_bits;
    target_bit           = bitmap_t'(1) << s2_q.target[BLOCK_SHIFT-1:0];
    below_base           = below_mask(prefix_t'(s2_q.base[BLOCK_SHIFT-1:0]));

    seen_new             = s2_q.seen;
    done_new             = s2_q.done;
    missing_new          = missing;
    high_cut_new         = high_cut;
    lost                 = '0;
    write_block          = 1'b0;
    join_write           = 1'b0;
    advance              = 1'b0;
    sweeping             = 1'b0;
    sweep_cut            = FULL_BLOCK;
    gap                  = 1'b0;
    gap_first            = s2_q.high_rel;
    gap_last             = s2_q.target_rel;
    high_rel_new         = s2_q.high_rel;
    retry_block          = 1'b0;
    idle_block           = 1'b0;
    idle_cancel          = 1'b0;
    reset_ranges         = 1'b0;

    s3_d                 = '0;
    s3_d.ev              = s2_q.ev;
    s3_d.update.valid    = s2_valid_q;
    s3_d.update.group    = group;
    s3_d.update.high     = s2_q.high;
    s3_d.range.valid     = s2_valid_q;
    s3_d.range.group     = group;
    s3_d.work.group      = group;
    s3_d.free            = 1'b0;

    s3_d.place.group     = group;
    s3_d.place.psn       = s2_q.ev.psn;
    s3_d.place.len       = s2_q.ev.len;
    s3_d.place.slot      = s2_q.ev.buf_slot;
    s3_d.place.status    = CPL_OK;
    s3_d.place.opcode    = s2_q.ev.opcode;
    s3_d.place.epoch     = groups_epoch[group];

    s3_d.lost.group      = group;
    s3_d.lost.epoch      = groups_epoch[group];
    s3_d.lost.block_base = s2_q.window_block + block_num_t'(s2_q.position);

    s3_d.nack.group      = group;
    s3_d.nack.base       = {s2_q.window_block + block_num_t'(s2_q.position), {BLOCK_SHIFT{1'b0}}};
    s3_d.nack.bitmap     = missing & below_mask(s2_q.ring_cut);

    case (s2_q.ev.kind)
      EV_SEG: begin
        s3_d.retire = 1'b1;
        if ((s2_q.mode == MODE_JOIN) && (s2_q.ev.opcode == OP_DATA)) begin
          // JOIN BY DATA
          s3_d.update.mode_en = 1'b1;
          s3_d.update.mode    = MODE_ACTIVE;
          s3_d.update.base_en = 1'b1;
          s3_d.update.base    = s2_q.target;
          s3_d.update.high_en = 1'b1;
          if (s2_q.ring_full) begin
            s3_d.update.high    = s2_q.target - 1'b1;
            s3_d.free           = 1'b1;
            s3_d.stat_ring_full = 1'b1;
          end else begin
            s3_d.update.high = s2_q.target;
            seen_new         = target_bit;
            done_new         = '0;
            write_block      = 1'b1;
            join_write       = 1'b1;
            s3_d.place_push  = 1'b1;
            s3_d.data_pulse  = 1'b1;
          end
        end else if (s2_q.mode != MODE_ACTIVE) begin
          s3_d.free           = 1'b1;
          s3_d.stat_duplicate = s2_q.mode == MODE_JOIN;
        end else if (s2_q.before_base || (s2_q.in_window && s2_q.seen[s2_q.target[BLOCK_SHIFT-1:0]])) begin
          s3_d.free           = 1'b1;
          s3_d.stat_duplicate = 1'b1;
        end else if (!s2_q.in_window && s2_q.sweep_wanted) begin
          // Beyond the window: sweep first, then classify again
          s3_d.want_sweep              = 1'b1;
          s3_d.retire                  = 1'b0;
          s3_d.update.sweep_target     = s2_q.sweep_bound;
          s3_d.stat_out_of_window      = !s2_q.ev.resumed;
        end else if (s2_q.ring_full || !s2_q.in_window) begin
          // A segment still beyond the window after its sweep is at or
          // beyond the ring limit.
          s3_d.free               = 1'b1;
          s3_d.stat_ring_full     = 1'b1;
          s3_d.stat_out_of_window = !s2_q.in_window && !s2_q.ev.resumed;
        end else begin
          // ACCEPT
          seen_new        = s2_q.seen | target_bit;
          write_block     = 1'b1;
          s3_d.place_push = 1'b1;
          s3_d.data_pulse = s2_q.ev.opcode == OP_DATA;
          if (s2_q.after_high) begin
            s3_d.update.high_en = 1'b1;
            s3_d.update.high    = s2_q.target;
            high_rel_new        = s2_q.target_rel + 1'b1;
          end
          gap          = s2_q.target_rel > s2_q.high_rel;
          gap_last     = s2_q.target_rel - 1'b1;
          high_cut_new = cut_high(high_rel_new, s2_q.position);
          missing_new  = ~seen_new & span_mask(low, high_cut_new);
          idle_block   = (missing_new == '0) && non_idle[s2_q.block];
          idle_cancel  = idle_block;
        end
      end

      EV_CTL: begin
        s3_d.retire = 1'b1;
        if (s2_q.ev.opcode == OP_CONFIRM) begin
          if (s2_q.mode inside {MODE_JOIN, MODE_ACTIVE} && (s2_q.ev.psn[BLOCK_SHIFT-1:0] != '0)) begin
            s3_d.stat_unaligned = 1'b1;
          end else if ((s2_q.mode == MODE_ACTIVE) && s2_q.in_window) begin
            if (s2_q.ev.flags.released) begin
              // RELEASED: the listed missing PSNs complete as LOST
              lost           = missing & s2_q.ev.bitmap & below_mask(s2_q.ring_cut);
              seen_new       = s2_q.seen | lost;
              done_new       = s2_q.done | lost;
              write_block    = lost != '0;
              advance        = (lost != '0) && (s2_q.position == '0);
              s3_d.lost_push = lost != '0;
              missing_new    = missing & ~lost;
              idle_block     = (missing_new == '0) && non_idle[s2_q.block];
              idle_cancel    = idle_block;
            end else begin
              retry_block = (missing != '0) && ((missing & ~s2_q.ev.bitmap) == '0);
            end
          end
        end else if (s2_q.ev.opcode == OP_SYNC) begin
          if (s2_q.mode == MODE_JOIN) begin
            // JOIN BY SYNC
            s3_d.update.mode_en = 1'b1;
            s3_d.update.mode    = MODE_ACTIVE;
            s3_d.update.base_en = 1'b1;
            s3_d.update.base    = s2_q.ev.psn;
            s3_d.update.high_en = 1'b1;
            s3_d.update.high    = s2_q.target;
            s3_d.sync_pulse     = 1'b1;
          end else if (s2_q.mode == MODE_ACTIVE) begin
            if (s2_q.after_high && !s2_q.in_window && s2_q.sweep_wanted) begin
              s3_d.want_sweep          = 1'b1;
              s3_d.retire              = 1'b0;
              s3_d.update.sweep_target = s2_q.sweep_bound;
            end else begin
              s3_d.sync_pulse = 1'b1;
              if (s2_q.sync_raise) begin
                // PSNs up to the bound count as seen
                s3_d.update.high_en = 1'b1;
                s3_d.update.high    = s2_q.sync_high;
                gap                 = 1'b1;
                gap_last            = s2_q.sync_rel;
              end
            end
          end
        end
      end

      EV_EXP: begin
        if ((s2_q.mode == MODE_ACTIVE) && s2_q.timer_match) begin
          s3_d.range.forget[s2_q.block] = 1'b1;
          if (missing == '0) begin
            idle_block = 1'b1;
          end else begin
            retry_block    = 1'b1;
            s3_d.nack_push = s3_d.nack.bitmap != '0;
          end
        end
      end

      EV_DONE: begin
        if ((s2_q.mode == MODE_ACTIVE) && s2_q.epoch_ok) begin
          if (s2_q.ev.error) begin
            s3_d.update.mode_en    = 1'b1;
            s3_d.update.mode       = MODE_STOPPED;
            s3_d.update.epoch_step = 1'b1;
            s3_d.update.error_set  = 1'b1;
            s3_d.update.sweep_stop = groups_sweep_active && (groups_sweep_group == group);
            reset_ranges           = 1'b1;
          end else if (!s2_q.before_base && s2_q.in_window) begin
            done_new    = s2_q.done | target_bit;
            write_block = 1'b1;
            advance     = s2_q.position == '0;
          end
        end
      end

      EV_SWEEP: begin
        if ((s2_q.mode == MODE_ACTIVE) && groups_sweep_active && (groups_sweep_group == group)) begin
          // Every PSN of the base block before the sweep bound is released.
          // Received PSNs still being placed count as complete, so the base
          // reaches the bound in this pass.
          sweep_cut      = (s2_q.window_block == groups_sweep_target[PSN_W-1:BLOCK_SHIFT])
                           ? prefix_t'(groups_sweep_target[BLOCK_SHIFT-1:0]) : FULL_BLOCK;
          lost           = ~s2_q.seen & ~below_base & below_mask(sweep_cut);
          seen_new       = s2_q.seen | lost;
          done_new       = s2_q.done | below_mask(sweep_cut);
          write_block    = sweep_cut != FULL_BLOCK;
          s3_d.lost_push = lost != '0;
          advance        = 1'b1;
          sweeping       = 1'b1;
          missing_new    = missing & ~below_mask(sweep_cut);
          idle_block     = non_idle[s2_q.block] && ((sweep_cut == FULL_BLOCK) || (missing_new == '0));
          idle_cancel    = idle_block;
        end
      end

      EV_OPEN: begin
        s3_d.update.mode_en     = 1'b1;
        s3_d.update.mode        = regs_track_grp_ctl[group].join_mode ? MODE_JOIN : MODE_ACTIVE;
        s3_d.update.base_en     = 1'b1;
        s3_d.update.base        = regs_track_grp_ctl[group].start_psn;
        s3_d.update.high_en     = 1'b1;
        s3_d.update.high        = regs_track_grp_ctl[group].start_psn - 1'b1;
        s3_d.update.error_clear = 1'b1;
        s3_d.update.block_clear = '1;
        reset_ranges            = 1'b1;
      end

      EV_CLOSE: begin
        s3_d.update.mode_en    = 1'b1;
        s3_d.update.mode       = MODE_CLOSED;
        s3_d.update.epoch_step = 1'b1;
        s3_d.update.sweep_stop = groups_sweep_active && (groups_sweep_group == group);
        reset_ranges           = 1'b1;
      end

      default: begin  // EV_STOP
        if (s2_q.mode inside {MODE_JOIN, MODE_ACTIVE}) begin
          s3_d.update.mode_en    = 1'b1;
          s3_d.update.mode       = MODE_STOPPED;
          s3_d.update.epoch_step = 1'b1;
          s3_d.update.error_set  = 1'b1;
          s3_d.update.sweep_stop = groups_sweep_active && (groups_sweep_group == group);
          reset_ranges           = 1'b1;
        end
      end
    endcase

    // BLOCK WRITE BACK
    s3_d.ram_write          = write_block;
    s3_d.ram_wdata          = {done_new, seen_new};
    s3_d.update.block_write = write_block;
    s3_d.update.block       = s2_q.block;
    if (join_write) begin
      s3_d.update.prefix = prefix_t'(s2_q.target[BLOCK_SHIFT-1:0]);
    end else if (s2_q.position == '0) begin
      s3_d.update.prefix = trailing_ones(done_new | below_base);
    end else begin
      s3_d.update.prefix = trailing_ones(done_new);
    end
    s3_d.lost.mask = lost;

    // BASE ADVANCE
    // Only the base block decides. Once it is complete, the summary of the
    // other blocks finds the first one that is not, with no RAM read.
    lead_ones      = trailing_ones(done_new | below_base);
    land_position  = '0;
    land_found     = 1'b0;
    for (int j = WINDOW_BLOCKS - 1; j >= 1; j--) begin
      block_idx_t slot;
      slot = base_slot + block_idx_t'(j);
      if (!(live[slot] && (prefix[slot] == FULL_BLOCK))) begin
        land_position = block_idx_t'(j);
        land_found    = 1'b1;
      end
    end
    land_offset = (land_found && live[base_slot+land_position]) ? prefix[base_slot+land_position][BLOCK_SHIFT-1:0] : '0;
    passed_positions = '0;
    if (lead_ones != FULL_BLOCK) begin
      new_base = {s2_q.window_block, lead_ones[BLOCK_SHIFT-1:0]};
    end else if (land_found) begin
      new_base = {s2_q.window_block + block_num_t'(land_position), land_offset};
      for (int j = 0; j < WINDOW_BLOCKS; j++) begin
        passed_positions[j] = block_idx_t'(j) < land_position;
      end
    end else begin
      new_base = {s2_q.window_block + block_num_t'(WINDOW_BLOCKS), {BLOCK_SHIFT{1'b0}}};
      passed_positions = '1;
    end
    if (advance) begin
      s3_d.update.base_en     = 1'b1;
      s3_d.update.base        = new_base;
      s3_d.update.block_clear = position_to_slot(passed_positions, base_slot);
      s3_d.update.sweep_stop  = sweeping && !psn_before(new_base, groups_sweep_target);
    end

    // PENDING RANGES
    gap_positions = '0;
    if (gap) begin
      for (int j = 0; j < WINDOW_BLOCKS; j++) begin
        gap_positions[j] = (block_idx_t'(j) >= gap_first[WINDOW_W-1:BLOCK_SHIFT])
                           && (block_idx_t'(j) <= gap_last[WINDOW_W-1:BLOCK_SHIFT]);
      end
    end
    arm_slots = position_to_slot(gap_positions, base_slot) & idle_or_wait;

    for (int j = 0; j < WINDOW_BLOCKS; j++) begin
      if (reset_ranges) begin
        s3_d.range.state_en[j] = 1'b1;
        s3_d.range.state[j]    = RANGE_IDLE;
        s3_d.range.forget[j]   = 1'b1;
      end else if (arm_slots[j]) begin
        s3_d.range.state_en[j] = 1'b1;
        s3_d.range.state[j]    = RANGE_ARMED;
      end else if (advance && s3_d.update.block_clear[j]) begin
        s3_d.range.state_en[j] = 1'b1;
        s3_d.range.state[j]    = RANGE_IDLE;
      end
    end
    if (retry_block) begin
      s3_d.range.state_en[s2_q.block] = 1'b1;
      s3_d.range.state[s2_q.block]    = RANGE_WAIT;
    end
    if (idle_block) begin
      s3_d.range.state_en[s2_q.block] = 1'b1;
      s3_d.range.state[s2_q.block]    = RANGE_IDLE;
    end
    if (reset_ranges) begin
      s3_d.update.block_clear = '1;
    end

    s3_d.work.arm    = arm_slots | (retry_block ? (block_mask_t'(1) << s2_q.block) : '0);
    s3_d.work.cancel = idle_cancel ? (block_mask_t'(1) << s2_q.block) : '0;
    s3_d.work.retry  = retry_block;
    s3_d.work_valid  = (s3_d.work.arm | s3_d.work.cancel) != '0;
  end

  // STAGE 3: WRITE BACK
  sal_reg u_s3_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s2_valid_q || s3_valid_q),
      .d    (s2_valid_q),
      .q    (s3_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(decided_t))
  ) u_s3 (
      .clk(clk),
      .en (s2_valid_q),
      .d  (s3_d),
      .q  (s3_q)
  );

  // APPLY
  logic sweep_start;

  // The sweep is started here rather than when decided, because an event
  // ahead of this one may have just taken it.
  assign sweep_start = s3_valid_q && s3_q.want_sweep && !groups_sweep_active;

  always_comb begin
    psn_t high_floor;

    pipe_groups_update = s3_q.update;
    pipe_groups_update.valid = s3_valid_q;
    pipe_groups_update.sweep_start = sweep_start;

    // The highest PSN seen never falls behind the base.
    high_floor = s3_q.update.base - 1'b1;
    if (s3_q.update.base_en && psn_before(s3_q.update.high, high_floor)) begin
      pipe_groups_update.high_en = 1'b1;
      pipe_groups_update.high    = high_floor;
    end
  end

  always_comb begin
    pipe_range_update       = s3_q.range;
    pipe_range_update.valid = s3_valid_q;
  end

  assign pipe_range_work_valid = s3_valid_q && s3_q.work_valid;
  assign pipe_range_work       = s3_q.work;
  assign pipe_ram_write        = s3_valid_q && s3_q.ram_write;
  assign pipe_ram_addr         = {s3_q.ev.group, s3_q.ev.block};
  assign pipe_ram_wdata        = s3_q.ram_wdata;
  assign pipe_place_push       = s3_valid_q && s3_q.place_push;
  assign pipe_place_job        = s3_q.place;
  assign pipe_place_lost_push  = s3_valid_q && s3_q.lost_push;
  assign pipe_place_lost       = s3_q.lost;
  assign pipe_place_free_valid = s3_valid_q && s3_q.free;
  assign pipe_place_free_slot  = s3_q.ev.buf_slot;
  assign pipe_nack_push        = s3_valid_q && s3_q.nack_push;
  assign pipe_nack             = s3_q.nack;

  assign track_rx_seg_ready    = s3_valid_q && (s3_q.ev.kind == EV_SEG) && s3_q.retire;
  assign track_rx_ctl_ready    = s3_valid_q && (s3_q.ev.kind == EV_CTL) && s3_q.retire;
  assign pipe_seg_retire       = s3_valid_q && (s3_q.ev.kind == EV_SEG);
  assign pipe_ctl_retire       = s3_valid_q && (s3_q.ev.kind == EV_CTL);
  assign pipe_seg_wait         = s3_valid_q && (s3_q.ev.kind == EV_SEG) && s3_q.want_sweep;
  assign pipe_ctl_wait         = s3_valid_q && (s3_q.ev.kind == EV_CTL) && s3_q.want_sweep;

  assign track_aggr_data_valid = s3_valid_q && s3_q.data_pulse;
  assign track_aggr_data_group = s3_q.ev.group;
  assign track_aggr_data_last  = s3_q.ev.flags.last;
  assign track_aggr_sync_valid = s3_valid_q && s3_q.sync_pulse;
  assign track_aggr_sync_group = s3_q.ev.group;

  always_comb begin
    pipe_stat                   = '0;
    pipe_stat[ST_DUPLICATE]     = s3_valid_q && s3_q.stat_duplicate;
    pipe_stat[ST_RING_FULL]     = s3_valid_q && s3_q.stat_ring_full;
    pipe_stat[ST_UNALIGNED]     = s3_valid_q && s3_q.stat_unaligned;
    pipe_stat[ST_OUT_OF_WINDOW] = s3_valid_q && s3_q.stat_out_of_window;
  end

  // STAGES IN FLIGHT
  assign pipe_stage_valid = {s3_valid_q, s2_valid_q, s1_valid_q};
  assign pipe_stage_kind  = {s3_q.ev.kind, s2_q.ev.kind, s1_q.kind};
  assign pipe_stage_group = {s3_q.ev.group, s2_q.ev.group, s1_q.group};

  // HELPERS
  // Upper end of the window bits of a block: high + 1 - floor64(base) less
  // the block position, held to 0 to 64.
  function automatic prefix_t cut_high(input rel_t high_rel, input block_idx_t position);
    logic signed [REL_W+1:0] span;
    span = $signed({2'b00, high_rel}) - $signed({2'b00, position, {BLOCK_SHIFT{1'b0}}});
    if (span < 0) begin
      return '0;
    end else if (span > $signed((REL_W + 2)'(BLOCK_PSNS))) begin
      return FULL_BLOCK;
    end else begin
      return prefix_t'(span);
    end
  endfunction

endmodule
