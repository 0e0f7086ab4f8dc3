// Checker binds for the common primitives and the shared slot allocator.

bind sal_fifo sal_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .wr_ptr   (wr_ptr_q),
    .rd_ptr   (rd_ptr_q)
);

bind sal_skid sal_skid_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_ready   (in_ready),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   (out_data),
    .spare_valid(spare_valid_q),
    .spare_data (spare_data_q)
);

bind sal_ram_1p sal_ram_1p_checker #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_checker (
    .clk  (clk),
    .req  (req),
    .we   (we),
    .addr (addr),
    .wmask(wmask)
);

bind sal_ram_2p sal_ram_2p_checker #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind sal_held sal_held_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_done (init_done),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .req_bitmap(req_bitmap),
    .rsp_valid (rsp_valid),
    .rsp_fresh (rsp_fresh),
    .rsp_held  (rsp_held),
    .valid_s1  (valid_s1_q),
    .valid_s2  (valid_s2_q)
);

bind sal_timebase sal_timebase_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_prescale(cfg_prescale),
    .tick_us     (tick_us),
    .now_us      (now_us)
);

bind sal_reset_sync sal_reset_sync_checker u_checker (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);

bind sal_slot_alloc sal_slot_alloc_checker #(
    .SLOTS  (SLOTS),
    .COUNT_W(COUNT_W)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .take       (take),
    .take_count (take_count),
    .take_entry (take_entry),
    .room       (room),
    .entry_free (entry_free),
    .entry_list (entry_list),
    .entry_count(entry_count),
    .slot_used  (slot_used),
    .pick       (pick_q)
);
