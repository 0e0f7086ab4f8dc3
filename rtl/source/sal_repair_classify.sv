// Repair engine stage 2: ACK reach and NACK classification against the window.
module sal_repair_classify
  import sal_pkg::*;
(
    input  psn_t                        evt_psn,        // ACK value or NACK base
    input  bitmap_t                     evt_bitmap,
    input  psn_t                        cumack,
    input  psn_t                        next,
    output logic                        ack_in_reach,
    output logic                        ack_advance,
    output logic                        ack_beyond,
    output logic    [WINDOW_BLOCKS-1:0] passed_mask,
    output logic                        nack_aligned,
    output bitmap_t                     released_bits,
    output bitmap_t                     live_bits,
    output bitmap_t                     beyond_bits
);

  localparam int unsigned BLOCK_NUM_W = PSN_W - BLOCK_SHIFT;
  localparam int unsigned REACH_W = WINDOW_W + 1;
  localparam int unsigned PASSED_W = BLOCK_IDX_W + 1;

  typedef logic [BLOCK_NUM_W-1:0] block_num_t;
  typedef logic [WINDOW_BLOCKS-1:0] summary_t;

  logic    [   REACH_W:0] ack_low;
  logic    [ REACH_W-1:0] next_low;
  logic                   ack_near;
  logic    [PASSED_W-1:0] blocks_passed;
  bitmap_t                before_cumack;
  bitmap_t                before_next;

  // Unsigned first < second as a prefix tree of less and equal terms
  function automatic logic below(input logic [BLOCK_NUM_W-2:0] first,
                                 input logic [BLOCK_NUM_W-2:0] second);
    logic [BLOCK_NUM_W-2:0] less;
    logic [BLOCK_NUM_W-2:0] equal;
    less  = ~first & second;
    equal = ~(first ^ second);
    for (int unsigned span = 1; span < BLOCK_NUM_W - 1; span = span * 2) begin
      for (int index = BLOCK_NUM_W - 2; index >= int'(span); index--) begin
        less[index]  = less[index] | (equal[index] & less[index-span]);
        equal[index] = equal[index] & equal[index-span];
      end
    end
    return less[BLOCK_NUM_W-2];
  endfunction

  // Bits i of a block at base whose PSN base + i lies before limit. The base
  // is block aligned, so the compare splits into the block distance and the
  // limit's offset inside its block.
  // The sign of the block distance is its top bits and the borrow out of the
  // bits below, and the borrow is a compare of log depth instead of the
  // carry of a subtract.
  function automatic bitmap_t before_mask(input psn_t limit, input block_num_t base_block);
    block_num_t limit_block;
    logic       borrow;
    logic       negative;
    limit_block = limit[PSN_W-1:BLOCK_SHIFT];
    borrow = below(limit_block[BLOCK_NUM_W-2:0], base_block[BLOCK_NUM_W-2:0]);
    negative = limit_block[BLOCK_NUM_W-1] ^ base_block[BLOCK_NUM_W-1] ^ borrow;
    if (limit_block == base_block) begin
      return ~({BLOCK_PSNS{1'b1}} << limit[BLOCK_SHIFT-1:0]);
    end
    if (!negative) begin
      return '1;
    end
    if (limit_block == (base_block ^ {1'b1, {(BLOCK_NUM_W - 1) {1'b0}}})) begin
      return ({BLOCK_PSNS{1'b1}} << limit[BLOCK_SHIFT-1:0]) << 1;
    end
    return '0;
  endfunction

  // ACK
  // Distances from the cumulative ACK are taken in ten bits. The window keeps
  // the next PSN within 512 of it, so a further ACK is out of reach, and the
  // high bits only need to match or be one ahead. This keeps a subtract the
  // width of the PSN off the summary update.
  assign ack_low = {1'b0, evt_psn[REACH_W-1:0]} - {1'b0, cumack[REACH_W-1:0]};
  assign next_low = next[REACH_W-1:0] - cumack[REACH_W-1:0];
  assign ack_near = ack_low[REACH_W]
      ? (evt_psn[PSN_W-1:REACH_W] == cumack[PSN_W-1:REACH_W] + 1'b1)
      : (evt_psn[PSN_W-1:REACH_W] == cumack[PSN_W-1:REACH_W]);
  assign ack_in_reach = ack_near && (ack_low[REACH_W-1:0] <= next_low);
  assign ack_advance = ack_in_reach && (ack_low[REACH_W-1:0] != '0);
  assign ack_beyond = !ack_advance && psn_before(next, evt_psn);

  // Blocks that the window base passes lose their pending bits. Their RAM
  // words are left as they are and are overwritten whole by the next NACK
  // that finds the summary bit clear. A committed ACK is at most 512 past the
  // cumulative ACK, so four bits of the block distance suffice.
  assign blocks_passed = evt_psn[BLOCK_SHIFT+:PASSED_W] - cumack[BLOCK_SHIFT+:PASSED_W];

  always_comb begin
    summary_t run;
    run = (blocks_passed >= PASSED_W'(WINDOW_BLOCKS)) ? '1
        : ~({WINDOW_BLOCKS{1'b1}} << blocks_passed[BLOCK_IDX_W-1:0]);
    for (int unsigned block = 0; block < WINDOW_BLOCKS; block++) begin
      passed_mask[block] = run[block_idx_t'(block)-block_idx(cumack)];
    end
  end

  // NACK
  assign nack_aligned = evt_psn[BLOCK_SHIFT-1:0] == '0;
  assign before_cumack = before_mask(cumack, evt_psn[PSN_W-1:BLOCK_SHIFT]);
  assign before_next = before_mask(next, evt_psn[PSN_W-1:BLOCK_SHIFT]);
  assign released_bits = evt_bitmap & before_cumack;
  assign live_bits = evt_bitmap & ~before_cumack & before_next;
  assign beyond_bits = evt_bitmap & ~before_cumack & ~before_next;

endmodule
