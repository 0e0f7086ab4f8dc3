// Cover bind for the host DMA read side.

bind sal_dma_read sal_dma_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .issue_valid   (issue_valid),
    .issue_stale   (issue_stale),
    .issue_cancel  (issue_cancel),
    .issue_started (slot_issued_q[issue_slot] != '0),
    .tag_free      (tag_free_any),
    .beat_take     (beat_take),
    .beat_error    (beat_error_q),
    .retire        (retire_any),
    .retire_current(retire_current),
    .error_valid   (read_error_valid),
    .head_drop     (head_drop),
    .job_valid     (sched_dma_job_valid),
    .job_ready     (dma_sched_job_ready),
    .job_accept    (job_accept),
    .job_size      (alloc_size),
    .alloc_slot    (alloc_slot),
    .slot_used     (slot_used),
    .slot_busy     (slot_busy_q)
);
