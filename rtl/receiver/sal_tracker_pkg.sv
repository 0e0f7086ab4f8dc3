// Types and bitmap helpers shared by the receive tracker and its parts.
package sal_tracker_pkg;

  import sal_pkg::*;

  // SIZES
  localparam int unsigned RANGES = GROUPS * WINDOW_BLOCKS;
  localparam int unsigned RANGE_W = GROUP_W + BLOCK_IDX_W;
  localparam int unsigned STATE_W = 2 * BLOCK_PSNS;  // received and complete bits of a block
  localparam int unsigned PREFIX_W = BLOCK_SHIFT + 1;  // 0 to 64 complete PSNs from a block start
  localparam int unsigned DONE_DEPTH = 8;  // placements handed to the host DMA
  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned INFLIGHT_CNT_W = 4;
  localparam int unsigned PLACE_DEPTH = 4;
  localparam int unsigned NACK_DEPTH = 2;
  localparam int unsigned WORK_DEPTH = 4;
  localparam int unsigned LOST_DEPTH = 2;
  localparam int unsigned SWEEP_LEAD_BLOCKS = WINDOW_BLOCKS - 1;
  localparam logic [WHEEL_W-1:0] DELAY_MAX = 8'd254;
  localparam int unsigned PIPE_STAGES = 4;  // fetch, classify, decide, write back
  localparam int unsigned BLOCK_NUM_W = PSN_W - BLOCK_SHIFT;
  localparam int unsigned REL_W = WINDOW_W + 1;  // 0 to 512

  typedef logic [PREFIX_W-1:0] prefix_t;
  typedef logic [BLOCK_NUM_W-1:0] block_num_t;
  typedef logic [REL_W-1:0] rel_t;
  typedef logic [WINDOW_BLOCKS-1:0] block_mask_t;
  typedef logic [RANGE_W-1:0] range_index_t;

  typedef enum logic [1:0] {
    MODE_CLOSED,
    MODE_JOIN,
    MODE_ACTIVE,
    MODE_STOPPED
  } mode_e;

  typedef enum logic [1:0] {
    RANGE_IDLE,
    RANGE_ARMED,
    RANGE_WAIT
  } range_state_e;

  typedef enum logic [2:0] {
    EV_SEG,
    EV_CTL,
    EV_EXP,
    EV_DONE,
    EV_SWEEP,
    EV_OPEN,
    EV_CLOSE,
    EV_STOP
  } event_e;

  // One pipeline event, whatever its source
  typedef struct packed {
    event_e             kind;
    group_t             group;
    block_idx_t         block;
    psn_t               psn;
    opcode_e            opcode;
    flags_t             flags;
    bitmap_t            bitmap;
    len_t               len;
    buf_slot_t          buf_slot;
    logic [WHEEL_W-1:0] slot;
    epoch_t             epoch;
    logic               stale;     // its group's epoch moved while it waited
    logic               error;
    logic               resumed;   // segment issued again, already counted
    logic               swept;     // issued again after its own sweep
  } event_t;

  // Flop state changes of one group at write back
  typedef struct packed {
    logic        valid;
    group_t      group;
    logic        mode_en;
    mode_e       mode;
    logic        base_en;
    psn_t        base;
    logic        high_en;
    psn_t        high;
    logic        epoch_step;
    logic        epoch_run;    // the step takes the run count, at a close
    logic        error_set;
    logic        error_clear;
    block_mask_t block_clear;
    logic        block_write;
    block_idx_t  block;
    prefix_t     prefix;
    logic        sweep_start;
    psn_t        sweep_target;
    logic        sweep_stop;
  } group_update_t;

  // Pending-range changes of one group at write back
  typedef struct packed {
    logic                          valid;
    group_t                        group;
    block_mask_t                   state_en;
    logic [WINDOW_BLOCKS-1:0][1:0] state;
    block_mask_t                   forget;
  } range_update_t;

  // Wheel commands owed by one event
  typedef struct packed {
    group_t      group;
    block_mask_t arm;
    block_mask_t cancel;
    logic        retry;
  } wheel_work_t;

  typedef struct packed {
    group_t                     group;
    epoch_t                     epoch;
    logic [PSN_W-1:BLOCK_SHIFT] block_base;
    bitmap_t                    mask;
  } lost_req_t;

  typedef struct packed {
    group_t  group;
    epoch_t  epoch;
    psn_t    base;
    bitmap_t bitmap;
  } nack_entry_t;

  // Group state an event reads, taken in the fetch stage. No other event of
  // the group is in flight, so the copy holds until the event writes back.
  typedef struct packed {
    mode_e                       mode;
    psn_t                        base;
    psn_t                        high;
    epoch_t                      epoch;
    block_mask_t                 live;
    prefix_t [WINDOW_BLOCKS-1:0] prefix;
    block_mask_t                 idle_or_wait;
    block_mask_t                 non_idle;
    logic                        timer_match;
    logic                        sweep_mine;    // the sweep runs for this group
    psn_t                        sweep_target;
    psn_t                        ring_limit;
    logic [RING_LOG2_W-1:0]      ring_log2;
    psn_t                        start_psn;
    logic                        join_mode;
  } snapshot_t;

  // Fetched event, as the classify stage sees it
  typedef struct packed {
    event_t     ev;
    psn_t       target;        // segment PSN, or SYNC PSN - 1
    psn_t       released;      // floor64(target) - 448
    psn_t       window_end;    // floor64(base) + 511
    psn_t       limit_offset;  // ring limit - floor64(base)
    block_idx_t land_slot;     // copy of the base's block slot
    bitmap_t    seen;
    bitmap_t    done;
    snapshot_t  state;
  } fetched_t;

  // Classified event, as the decide stage sees it
  typedef struct packed {
    event_t ev;
    snapshot_t state;
    bitmap_t seen;
    bitmap_t done;
    bitmap_t missing;  // not seen, at or above the base and at or below high
    bitmap_t below_base;
    block_idx_t position;  // block position in the window
    block_num_t window_block;  // block number of floor64(base)
    block_num_t event_block;  // block number of the event block
    block_num_t land_block;  // block the base lands in once the base block is complete
    logic [BLOCK_SHIFT-1:0] land_offset;
    rel_t land_rel;  // that base less floor64(base)
    block_mask_t land_passed;  // window positions it passes
    logic sweep_near;  // sweep target less floor64(base) under 1,024
    logic sweep_ahead;  // that offset in [1,024, 2^23)
    logic sweep_half;  // that offset in [2^23, 2^23 + 1,024)
    rel_t sweep_low;  // its low ten bits
    psn_t target;  // segment PSN, or SYNC PSN - 1
    logic before_base;
    logic in_window;
    logic after_high;
    logic ring_full;  // target at or beyond the ring limit
    prefix_t ring_cut;
    logic released_full;  // floor64(target) - 448 at or beyond the ring limit
    logic base_before_limit;
    logic base_before_released;
    bitmap_t accept_missing;  // missing bits once the event's PSN is accepted
    block_mask_t accept_gap;  // window positions of the gap an accept opens
    block_mask_t sync_gap;  // window positions of the gap a SYNC opens
    psn_t sweep_bound;  // floor64(target) - 448, or the ring limit if that is before
    logic sync_raise;  // highest PSN before the SYNC bound
    psn_t limit_last;  // ring limit - 1
    psn_t window_end;  // floor64(base) + 511
    logic end_full;  // window end at or beyond the ring limit
    logic epoch_ok;
    logic sweep_in_block;  // sweep target inside the base block
    bitmap_t sweep_mask;  // base block PSNs before the sweep target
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

  // BITMAP HELPERS
  function automatic bitmap_t below_mask(input prefix_t count);
    bitmap_t mask;
    for (int i = 0; i < BLOCK_PSNS; i++) begin
      mask[i] = prefix_t'(i) < count;
    end
    return mask;
  endfunction

  function automatic bitmap_t span_mask(input prefix_t low, input prefix_t high);
    return below_mask(high) & ~below_mask(low);
  endfunction

  // Count of set bits from bit 0 up to the first clear one, formed by a tree
  // of halves so that no chain runs through all 64 bits
  function automatic prefix_t trailing_ones(input bitmap_t word);
    bitmap_t                                   full;
    logic    [BLOCK_PSNS-1:0][BLOCK_SHIFT-1:0] count;
    full  = word;
    count = '0;
    for (int level = 0; level < BLOCK_SHIFT; level++) begin
      for (int k = 0; k < (BLOCK_PSNS >> (level + 1)); k++) begin
        count[k]        = full[2*k] ? count[2*k+1] : count[2*k];
        count[k][level] = full[2*k];
        full[k]         = full[2*k] && full[2*k+1];
      end
    end
    return full[0] ? prefix_t'(BLOCK_PSNS) : prefix_t'(count[0]);
  endfunction

  function automatic logic [BLOCK_SHIFT-1:0] lowest_set(input bitmap_t word);
    logic [BLOCK_SHIFT-1:0] index;
    index = '0;
    for (int i = BLOCK_PSNS - 1; i >= 0; i--) begin
      if (word[i]) begin
        index = BLOCK_SHIFT'(i);
      end
    end
    return index;
  endfunction

  function automatic block_idx_t lowest_block(input block_mask_t mask);
    block_idx_t index;
    index = '0;
    for (int i = WINDOW_BLOCKS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = BLOCK_IDX_W'(i);
      end
    end
    return index;
  endfunction

  // Upper end of the window bits of a block: high + 1 - floor64(base) less
  // the block position, held to 0 to 64. The position has no low bits, so a
  // compare of the block numbers stands in for the subtraction.
  function automatic prefix_t cut_high(input rel_t high_rel, input block_idx_t position);
    logic [REL_W-BLOCK_SHIFT-1:0] high_block;
    high_block = high_rel[REL_W-1:BLOCK_SHIFT];
    if (high_block < (REL_W - BLOCK_SHIFT)'(position)) begin
      return '0;
    end else if (high_block == (REL_W - BLOCK_SHIFT)'(position)) begin
      return prefix_t'(high_rel[BLOCK_SHIFT-1:0]);
    end else begin
      return prefix_t'(BLOCK_PSNS);
    end
  endfunction

  // Window positions from block first to block last
  function automatic block_mask_t gap_span(input block_idx_t first, input block_idx_t last);
    block_mask_t positions;
    for (int j = 0; j < WINDOW_BLOCKS; j++) begin
      positions[j] = (block_idx_t'(j) >= first) && (block_idx_t'(j) <= last);
    end
    return positions;
  endfunction

  // RING LIMIT
  // Offsets below the ring entries, as a mask of bits 22 to 0
  function automatic logic [PSN_W-2:0] entries_low(input logic [RING_LOG2_W-1:0] ring_log2);
    logic [PSN_W-2:0] mask;
    for (int i = 0; i < PSN_W - 1; i++) begin
      mask[i] = RING_LOG2_W'(i) < ring_log2;
    end
    return mask;
  endfunction

  // The offset from the limit is taken in two halves. The upper half is
  // formed for both borrows from the lower half and checked before the
  // borrow picks one, so no check waits for the whole carry chain.
  typedef struct packed {
    logic [PSN_HALF_W:0]              lower;  // carry out of the lower half on top
    logic [1:0][PSN_W-PSN_HALF_W-1:0] upper;  // upper half without and with borrow
  } split_offset_t;

  function automatic split_offset_t split_offset(input psn_t psn, input psn_t limit);
    split_offset_t offset;
    offset.lower    = {1'b0, psn[PSN_HALF_W-1:0]} - {1'b0, limit[PSN_HALF_W-1:0]};
    offset.upper[0] = psn[PSN_W-1:PSN_HALF_W] - limit[PSN_W-1:PSN_HALF_W];
    offset.upper[1] = psn[PSN_W-1:PSN_HALF_W] + ~limit[PSN_W-1:PSN_HALF_W];
    return offset;
  endfunction

  // Offset below the ring entries, for either borrow
  function automatic logic below_entries(input split_offset_t offset, input int unsigned borrow,
                                         input logic [PSN_W-2:0] mask);
    return (&(offset.upper[borrow][PSN_W-PSN_HALF_W-2:0] | mask[PSN_W-2:PSN_HALF_W]))
        && (&(offset.lower[PSN_HALF_W-1:0] | mask[PSN_HALF_W-1:0]));
  endfunction

  // PSN at or beyond the ring limit: its offset from the consumer PSN lies in
  // [ring entries, 2^23), so its offset from the limit lies in [0, 2^23 -
  // ring entries).
  function automatic logic at_limit(input psn_t psn, input psn_t limit,
                                    input logic [RING_LOG2_W-1:0] ring_log2);
    logic          [PSN_W-2:0] mask;
    split_offset_t             offset;
    logic          [      1:0] result;
    mask   = entries_low(ring_log2);
    offset = split_offset(psn, limit);
    for (int i = 0; i < 2; i++) begin
      result[i] = !offset.upper[i][PSN_W-PSN_HALF_W-1] && !below_entries(offset, i, mask);
    end
    return (ring_log2 < RING_LOG2_W'(RING_LOG2_MAX)) && result[offset.lower[PSN_HALF_W]];
  endfunction

  // Own ACK held at the limit less a window: the base lies less than a window
  // before the limit or at most 2^23 - ring entries past it.
  function automatic logic ack_limited(input psn_t base, input psn_t limit,
                                       input logic [RING_LOG2_W-1:0] ring_log2);
    logic          [PSN_W-2:0] mask;
    split_offset_t             offset;
    logic          [      1:0] result;
    mask   = entries_low(ring_log2);
    offset = split_offset(base, limit);
    for (int i = 0; i < 2; i++) begin
      if (offset.upper[i][PSN_W-PSN_HALF_W-1]) begin
        result[i] = (&offset.upper[i]) && (&offset.lower[PSN_HALF_W-1:WINDOW_W])
            && (offset.lower[WINDOW_W-1:0] != '0);
      end else begin
        result[i] = !below_entries(offset, i, mask);
      end
    end
    return (ring_log2 < RING_LOG2_W'(RING_LOG2_MAX)) && result[offset.lower[PSN_HALF_W]];
  endfunction

  // Rotates a mask of window positions onto block slots
  function automatic block_mask_t position_to_slot(input block_mask_t positions,
                                                   input block_idx_t base_slot);
    block_mask_t slots;
    for (int j = 0; j < WINDOW_BLOCKS; j++) begin
      slots[j] = positions[BLOCK_IDX_W'(j)-base_slot];
    end
    return slots;
  endfunction

endpackage
