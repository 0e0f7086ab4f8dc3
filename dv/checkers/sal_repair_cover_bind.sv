// Cover bind for the source repair engine.

bind sal_repair sal_repair_cover u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .push_valid          (push_valid),
    .push_released       (push_item.flags.released),
    .merge               (u_ctl.merge_hit != '0),
    .nack_live           (nack_s2 && live_s2 && nack_aligned),
    .released_bits       (released_bits),
    .live_bits           (live_bits),
    .repair_held         (valid_s5_q && live_s5 && (held_rsp_held != '0)),
    .tail_probe          (tail_probe),
    .release_eval        (u_release.eval_live_s2),
    .release_terms       (u_release.offset_s2_q),
    .release_min         (u_release.min_s2),
    .release_record_valid(repair_dma_release_valid),
    .release_record_ready(dma_repair_release_ready),
    .stat                (repair_regs_stat)
);
