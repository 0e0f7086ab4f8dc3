// Repair engine pop search: the oldest pending block, then its lowest PSN.
module sal_repair_search
  import sal_pkg::*;
(
    input  logic       [WINDOW_BLOCKS-1:0] summary,
    input  psn_t                           cumack,
    output logic                           found_block,
    output block_idx_t                     block,
    output psn_t                           block_start,
    output bitmap_t                        first_mask,   // candidate bits of the block read
    input  bitmap_t                        word,
    input  bitmap_t                        word_mask,
    input  logic                           word_valid,
    output logic                           found,
    output logic       [  BLOCK_SHIFT-1:0] found_index
);

  localparam int unsigned BLOCK_NUM_W = PSN_W - BLOCK_SHIFT;

  logic       [WINDOW_BLOCKS-1:0] rotated;
  block_idx_t                     step;
  logic       [    BLOCK_IDX_W:0] block_sum;
  logic       [  BLOCK_NUM_W-1:0] block_num;
  bitmap_t                        candidates;

  // Index of the lowest set bit, from a tree of pairs in which the lower half
  // wins. It is six selects deep and needs no prefix OR or one-hot word.
  function automatic logic [BLOCK_SHIFT-1:0] lowest_index(input bitmap_t bits);
    bitmap_t                                   valid;
    logic    [BLOCK_PSNS-1:0][BLOCK_SHIFT-1:0] index;
    valid = bits;
    index = '0;
    for (int unsigned level = 0; level < BLOCK_SHIFT; level++) begin
      for (int unsigned node = 0; node < (BLOCK_PSNS >> (level + 1)); node++) begin
        index[node] = valid[2*node] ? index[2*node]
            : (index[2*node+1] | (BLOCK_SHIFT'(1) << level));
        valid[node] = valid[2*node] | valid[2*node+1];
      end
    end
    return index[0];
  endfunction

  // BLOCK CHOICE
  // The oldest pending block in window order from the cumulative ACK's block
  // is read.
  always_comb begin
    for (int unsigned position = 0; position < WINDOW_BLOCKS; position++) begin
      rotated[position] = summary[block_idx_t'(position)+block_idx(cumack)];
    end
  end

  assign found_block = summary != '0;

  always_comb begin
    step = '0;
    for (int unsigned position = WINDOW_BLOCKS; position > 0; position--) begin
      if (rotated[position-1]) begin
        step = block_idx_t'(position - 1);
      end
    end
  end

  assign block = block_idx(cumack) + step;

  // The block number adds the step to its low bits only and selects a
  // ready increment of the high bits, to keep a long carry behind the
  // priority encoder off the stage.
  assign block_sum = {1'b0, block_idx(cumack)} + {1'b0, step};

  always_comb begin
    block_num = cumack[PSN_W-1:BLOCK_SHIFT];
    if (block_sum[BLOCK_IDX_W]) begin
      block_num[BLOCK_NUM_W-1:BLOCK_IDX_W] = cumack[PSN_W-1:BLOCK_SHIFT+BLOCK_IDX_W] + 1'b1;
    end
    block_num[BLOCK_IDX_W-1:0] = block_sum[BLOCK_IDX_W-1:0];
  end

  assign block_start = {block_num, {BLOCK_SHIFT{1'b0}}};
  assign first_mask = (step == '0) ? {BLOCK_PSNS{1'b1}} << cumack[BLOCK_SHIFT-1:0] : '1;

  // LOWEST CANDIDATE
  assign candidates = word & word_mask & {BLOCK_PSNS{word_valid}};
  assign found = candidates != '0;
  assign found_index = lowest_index(candidates);

endmodule
