// Assertions bound to the frame receiver.
module sal_frame_rx_checker
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_RECEIVER
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rx_up_ctl_valid,
    input logic                        rx_down_ctl_valid,
    input logic                        rx_track_seg_valid,
    input rx_seg_t                     rx_track_seg,
    input logic                        rx_buf_wr_en,
    input block_addr_t                 rx_buf_wr_addr,
    input slot_list_t  [BUF_SLOTS-1:0] entry_list,
    input logic                        track_rx_free_valid,
    input buf_slot_t                   track_rx_free_slot,
    input logic                        dma_rx_free_valid,
    input buf_slot_t                   dma_rx_free_slot,
    input logic        [    STATS-1:0] rx_regs_stat,
    input logic        [BUF_SLOTS-1:0] slot_used,
    input logic                        alloc_try,
    input logic                        alloc,
    input buf_slot_t                   alloc_slot,
    input buf_size_t                   alloc_size,
    input buf_slot_t                   write_slot,
    input logic                        drop_slot,
    input buf_slot_t                   drop_slot_index,
    input logic                        push_up,
    input logic                        push_down,
    input logic                        push_seg,
    input logic                        up_push_ready,
    input logic                        down_push_ready,
    input logic                        seg_push_ready
);

  // QUEUES
  a_up_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_up |-> up_push_ready);

  a_down_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_down |-> down_push_ready);

  a_seg_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_seg |-> seg_push_ready);

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_up_ctl_valid, rx_down_ctl_valid, rx_track_seg_valid, rx_buf_wr_en, rx_regs_stat}
  ));

  a_stat_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_regs_stat));

  // RECEIVE BUFFER BLOCKS
  // A model of the live entries, kept from the takes and the frees, with the
  // slots that the allocator lists for each. A freed entry stays in the model
  // for one more cycle, while its free is registered.
  if (BUILD == BUILD_RECEIVER) begin : g_slots
    localparam int unsigned FREE_W = $clog2(BUF_SLOTS + 1);
    localparam int unsigned PLACE_W = BLOCK_BEAT_W - BUF_SLOT_BEAT_W;

    typedef logic [FREE_W-1:0] free_t;

    logic      [BUF_SLOTS-1:0] model_live;
    buf_size_t [BUF_SLOTS-1:0] model_count;
    logic      [BUF_SLOTS-1:0] freed;
    logic      [BUF_SLOTS-1:0] freed_q;
    logic      [BUF_SLOTS-1:0] held;
    logic      [BUF_SLOTS-1:0] held_slots;
    free_t                     free_count;
    logic                      room_for_take;
    logic      [BUF_SLOTS-1:0] held_slots_q;
    logic                      alloc_q;
    buf_slot_t                 write_entry;
    logic      [  PLACE_W-1:0] write_place;

    always_comb begin
      freed = '0;
      if (track_rx_free_valid) freed[track_rx_free_slot] = 1'b1;
      if (dma_rx_free_valid) freed[dma_rx_free_slot] = 1'b1;
      if (drop_slot) freed[drop_slot_index] = 1'b1;
      freed &= model_live;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_live  <= '0;
        model_count <= '0;
        freed_q     <= '0;
        held_slots_q <= '0;
        alloc_q     <= 1'b0;
      end else begin
        held_slots_q <= held_slots;
        alloc_q <= alloc;
        freed_q <= freed;
        model_live <= model_live & ~freed;
        if (alloc) begin
          model_live[alloc_slot]  <= 1'b1;
          model_count[alloc_slot] <= alloc_size;
        end
      end
    end

    always_comb begin
      held = model_live | freed_q;
      held_slots = '0;
      for (int entry = 0; entry < BUF_SLOTS; entry++) begin
        for (int place = 0; place < BLOCK_SLOTS; place++) begin
          if (held[entry] && (place <= int'(model_count[entry]))) begin
            held_slots[entry_list[entry][place]] = 1'b1;
          end
        end
      end
      free_count = free_t'(BUF_SLOTS - $countones(held_slots_q));
      room_for_take = !alloc_q && (free_count > free_t'(alloc_size));
    end

    assign {write_entry, write_place} = rx_buf_wr_addr[BLOCK_ADDR_W-1:BUF_SLOT_BEAT_W];

    a_map_matches_model :
    assert property (@(posedge clk) disable iff (!rst_n) slot_used == held_slots);

    a_alloc_known :
    assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !$isunknown(
        {alloc_slot, alloc_size}
    ));

    // A segment is refused a block only when fewer slots were free than it
    // needs in the cycle before, whose count the allocator's flags hold.
    a_alloc_when_room :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_try |-> (alloc == room_for_take));

    a_alloc_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !held_slots[alloc_slot]);

    a_track_free_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_rx_free_valid |-> model_live[track_rx_free_slot]);

    a_dma_free_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_rx_free_valid |-> model_live[dma_rx_free_slot]);

    a_drop_free_once :
    assert property (@(posedge clk) disable iff (!rst_n) drop_slot |-> model_live[drop_slot_index]);

    a_frees_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(track_rx_free_valid && dma_rx_free_valid && (track_rx_free_slot == dma_rx_free_slot))
        && !(track_rx_free_valid && drop_slot && (track_rx_free_slot == drop_slot_index))
        && !(dma_rx_free_valid && drop_slot && (dma_rx_free_slot == drop_slot_index)));

    a_write_in_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_buf_wr_en |-> model_live[write_entry] && (write_entry == write_slot)
        && (write_place <= model_count[write_entry]));

    a_segment_block_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_track_seg_valid |-> model_live[rx_track_seg.slot]);
  end else begin : g_source
    a_source_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rx_buf_wr_en && !rx_track_seg_valid && !rx_down_ctl_valid && !push_seg && !push_down);
  end

endmodule
