// Cover points of the receive tracker.
module sal_tracker_cover
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     init_done,
    input logic     gate,
    input logic     seg_present,
    input logic     seg_group_busy,
    input logic     ctl_present,
    input logic     exp_present,
    input logic     seg_fresh,
    input logic     exp_fresh,
    input logic     issue_valid,
    input logic     pick_sweep,
    input logic     ram_write,
    input logic     seg_wait,
    input logic     ctl_wait,
    input logic     decided_valid,
    input decided_t decided,
    input logic     place_drop_marked,
    input logic     lost_retire_marked
);

  logic decided_ctl;
  logic decided_sweep;

  assign decided_ctl   = decided_valid && (decided.ev.kind == EV_CTL);
  assign decided_sweep = decided_valid && (decided.ev.kind == EV_SWEEP);

  // ISSUE
  c_same_group_stall :
  cover property (@(posedge clk) disable iff (!rst_n) gate && seg_present && seg_group_busy);

  c_slipped_issue :
  cover property (@(posedge clk) disable iff (!rst_n)
    init_done && ram_write && (seg_present || ctl_present || exp_present));

  c_back_to_back_issue :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid ##1 issue_valid);

  c_segment_meets_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) seg_fresh && exp_fresh);

  // OUT-OF-WINDOW SWEEP
  c_segment_waits_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) seg_wait);

  c_control_waits_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_wait);

  c_sweep_step :
  cover property (@(posedge clk) disable iff (!rst_n) pick_sweep);

  c_sweep_marks_lost :
  cover property (@(posedge clk) disable iff (!rst_n) decided_sweep && decided.lost_push);

  c_segment_resumed :
  cover property (@(posedge clk) disable iff (!rst_n)
    decided_valid && (decided.ev.kind == EV_SEG) && decided.ev.resumed && !decided.want_sweep);

  c_ring_limit_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) decided_valid && decided.stat_ring_full);

  // CONTROL AND EXPIRY
  c_released_confirm_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
    decided_ctl && (decided.ev.opcode == OP_CONFIRM) && decided.ev.flags.released && decided.lost_push);

  c_expiry_nack :
  cover property (@(posedge clk) disable iff (!rst_n)
    decided_valid && (decided.ev.kind == EV_EXP) && decided.nack_push);

  c_duplicate_segment :
  cover property (@(posedge clk) disable iff (!rst_n) decided_valid && decided.stat_duplicate);

  // STALE MARKS
  c_stale_segment :
  cover property (@(posedge clk) disable iff (!rst_n)
    decided_valid && (decided.ev.kind == EV_SEG) && decided.ev.stale);

  c_stale_control :
  cover property (@(posedge clk) disable iff (!rst_n)
    decided_ctl && decided.ev.stale);

  c_stale_done :
  cover property (@(posedge clk) disable iff (!rst_n)
    decided_valid && (decided.ev.kind == EV_DONE) && decided.ev.stale);

  // Jobs whose epoch field has come round to the group's again
  c_place_drop_marked :
  cover property (@(posedge clk) disable iff (!rst_n) place_drop_marked);

  c_lost_retire_marked :
  cover property (@(posedge clk) disable iff (!rst_n) lost_retire_marked);

endmodule
