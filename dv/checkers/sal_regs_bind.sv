// Checker bind for the register block.

bind sal_regs sal_regs_checker #(
    .BUILD(BUILD)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_regs_psel      (apb_regs_psel),
    .apb_regs_penable   (apb_regs_penable),
    .apb_regs_pwrite    (apb_regs_pwrite),
    .apb_regs_paddr     (apb_regs_paddr),
    .apb_regs_pwdata    (apb_regs_pwdata),
    .apb_regs_pstrb     (apb_regs_pstrb),
    .regs_apb_prdata    (regs_apb_prdata),
    .regs_apb_pready    (regs_apb_pready),
    .regs_apb_pslverr   (regs_apb_pslverr),
    .unit_regs_init_done(unit_regs_init_done),
    .regs_unit_gcfg     (regs_unit_gcfg),
    .regs_unit_grp_cfg  (regs_unit_grp_cfg),
    .regs_unit_grp_ctl  (regs_unit_grp_ctl),
    .regs_unit_grp_open (regs_unit_grp_open),
    .regs_unit_grp_close(regs_unit_grp_close),
    .unit_regs_irq      (unit_regs_irq),
    .regs_unit_req_valid(regs_unit_req_valid),
    .regs_unit_req_write(regs_unit_req_write),
    .regs_unit_req_addr (regs_unit_req_addr),
    .unit_regs_rsp_valid(unit_regs_rsp_valid),
    .regs_host_irq      (regs_host_irq),
    .stats_clear        (stats_clear),
    .stat_pulse_q       (stat_pulse_q),
    .stat_low_full_q    (stat_low_full_q),
    .stat_q             (stat_q)
);
