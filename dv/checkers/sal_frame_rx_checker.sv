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
    input logic      [ BUF_SLOTS-1:0] slot_free,
    input logic                       alloc,
    input buf_slot_t                  alloc_slot,
    input logic                       drop_slot,
    input buf_slot_t                  drop_slot_index,
    input logic                       push_up,
    input logic                       push_down,
    input logic                       push_seg,
    input logic                       up_push_ready,
    input logic                       down_push_ready,
    input logic                       seg_push_ready
);

  localparam int unsigned SLOT_BEAT_W = BUF_ADDR_W - BUF_SLOT_W;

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

  // RECEIVE BUFFER SLOTS
  if (BUILD == BUILD_RECEIVER) begin : g_slots
    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc |-> slot_free[alloc_slot]);

    a_track_return_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_rx_free_valid |-> !slot_free[track_rx_free_slot]);

    a_dma_return_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_rx_free_valid |-> !slot_free[dma_rx_free_slot]);

    a_drop_return_busy :
    assert property (@(posedge clk) disable iff (!rst_n) drop_slot |-> !slot_free[drop_slot_index]);

    a_returns_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_rx_free_valid && dma_rx_free_valid |-> track_rx_free_slot != dma_rx_free_slot);

    a_write_owned_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_buf_wr_en |-> !slot_free[rx_buf_wr_addr[BUF_ADDR_W-1:SLOT_BEAT_W]]);

    a_segment_slot_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_track_seg_valid |-> !slot_free[rx_track_seg.slot]);
  end else begin : g_source
    a_source_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rx_buf_wr_en && !rx_track_seg_valid && !rx_down_ctl_valid && !push_seg && !push_down);
  end

endmodule
