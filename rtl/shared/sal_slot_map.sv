// Buffer address of a beat of a block: the slot in the block's list that
// holds the beat, and the beat within that slot.
module sal_slot_map
  import sal_pkg::*;
(
    input  slot_list_t  [BUF_SLOTS-1:0] entry_list,
    input  block_addr_t                 block_addr,
    output logic        [BUF_ADDR_W-1:0] buf_addr
);

  localparam int unsigned PLACE_W = BLOCK_BEAT_W - BUF_SLOT_BEAT_W;

  buf_slot_t                     entry;
  logic      [        PLACE_W-1:0] place;
  logic      [BUF_SLOT_BEAT_W-1:0] beat;

  assign {entry, place, beat} = block_addr;
  assign buf_addr = {entry_list[entry][place], beat};

endmodule
