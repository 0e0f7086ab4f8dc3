// Classify stage of the tracker pipeline: places an event against its group's window and ring limit.
module sal_tracker_classify
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  fetched_t    fetched,
    output classified_t classified
);

  localparam prefix_t FULL_BLOCK = prefix_t'(BLOCK_PSNS);

  event_t     ev;
  snapshot_t  state;
  psn_t       window_start;
  psn_t       window_end;
  psn_t       target;
  psn_t       rel;
  psn_t       limit_last;
  psn_t       limit_ahead;
  psn_t       released;
  psn_t       limit_rel;
  logic       unlimited;
  logic       end_full;
  logic       released_full;
  prefix_t    low;
  rel_t       target_rel;
  rel_t       high_rel;
  block_idx_t land_position;
  block_idx_t land_slot;
  logic       land_found;
  psn_t       sweep_offset;
  prefix_t    high_cut;

  // BLOCK NUMBERS
  // floor64(base) plus 0 to 8 blocks, from one incrementer of the upper bits
  // whose bits each flip by an AND tree
  localparam int unsigned UPPER_W = BLOCK_NUM_W - BLOCK_IDX_W;

  logic       [UPPER_W-1:0] upper;
  logic       [UPPER_W-1:0] upper_next;
  block_num_t               ahead      [WINDOW_BLOCKS+1];

  always_comb begin
    upper = fetched.state.base[PSN_W-1:BLOCK_SHIFT+BLOCK_IDX_W];
    for (int i = 0; i < UPPER_W; i++) begin
      logic [UPPER_W-1:0] below;
      below         = (UPPER_W'(1) << i) - 1'b1;
      upper_next[i] = upper[i] ^ (&(upper | ~below));
    end
    for (int k = 0; k <= WINDOW_BLOCKS; k++) begin
      logic [BLOCK_IDX_W:0] low_sum;
      low_sum  = {1'b0, block_idx(fetched.state.base)} + (BLOCK_IDX_W + 1)'(k);
      ahead[k] = {low_sum[BLOCK_IDX_W] ? upper_next : upper, low_sum[BLOCK_IDX_W-1:0]};
    end
  end

  assign ev    = fetched.ev;
  assign state = fetched.state;

  always_comb begin
    window_start = block_base(state.base);
    window_end = fetched.window_end;
    target = fetched.target;
    released = fetched.released;
    rel = psn_diff(target, window_start);
    unlimited = state.ring_log2 >= RING_LOG2_W'(RING_LOG2_MAX);
    limit_last = psn_diff(state.ring_limit, psn_t'(1));
    limit_ahead = psn_diff(state.ring_limit, state.high);

    classified = '0;
    classified.ev = ev;
    classified.state = state;
    classified.seen = fetched.seen;
    classified.done = fetched.done;
    classified.epoch_ok = (ev.epoch == state.epoch) && !ev.stale;
    classified.position = ev.block - block_idx(state.base);
    classified.window_block = state.base[PSN_W-1:BLOCK_SHIFT];
    classified.target = target;
    target_rel = rel_t'(rel);
    high_rel = rel_t'(state.high + 1'b1 - window_start);
    classified.before_base = psn_earlier(target, state.base);
    classified.in_window = rel < psn_t'(WINDOW_PSNS);
    classified.after_high = psn_earlier(state.high, target);

    classified.event_block = ahead[(BLOCK_IDX_W+1)'(classified.position)];

    // LANDING OF THE BASE
    // Once the base block is complete, the summary of the other blocks finds
    // the first one that is not, with no RAM read.
    land_position = '0;
    land_found = 1'b0;
    land_slot = '0;
    for (int j = WINDOW_BLOCKS - 1; j >= 1; j--) begin
      block_idx_t slot;
      slot = fetched.land_slot + block_idx_t'(j);
      if (!(state.live[slot] && (state.prefix[slot] == FULL_BLOCK))) begin
        land_position = block_idx_t'(j);
        land_found    = 1'b1;
      end
    end
    if (land_found) begin
      land_slot = fetched.land_slot + land_position;
      classified.land_block = ahead[(BLOCK_IDX_W+1)'(land_position)];
      classified.land_offset = state.live[land_slot] ? state.prefix[land_slot][BLOCK_SHIFT-1:0] : '0;
      classified.land_rel = rel_t'({land_position, classified.land_offset});
      for (int j = 0; j < WINDOW_BLOCKS; j++) begin
        classified.land_passed[j] = block_idx_t'(j) < land_position;
      end
    end else begin
      classified.land_block  = ahead[WINDOW_BLOCKS];
      classified.land_rel    = rel_t'(WINDOW_PSNS);
      classified.land_passed = '1;
    end

    // SWEEP TARGET FROM THE WINDOW START
    sweep_offset = psn_diff(state.sweep_target, window_start);
    classified.sweep_near = sweep_offset[PSN_W-1:REL_W] == '0;
    classified.sweep_ahead = !classified.sweep_near && !sweep_offset[PSN_W-1];
    classified.sweep_half = sweep_offset[PSN_W-1:REL_W] == {1'b1, {(PSN_W - REL_W - 1) {1'b0}}};
    classified.sweep_low = sweep_offset[REL_W-1:0];

    // The sweep's cut of the base block is decoded here to keep it out of
    // the decide stage, where the base advance follows it.
    classified.sweep_in_block = state.base[PSN_W-1:BLOCK_SHIFT] == state.sweep_target[PSN_W-1:BLOCK_SHIFT];
    classified.sweep_mask = classified.sweep_in_block ?
        below_mask(prefix_t'(state.sweep_target[BLOCK_SHIFT-1:0])) : '1;

    // Window bits of the event block: at or above the base, at or below high
    low = (classified.position == '0) ? prefix_t'(state.base[BLOCK_SHIFT-1:0]) : '0;
    high_cut = cut_high(high_rel, classified.position);
    classified.missing = ~fetched.seen & span_mask(low, high_cut);
    classified.below_base = below_mask(prefix_t'(state.base[BLOCK_SHIFT-1:0]));

    // RING LIMIT
    classified.ring_full = at_limit(target, state.ring_limit, state.ring_log2);
    end_full = at_limit(window_end, state.ring_limit, state.ring_log2);
    released_full = at_limit(released, state.ring_limit, state.ring_log2);

    // SWEEP BOUND
    classified.sweep_bound = released_full ? state.ring_limit : released;
    classified.released_full = released_full;
    classified.base_before_limit = psn_earlier(state.base, state.ring_limit);
    classified.base_before_released = psn_earlier(state.base, released);

    // SYNC BOUND
    // The decide stage picks the bound itself, to keep the ring limit check
    // off the select of 24 bits here.
    classified.limit_last = limit_last;
    classified.window_end = window_end;
    classified.end_full = end_full;
    if (classified.in_window && !classified.ring_full) begin
      classified.sync_raise = classified.after_high;
      classified.sync_gap   = gap_span(block_of(high_rel), block_of(rel_t'(rel)));
    end else if (classified.in_window || end_full) begin
      // high before limit - 1, from one subtraction
      classified.sync_raise = classified.after_high && (limit_ahead >= psn_t'(2))
                              && (limit_ahead <= (psn_t'(1) << (PSN_W - 1)));
      classified.sync_gap =
          gap_span(block_of(high_rel), block_of(rel_t'(fetched.limit_offset) - 1'b1));
    end else begin
      classified.sync_raise = classified.after_high && psn_earlier(state.high, window_end);
      classified.sync_gap   = gap_span(block_of(high_rel), block_of(rel_t'(WINDOW_PSNS - 1)));
    end

    // ACCEPT
    // The PSN's bit joins the received ones, and a PSN past high opens a gap
    // from high + 1 to the PSN - 1.
    classified.accept_missing = ~(fetched.seen | (bitmap_t'(1) << target[BLOCK_SHIFT-1:0]))
        & span_mask(
        low, cut_high(classified.after_high ? target_rel + 1'b1 : high_rel, classified.position));
    if (target_rel > high_rel) begin
      classified.accept_gap = gap_span(block_of(high_rel), block_of(target_rel - 1'b1));
    end

    // Ring limit inside the block, for NACKs and RELEASED CONFIRMs
    limit_rel = psn_diff(fetched.limit_offset, psn_t'({classified.position, {BLOCK_SHIFT{1'b0}}}));
    if (unlimited) begin
      classified.ring_cut = FULL_BLOCK;
    end else if (limit_rel[PSN_W-1]) begin
      classified.ring_cut = '0;
    end else if (limit_rel >= psn_t'(BLOCK_PSNS)) begin
      classified.ring_cut = FULL_BLOCK;
    end else begin
      classified.ring_cut = prefix_t'(limit_rel);
    end
  end

  // Block of an offset from floor64(base)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic block_idx_t block_of(input rel_t offset);
    return offset[WINDOW_W-1:BLOCK_SHIFT];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
