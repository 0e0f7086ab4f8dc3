// Cover bind for the register block.

bind sal_regs sal_regs_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_access    (apb_regs_psel && apb_regs_penable),
    .apb_write     (apb_regs_pwrite),
    .apb_ready     (regs_apb_pready),
    .apb_error     (regs_apb_pslverr),
    .stats_clear   (stats_clear),
    .stat_pulse    (stat_pulse_q),
    .stat_low_full (stat_low_full_q),
    .grp_open      (regs_unit_grp_open),
    .grp_close     (regs_unit_grp_close),
    .unit_req_valid(regs_unit_req_valid),
    .host_irq      (regs_host_irq)
);
