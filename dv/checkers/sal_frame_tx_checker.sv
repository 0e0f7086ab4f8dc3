// Assertions bound to the frame transmitter.
module sal_frame_tx_checker
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SOURCE
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     unit_tx_ctl_valid,
    input tx_ctl_t                  unit_tx_ctl,
    input logic                     tx_unit_ctl_ready,
    input logic                     dma_tx_seg_valid,
    input tx_seg_t                  dma_tx_seg,
    input logic                     tx_dma_seg_ready,
    input logic                     tx_buf_rd_en,
    input block_addr_t              tx_buf_rd_addr,
    input logic                     tx_dma_free_valid,
    input logic        [DATA_W-1:0] tx_mac_tdata,
    input logic        [KEEP_W-1:0] tx_mac_tkeep,
    input logic                     tx_mac_tvalid,
    input logic                     tx_mac_tlast,
    input logic                     mac_tx_tready,
    input logic        [ STATS-1:0] tx_regs_stat,
    input logic                     alive,
    input logic                     gen_active,
    input tx_slot_t                 gen_slot,
    input logic        [       8:0] gen_last,
    input logic                     gen_start,
    input logic                     pace_ok,
    input logic                     ret_valid,
    input logic                     out_push_ready
);

  logic tlast_handshake;

  assign tlast_handshake = tx_mac_tvalid && mac_tx_tready && tx_mac_tlast;

  // MAC STREAM
  a_tvalid_held_to_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_mac_tvalid && !(mac_tx_tready && tx_mac_tlast) |=> tx_mac_tvalid);

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) tx_mac_tvalid && !mac_tx_tready |=> $stable(
      {tx_mac_tdata, tx_mac_tkeep, tx_mac_tlast}
  ));

  a_keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_mac_tvalid && !tx_mac_tlast |-> tx_mac_tkeep == '1);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_mac_tvalid |-> tx_mac_tkeep[0] && ((tx_mac_tkeep & (tx_mac_tkeep + 1'b1)) == '0));

  a_known_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tx_mac_tvalid, tx_unit_ctl_ready, tx_dma_seg_ready, tx_buf_rd_en, tx_dma_free_valid}
  ));

  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tx_mac_tvalid |-> !$isunknown(
      {tx_mac_tkeep, tx_mac_tlast}
  ));

  a_tlast_low_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_mac_tvalid |-> !tx_mac_tlast);

  // REQUEST PORTS
  // The repair engine withdraws a waiting CONFIRM or SYNC, and the DMA a
  // waiting segment, whose group was closed or stopped, so valid may fall,
  // but a request still offered never changes.
  a_ctl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_tx_ctl_valid && !tx_unit_ctl_ready |=> !unit_tx_ctl_valid || $stable(
      unit_tx_ctl
  ));

  a_seg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_tx_seg_valid && !tx_dma_seg_ready |=> !dma_tx_seg_valid || $stable(
      dma_tx_seg
  ));

  a_seg_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_tx_seg_valid |-> dma_tx_seg.len <= len_t'(SEG_BYTES_MAX));

  a_control_first :
  assert property (@(posedge clk) disable iff (!rst_n) unit_tx_ctl_valid |-> !tx_dma_seg_ready);

  a_nothing_taken_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alive |-> !tx_unit_ctl_ready && !tx_dma_seg_ready);

  if (BUILD != BUILD_SOURCE) begin : g_no_segments
    a_no_segments :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tx_dma_seg_ready && !tx_buf_rd_en && !tx_dma_free_valid);
  end

  // BEAT GENERATOR
  a_start_paced :
  assert property (@(posedge clk) disable iff (!rst_n) gen_start |-> pace_ok);

  a_read_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tx_buf_rd_en |-> gen_active);

  // TRANSMIT BUFFER BLOCKS
  // A segment holds one slot for each started KiB of payload, and every read
  // addresses the segment's own entry inside the payload and the block.
  function automatic int block_slots(input int beats);
    return (beats > TX_SLOT_BEATS) ? (beats + TX_SLOT_BEATS - 1) / TX_SLOT_BEATS : 1;
  endfunction

  int payload_beats;
  int read_beat;

  assign payload_beats = int'(gen_last) + 1 - HDR_BEATS;
  assign read_beat     = int'(tx_buf_rd_addr[BLOCK_BEAT_W-1:0]);

  a_read_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) tx_buf_rd_en |->
      tx_buf_rd_addr[BLOCK_BEAT_W+:TX_SLOT_W] == gen_slot
      && read_beat < payload_beats && read_beat < block_slots(
      payload_beats
  ) * TX_SLOT_BEATS);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> out_push_ready);

  // STATISTICS
  a_stat_at_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      tx_regs_stat
  ) && ((tx_regs_stat != '0) == tlast_handshake));

endmodule
