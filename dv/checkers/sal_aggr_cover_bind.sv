// Cover bind for the ACK and NACK aggregator.

bind sal_aggr sal_aggr_cover u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .gate_pending       (table_gate_pending),
    .gate_expire        (send_expire),
    .child_valid        (rx_aggr_ctl_valid && aggr_rx_ctl_ready),
    .own_ack_valid      (track_aggr_ack_valid),
    .ack_sent           (ack_sent),
    .ack_partial        (out_d.flags.partial),
    .readmit            (u_table.c_live && u_table.c_readmit),
    .readmit_partial    (u_table.c_event_q.partial),
    .readmit_behind     (u_table.c_before_reported),
    .child_drop         (u_table.c_live && u_table.c_dropped),
    .stat               (aggr_regs_stat),
    .nack_out_valid     (aggr_tx_ctl_valid && (aggr_tx_ctl.opcode == OP_NACK)),
    .nack_out_ready     (tx_aggr_ctl_ready),
    .child_ack_waits    (u_table.s2_valid_q && u_table.s2_wait && !u_table.s2_drop),
    .child_ack_waits_base(u_table.s2_valid_q && u_table.s2_wait && !u_table.s2_drop
                          && !own_known[u_table.s2_event_q.group]),
    .frame_withdrawn    (out_withdraw && !tx_aggr_ctl_ready),
    .queued_nack_dropped(nack_out_valid && !nack_out_live),
    .old_report_dropped (u_table.s2_take && u_table.s2_old)
);
