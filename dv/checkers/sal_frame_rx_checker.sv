// Assertions bound to the frame receiver.
module sal_frame_rx_checker
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_RECEIVER
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rx_up_ctl_valid,
    input logic                       rx_down_ctl_valid,
    input logic                       rx_track_seg_valid,
    input rx_seg_t                    rx_track_seg,
    input logic                       rx_buf_wr_en,
    input logic      [BUF_ADDR_W-1:0] rx_buf_wr_addr,
    input logic                       track_rx_free_valid,
    input buf_slot_t                  track_rx_free_slot,
    input logic                       dma_rx_free_valid,
    input buf_slot_t                  dma_rx_free_slot,
    input logic      [     STATS-1:0] rx_regs_stat,
    input logic      [ BUF_SLOTS-1:0] slot_used,
    input logic                       alloc,
    input buf_slot_t                  alloc_slot,
    input buf_size_t                  alloc_size,
    input buf_slot_t                  write_slot,
    input logic                       drop_slot,
    input buf_slot_t                  drop_slot_index,
    input logic                       push_up,
    input logic                       push_down,
    input logic                       push_seg,
    input logic                       up_push_ready,
    input logic                       down_push_ready,
    input logic                       seg_push_ready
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
  // A model of the slot map, kept from the takes and the frees, holds the
  // first slot of the block that owns each slot. A freed block stays in the
  // map for one more cycle, while its free is registered.
  if (BUILD == BUILD_RECEIVER) begin : g_slots
    logic      [BUF_SLOTS-1:0] model_used;
    buf_slot_t [BUF_SLOTS-1:0] model_first;
    logic      [BUF_SLOTS-1:0] freed;
    logic      [BUF_SLOTS-1:0] freed_q;
    logic      [BUF_SLOTS-1:0] alloc_block;
    logic                      alloc_block_free;
    buf_slot_t                 write_at;

    function automatic logic block_head(input logic [BUF_SLOTS-1:0] used,
                                        input buf_slot_t [BUF_SLOTS-1:0] first,
                                        input buf_slot_t slot);
      return used[slot] && (first[slot] == slot);
    endfunction

    always_comb begin
      alloc_block = '0;
      for (int offset = 0; offset < (1 << alloc_size); offset++) begin
        alloc_block[alloc_slot+buf_slot_t'(offset)] = 1'b1;
      end
      alloc_block_free = (alloc_block & (model_used | freed_q)) == '0;
    end

    always_comb begin
      for (int slot = 0; slot < BUF_SLOTS; slot++) begin
        freed[slot] = model_used[slot]
            && ((track_rx_free_valid && (model_first[slot] == track_rx_free_slot))
            || (dma_rx_free_valid && (model_first[slot] == dma_rx_free_slot))
            || (drop_slot && (model_first[slot] == drop_slot_index)));
      end
    end

    assign write_at = rx_buf_wr_addr[BUF_ADDR_W-1-:BUF_SLOT_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_used  <= '0;
        model_first <= '0;
        freed_q     <= '0;
      end else begin
        freed_q <= freed;
        for (int slot = 0; slot < BUF_SLOTS; slot++) begin
          if (freed[slot]) begin
            model_used[slot] <= 1'b0;
          end
          if (alloc && alloc_block[slot]) begin
            model_used[slot]  <= 1'b1;
            model_first[slot] <= alloc_slot;
          end
        end
      end
    end

    a_map_matches_model :
    assert property (@(posedge clk) disable iff (!rst_n) slot_used == (model_used | freed_q));

    a_alloc_size_known :
    assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_size <= BUF_SIZE_QUAD);

    a_alloc_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc |-> (alloc_slot & ((buf_slot_t'(1) << alloc_size) - 1'b1)) == '0);

    a_alloc_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_block_free);

    a_track_free_once :
    assert property (@(posedge clk) disable iff (!rst_n) track_rx_free_valid |-> block_head(
        model_used, model_first, track_rx_free_slot
    ));

    a_dma_free_once :
    assert property (@(posedge clk) disable iff (!rst_n) dma_rx_free_valid |-> block_head(
        model_used, model_first, dma_rx_free_slot
    ));

    a_drop_free_once :
    assert property (@(posedge clk) disable iff (!rst_n) drop_slot |-> block_head(
        model_used, model_first, drop_slot_index
    ));

    a_frees_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(track_rx_free_valid && dma_rx_free_valid && (track_rx_free_slot == dma_rx_free_slot))
        && !(track_rx_free_valid && drop_slot && (track_rx_free_slot == drop_slot_index))
        && !(dma_rx_free_valid && drop_slot && (dma_rx_free_slot == drop_slot_index)));

    a_write_in_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_buf_wr_en |-> model_used[write_at] && (model_first[write_at] == write_slot));

    a_segment_block_owned :
    assert property (@(posedge clk) disable iff (!rst_n) rx_track_seg_valid |-> block_head(
        model_used, model_first, rx_track_seg.slot
    ));
  end else begin : g_source
    a_source_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rx_buf_wr_en && !rx_track_seg_valid && !rx_down_ctl_valid && !push_seg && !push_down);
  end

endmodule
