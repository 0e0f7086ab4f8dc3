// Cover bind for the suppression timer wheel.

bind sal_wheel sal_wheel_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .counted_tick(counted_tick),
    .drain_busy  (drain_busy),
    .lag         (lag_q),
    .starved     (starved_q),
    .command     (command),
    .command_hit (command_hit),
    .cmd         (track_wheel_cmd),
    .slot_now    (wheel_track_slot_now),
    .drain       (drain_q),
    .exp_valid   (wheel_track_exp_valid),
    .exp_ready   (track_wheel_exp_ready),
    .exp         (wheel_track_exp)
);
