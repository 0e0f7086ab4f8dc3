// Decide stage of the tracker pipeline: the effect of one classified event on its block, group and ranges.
module sal_tracker_decide
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  classified_t classified,
    output decided_t    decided
);

  group_t      group;
  block_idx_t  base_slot;
  block_mask_t idle_or_wait;
  block_mask_t non_idle;
  logic        sweep_wanted;
  bitmap_t     missing;
  bitmap_t     missing_new;
  bitmap_t     target_bit;
  bitmap_t     below_base;
  bitmap_t     seen_new;
  bitmap_t     done_new;
  bitmap_t     lost;
  logic        write_block;
  logic        join_write;
  logic        advance;
  logic        sweeping;
  block_mask_t gap_positions;
  block_mask_t arm_slots;
  logic        retry_block;
  logic        idle_block;
  logic        idle_cancel;
  logic        reset_ranges;
  prefix_t     lead_ones;
  block_mask_t passed_positions;
  psn_t        new_base;
  bitmap_t     base_word;
  logic        block_complete;
  bitmap_t     sweep_below;
  bitmap_t     sweep_through;
  logic        before_target;
  psn_t        sync_high;

  always_comb begin
    group = classified.ev.group;
    base_slot = block_idx(classified.state.base);
    idle_or_wait = classified.state.idle_or_wait;
    non_idle = classified.state.non_idle;

    missing = classified.missing;
    target_bit = bitmap_t'(1) << classified.target[BLOCK_SHIFT-1:0];
    below_base = classified.below_base;

    seen_new = classified.seen;
    done_new = classified.done;
    missing_new = missing;
    lost = '0;
    write_block = 1'b0;
    join_write = 1'b0;
    advance = 1'b0;
    sweeping = 1'b0;
    gap_positions = '0;
    sweep_wanted = classified.released_full ? classified.base_before_limit
                                            : classified.base_before_released;
    retry_block = 1'b0;
    idle_block = 1'b0;
    idle_cancel = 1'b0;
    reset_ranges = 1'b0;

    // SYNC BOUND
    if (classified.in_window && !classified.ring_full) begin
      sync_high = classified.target;
    end else if (classified.in_window || classified.end_full) begin
      sync_high = classified.limit_last;
    end else begin
      sync_high = classified.window_end;
    end

    decided = '0;
    decided.ev = classified.ev;
    decided.update.group = group;
    decided.update.high = classified.state.high;
    decided.range.group = group;
    decided.work.group = group;
    decided.free = 1'b0;

    decided.place.group = group;
    decided.place.psn = classified.ev.psn;
    decided.place.len = classified.ev.len;
    decided.place.slot = classified.ev.buf_slot;
    decided.place.status = CPL_OK;
    decided.place.opcode = classified.ev.opcode;
    decided.place.epoch = classified.state.epoch;

    decided.lost.group = group;
    decided.lost.epoch = classified.state.epoch;
    decided.lost.block_base = classified.event_block;

    decided.nack.group = group;
    decided.nack.base = {classified.event_block, {BLOCK_SHIFT{1'b0}}};
    decided.nack.bitmap = missing & below_mask(classified.ring_cut);

    case (classified.ev.kind)
      EV_SEG: begin
        decided.retire = 1'b1;
        if (!classified.epoch_ok) begin
          // Checked before the group was last closed or stopped
          decided.free = 1'b1;
        end else if ((classified.state.mode == MODE_JOIN) && (classified.ev.opcode == OP_DATA)) begin
          // JOIN BY DATA
          decided.update.mode_en = 1'b1;
          decided.update.mode    = MODE_ACTIVE;
          decided.update.base_en = 1'b1;
          decided.update.base    = classified.target;
          decided.update.high_en = 1'b1;
          if (classified.ring_full) begin
            decided.update.high    = classified.target - 1'b1;
            decided.free           = 1'b1;
            decided.stat_ring_full = 1'b1;
          end else begin
            decided.update.high = classified.target;
            seen_new            = target_bit;
            done_new            = '0;
            write_block         = 1'b1;
            join_write          = 1'b1;
            decided.place_push  = 1'b1;
            decided.data_pulse  = 1'b1;
          end
        end else if (classified.state.mode != MODE_ACTIVE) begin
          decided.free           = 1'b1;
          decided.stat_duplicate = classified.state.mode == MODE_JOIN;
        end else if (classified.before_base || (classified.in_window && classified.seen[classified.target[BLOCK_SHIFT-1:0]])) begin
          decided.free           = 1'b1;
          decided.stat_duplicate = 1'b1;
        end else if (!classified.in_window && sweep_wanted && !classified.ev.swept) begin
          // Beyond the window: sweep once, then classify again. A segment
          // back from its sweep goes on to the ring check, or a consumer that
          // keeps up would sweep for it forever at the head of the queue.
          decided.want_sweep          = 1'b1;
          decided.retire              = 1'b0;
          decided.update.sweep_target = classified.sweep_bound;
          decided.stat_out_of_window  = !classified.ev.resumed;
        end else if (classified.ring_full || !classified.in_window) begin
          // A segment still beyond the window after its sweep is at or
          // beyond the ring limit.
          decided.free               = 1'b1;
          decided.stat_ring_full     = 1'b1;
          decided.stat_out_of_window = !classified.in_window && !classified.ev.resumed;
        end else begin
          // ACCEPT
          seen_new           = classified.seen | target_bit;
          write_block        = 1'b1;
          decided.place_push = 1'b1;
          decided.data_pulse = classified.ev.opcode == OP_DATA;
          if (classified.after_high) begin
            decided.update.high_en = 1'b1;
            decided.update.high    = classified.target;
          end
          gap_positions = classified.accept_gap;
          missing_new = classified.accept_missing;
          idle_block = (missing_new == '0) && non_idle[classified.ev.block];
          idle_cancel = idle_block;
        end
      end

      EV_CTL: begin
        // A frame checked before the group was last closed or stopped is
        // taken with no effect, as a stale segment is.
        decided.retire = 1'b1;
        if (classified.epoch_ok && (classified.ev.opcode == OP_CONFIRM)) begin
          if (classified.state.mode inside {MODE_JOIN, MODE_ACTIVE} && (classified.ev.psn[BLOCK_SHIFT-1:0] != '0)) begin
            decided.stat_unaligned = 1'b1;
          end else if ((classified.state.mode == MODE_ACTIVE) && classified.in_window) begin
            if (classified.ev.flags.released) begin
              // RELEASED: the listed missing PSNs complete as LOST
              lost              = missing & classified.ev.bitmap & below_mask(classified.ring_cut);
              seen_new          = classified.seen | lost;
              done_new          = classified.done | lost;
              write_block       = lost != '0;
              advance           = (lost != '0) && (classified.position == '0);
              decided.lost_push = lost != '0;
              missing_new       = missing & ~lost;
              idle_block        = (missing_new == '0) && non_idle[classified.ev.block];
              idle_cancel       = idle_block;
            end else begin
              retry_block = (missing != '0) && ((missing & ~classified.ev.bitmap) == '0);
            end
          end
        end else if (classified.epoch_ok && (classified.ev.opcode == OP_SYNC)) begin
          if (classified.state.mode == MODE_JOIN) begin
            // JOIN BY SYNC
            decided.update.mode_en = 1'b1;
            decided.update.mode    = MODE_ACTIVE;
            decided.update.base_en = 1'b1;
            decided.update.base    = classified.ev.psn;
            decided.update.high_en = 1'b1;
            decided.update.high    = classified.target;
            decided.sync_pulse     = 1'b1;
          end else if (classified.state.mode == MODE_ACTIVE) begin
            if (classified.after_high && !classified.in_window && sweep_wanted && !classified.ev.swept) begin
              decided.want_sweep          = 1'b1;
              decided.retire              = 1'b0;
              decided.update.sweep_target = classified.sweep_bound;
            end else begin
              decided.sync_pulse = 1'b1;
              if (classified.sync_raise) begin
                // PSNs up to the bound count as seen
                decided.update.high_en = 1'b1;
                decided.update.high    = sync_high;
                gap_positions          = classified.sync_gap;
              end
            end
          end
        end
      end

      EV_EXP: begin
        if ((classified.state.mode == MODE_ACTIVE) && classified.state.timer_match) begin
          decided.range.forget[classified.ev.block] = 1'b1;
          if (missing == '0) begin
            idle_block = 1'b1;
          end else begin
            retry_block    = 1'b1;
            decided.nack_push = decided.nack.bitmap != '0;
          end
        end
      end

      EV_DONE: begin
        if ((classified.state.mode == MODE_ACTIVE) && classified.epoch_ok) begin
          if (classified.ev.error) begin
            decided.update.mode_en    = 1'b1;
            decided.update.mode       = MODE_STOPPED;
            decided.update.epoch_step = 1'b1;
            decided.update.error_set  = 1'b1;
            decided.update.sweep_stop = classified.state.sweep_mine;
            reset_ranges              = 1'b1;
          end else if (!classified.before_base && classified.in_window) begin
            done_new    = classified.done | target_bit;
            write_block = 1'b1;
            advance     = classified.position == '0;
          end
        end
      end

      EV_SWEEP: begin
        if ((classified.state.mode == MODE_ACTIVE) && classified.state.sweep_mine) begin
          // Every PSN of the base block before the sweep bound is released.
          // Received PSNs still being placed count as complete, so the base
          // reaches the bound in this pass.
          lost = ~classified.seen & ~below_base & classified.sweep_mask;
          seen_new = classified.seen | lost;
          done_new = classified.done | classified.sweep_mask;
          write_block = classified.sweep_in_block;
          decided.lost_push = lost != '0;
          advance = 1'b1;
          sweeping = 1'b1;
          missing_new = missing & ~classified.sweep_mask;
          idle_block     = non_idle[classified.ev.block] && (!classified.sweep_in_block || (missing_new == '0));
          idle_cancel = idle_block;
        end
      end

      EV_OPEN: begin
        decided.update.mode_en     = 1'b1;
        decided.update.mode        = classified.state.join_mode ? MODE_JOIN : MODE_ACTIVE;
        decided.update.base_en     = 1'b1;
        decided.update.base        = classified.state.start_psn;
        decided.update.high_en     = 1'b1;
        decided.update.high        = classified.state.start_psn - 1'b1;
        decided.update.error_clear = 1'b1;
        decided.update.block_clear = '1;
        reset_ranges               = 1'b1;
      end

      EV_CLOSE: begin
        decided.update.mode_en    = 1'b1;
        decided.update.mode       = MODE_CLOSED;
        decided.update.epoch_step = 1'b1;
        decided.update.epoch_run  = 1'b1;
        decided.update.sweep_stop = classified.state.sweep_mine;
        reset_ranges              = 1'b1;
      end

      default: begin  // EV_STOP
        if (classified.state.mode inside {MODE_JOIN, MODE_ACTIVE}) begin
          decided.update.mode_en    = 1'b1;
          decided.update.mode       = MODE_STOPPED;
          decided.update.epoch_step = 1'b1;
          decided.update.error_set  = 1'b1;
          decided.update.sweep_stop = classified.state.sweep_mine;
          reset_ranges              = 1'b1;
        end
      end
    endcase

    // BLOCK WRITE BACK
    base_word                  = done_new | below_base;
    lead_ones                  = trailing_ones(base_word);
    decided.ram_write          = write_block;
    decided.ram_wdata          = {done_new, seen_new};
    decided.update.block_write = write_block;
    decided.update.block       = classified.ev.block;
    if (join_write) begin
      decided.update.prefix = prefix_t'(classified.target[BLOCK_SHIFT-1:0]);
    end else if (classified.position == '0) begin
      decided.update.prefix = lead_ones;
    end else begin
      decided.update.prefix = trailing_ones(done_new);
    end
    decided.lost.mask = lost;

    // BASE ADVANCE
    // Only the base block decides. The landing past it comes classified.
    block_complete = &base_word;
    if (!block_complete) begin
      new_base = {classified.window_block, lead_ones[BLOCK_SHIFT-1:0]};
      passed_positions = '0;
    end else begin
      new_base = {classified.land_block, classified.land_offset};
      passed_positions = classified.land_passed;
    end

    // The new base is before the sweep target when the target's offset from
    // the window start exceeds the base's, both under 2^23 apart. Inside the
    // base block the offsets are compared through the block's open bits below
    // the target, so the result does not wait for the count of leading ones.
    sweep_below = (classified.sweep_low >= rel_t'(BLOCK_PSNS)) ? '1 :
        below_mask(prefix_t'(classified.sweep_low));
    sweep_through = {sweep_below[BLOCK_PSNS-2:0], 1'b1};
    if (classified.sweep_near) begin
      before_target = block_complete ? (classified.sweep_low > classified.land_rel)
                                     : ((~base_word & sweep_below) != '0);
    end else if (classified.sweep_half) begin
      before_target = block_complete ? (classified.sweep_low < classified.land_rel)
                                     : ((~base_word & sweep_through) == '0);
    end else begin
      before_target = classified.sweep_ahead;
    end

    if (advance) begin
      decided.update.base_en     = 1'b1;
      decided.update.base        = new_base;
      decided.update.block_clear = position_to_slot(passed_positions, base_slot);
      decided.update.sweep_stop  = sweeping && !before_target;
    end

    // PENDING RANGES
    arm_slots = position_to_slot(gap_positions, base_slot) & idle_or_wait;

    for (int j = 0; j < WINDOW_BLOCKS; j++) begin
      if (reset_ranges) begin
        decided.range.state_en[j] = 1'b1;
        decided.range.state[j]    = RANGE_IDLE;
        decided.range.forget[j]   = 1'b1;
      end else if (arm_slots[j]) begin
        decided.range.state_en[j] = 1'b1;
        decided.range.state[j]    = RANGE_ARMED;
      end else if (advance && decided.update.block_clear[j]) begin
        decided.range.state_en[j] = 1'b1;
        decided.range.state[j]    = RANGE_IDLE;
      end
    end
    if (retry_block) begin
      decided.range.state_en[classified.ev.block] = 1'b1;
      decided.range.state[classified.ev.block]    = RANGE_WAIT;
    end
    if (idle_block) begin
      decided.range.state_en[classified.ev.block] = 1'b1;
      decided.range.state[classified.ev.block]    = RANGE_IDLE;
    end
    if (reset_ranges) begin
      decided.update.block_clear = '1;
    end

    decided.work.arm = arm_slots | (retry_block ? (block_mask_t'(1) << classified.ev.block) : '0);
    decided.work.cancel = idle_cancel ? (block_mask_t'(1) << classified.ev.block) : '0;
    decided.work.retry = retry_block;
    decided.work_valid = (decided.work.arm | decided.work.cancel) != '0;
  end

endmodule
