// Checker bind for the aggregator.

bind sal_aggr sal_aggr_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tick_us              (tick_us),
    .regs_aggr_gcfg       (regs_aggr_gcfg),
    .regs_aggr_grp_ctl    (regs_aggr_grp_ctl),
    .regs_aggr_grp_open   (regs_aggr_grp_open),
    .aggr_init_done       (aggr_init_done),
    .rx_aggr_ctl_valid    (rx_aggr_ctl_valid),
    .rx_aggr_ctl          (rx_aggr_ctl),
    .aggr_rx_ctl_ready    (aggr_rx_ctl_ready),
    .track_aggr_ack_valid (track_aggr_ack_valid),
    .track_aggr_ack       (track_aggr_ack),
    .track_aggr_nack_valid(track_aggr_nack_valid),
    .track_aggr_nack      (track_aggr_nack),
    .aggr_track_nack_ready(aggr_track_nack_ready),
    .aggr_tx_ctl_valid    (aggr_tx_ctl_valid),
    .aggr_tx_ctl          (aggr_tx_ctl),
    .tx_aggr_ctl_ready    (tx_aggr_ctl_ready),
    .regs_aggr_req_valid  (regs_aggr_req_valid),
    .aggr_regs_rsp_valid  (aggr_regs_rsp_valid),
    .aggr_regs_stat       (aggr_regs_stat),
    .aggr_regs_irq        (aggr_regs_irq)
);
