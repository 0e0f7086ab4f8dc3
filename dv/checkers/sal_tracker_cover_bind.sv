// Cover bind for the receive tracker.

bind sal_tracker sal_tracker_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (u_issue.init_done),
    .gate          (u_issue.gate),
    .seg_present   (u_issue.seg_present),
    .seg_group_busy(u_issue.busy[rx_track_seg.group]),
    .ctl_present   (u_issue.ctl_present),
    .exp_present   (u_issue.exp_present),
    .seg_fresh     (u_issue.seg_fresh),
    .exp_fresh     (u_issue.exp_fresh),
    .issue_valid   (u_issue.issue_valid),
    .pick_sweep    (u_issue.pick_sweep),
    .ram_write     (pipe_ram_write),
    .seg_wait      (u_pipe.pipe_seg_wait),
    .ctl_wait      (u_pipe.pipe_ctl_wait),
    .decided_valid (u_pipe.s4_valid_q),
    .decided       (u_pipe.s4_q),
    .place_drop_marked(u_place.head_drop && u_place.head_marked
                       && (u_place.head.epoch == groups_epoch[u_place.head.group])),
    .lost_retire_marked(u_place.lost_retire && u_place.lost_marked_q
                        && (u_place.lost_q.epoch == groups_epoch[u_place.lost_q.group]))
);
