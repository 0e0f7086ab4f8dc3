// Cover binds for the frame engine.

bind sal_frame_rx sal_frame_rx_cover #(
    .REASONS(REASONS)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .counted   (counted),
    .reasons   (reasons),
    .up_full   (up_full),
    .down_full (down_full),
    .alloc_try (alloc_try),
    .alloc     (alloc),
    .alloc_size(alloc_size),
    .slot_used (slot_used)
);

bind sal_frame_tx sal_frame_tx_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .alive     (alive_q),
    .seg_valid (dma_tx_seg_valid),
    .ctl_valid (unit_tx_ctl_valid),
    .pace_ok   (pace_ok),
    .gen_active(gen_active_q),
    .prep_drop (prep_drop),
    .last_ok   (unit_tx_last_ok),
    .group_stop(unit_tx_grp_stop),
    .mac_valid (tx_mac_tvalid),
    .mac_ready (mac_tx_tready)
);
