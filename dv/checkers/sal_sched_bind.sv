// Checker bind for the slot scheduler.

bind sal_sched sal_sched_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .grp_ctl     (regs_sched_grp_ctl),
    .grp_open    (regs_sched_grp_open),
    .grp_close   (regs_sched_grp_close),
    .job_valid   (sched_dma_job_valid),
    .job         (sched_dma_job),
    .job_ready   (dma_sched_job_ready),
    .error_valid (dma_sched_error_valid),
    .error_group (dma_sched_error_group),
    .epoch       (sched_dma_epoch),
    .req_valid   (sched_repair_req_valid),
    .req_group   (sched_repair_req_group),
    .rsp_valid   (repair_sched_rsp_valid),
    .cumack      (repair_sched_cumack),
    .next        (sched_repair_next),
    .data_valid  (sched_repair_data_valid),
    .hold        (sched_repair_hold),
    .waiting     (waiting_q),
    .disable_done(sched_regs_disable_done),
    .release_busy(dma_sched_release_busy)
);
