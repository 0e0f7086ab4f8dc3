// Checker bind for the suppression timer wheel.

bind sal_wheel sal_wheel_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .wheel_init_done      (wheel_init_done),
    .track_wheel_cmd_valid(track_wheel_cmd_valid),
    .track_wheel_cmd      (track_wheel_cmd),
    .wheel_track_cmd_ready(wheel_track_cmd_ready),
    .wheel_track_slot_now (wheel_track_slot_now),
    .wheel_track_exp_valid(wheel_track_exp_valid),
    .wheel_track_exp      (wheel_track_exp),
    .track_wheel_exp_ready(track_wheel_exp_ready),
    .lag                  (lag_q),
    .advance              (advance),
    .read_pending         (read_pending_q),
    .occupied             (occupied_q),
    .drain                (drain_q | (exp_valid_q ? (RANGES'(1) << exp_index_q) : '0))
);
