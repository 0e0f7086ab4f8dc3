// Checker binds for the frame engine.

bind sal_frame_tx sal_frame_tx_checker #(
    .BUILD(BUILD)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .unit_tx_ctl_valid(unit_tx_ctl_valid),
    .unit_tx_ctl      (unit_tx_ctl),
    .tx_unit_ctl_ready(tx_unit_ctl_ready),
    .dma_tx_seg_valid (dma_tx_seg_valid),
    .dma_tx_seg       (dma_tx_seg),
    .tx_dma_seg_ready (tx_dma_seg_ready),
    .tx_buf_rd_en     (tx_buf_rd_en),
    .tx_buf_rd_addr   (tx_buf_rd_addr),
    .tx_dma_free_valid(tx_dma_free_valid),
    .tx_mac_tdata     (tx_mac_tdata),
    .tx_mac_tkeep     (tx_mac_tkeep),
    .tx_mac_tvalid    (tx_mac_tvalid),
    .tx_mac_tlast     (tx_mac_tlast),
    .mac_tx_tready    (mac_tx_tready),
    .tx_regs_stat     (tx_regs_stat),
    .alive            (alive_q),
    .gen_active       (gen_active_q),
    .gen_slot         (gen_slot_q),
    .gen_last         (gen_last_q),
    .gen_start        (gen_start),
    .pace_ok          (pace_ok),
    .ret_valid        (ret_valid_q),
    .out_push_ready   (out_push_ready)
);

bind sal_frame_rx sal_frame_rx_checker #(
    .BUILD(BUILD)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_up_ctl_valid    (rx_up_ctl_valid),
    .rx_down_ctl_valid  (rx_down_ctl_valid),
    .rx_track_seg_valid (rx_track_seg_valid),
    .rx_track_seg       (rx_track_seg),
    .rx_buf_wr_en       (rx_buf_wr_en),
    .rx_buf_wr_addr     (rx_buf_wr_addr),
    .entry_list         (rx_buf_entry_list),
    .track_rx_free_valid(track_rx_free_valid),
    .track_rx_free_slot (track_rx_free_slot),
    .dma_rx_free_valid  (dma_rx_free_valid),
    .dma_rx_free_slot   (dma_rx_free_slot),
    .rx_regs_stat       (rx_regs_stat),
    .slot_used          (slot_used),
    .alloc_try          (alloc_try),
    .alloc              (alloc),
    .alloc_slot         (alloc_slot),
    .alloc_size         (alloc_size),
    .write_slot         (slot_q),
    .drop_slot          (drop_slot),
    .drop_slot_index    (tail_s3_q.slot),
    .push_up            (push_up),
    .push_down          (push_down),
    .push_seg           (push_seg),
    .up_push_ready      (up_push_ready),
    .down_push_ready    (down_queue_ready),
    .seg_push_ready     (seg_queue_ready)
);
