// Cover bind for the transmit scheduler.

bind sal_sched sal_sched_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .pick_start    (pick_start),
    .pick_commit   (pick_commit),
    .pick_pop      (pick_pop),
    .pick_decide   (state_q == PICK_DECIDE),
    .pick_abort    (pick_abort_q),
    .pop_drop      (pop_drop),
    .pop_found     (repair_sched_rsp_found),
    .eligible      (eligible),
    .repair_pending(repair_sched_pending),
    .parked        (parked),
    .no_room       (no_room),
    .credited      (credited),
    .owed          (sched_dma_owed),
    .enabled       (group_enabled),
    .error_stopped (error_q),
    .error_valid   (dma_sched_error_valid),
    .job_valid     (sched_dma_job_valid),
    .job_ready     (dma_sched_job_ready),
    .job_last      (sched_dma_job.last),
    .job_repair    (sched_dma_job.repair),
    .job_withdraw  (job_withdraw)
);
