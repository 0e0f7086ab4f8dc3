// Assertions bound to the slot scheduler.
module sal_sched_checker
  import sal_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input grp_ctl_t  [GROUPS-1:0]      grp_ctl,
    input logic      [GROUPS-1:0]      grp_open,
    input logic      [GROUPS-1:0]      grp_close,
    input logic                        job_valid,
    input tx_job_t                     job,
    input logic                        job_ready,
    input logic                        error_valid,
    input group_t                      error_group,
    input epoch_t    [GROUPS-1:0]      epoch,
    input logic                        req_valid,
    input group_t                      req_group,
    input logic                        rsp_valid,
    input psn_t      [GROUPS-1:0]      cumack,
    input psn_t      [GROUPS-1:0]      next,
    input logic                        data_valid,
    input psn_hold_t                   hold,
    input logic      [GROUPS-1:0][4:0] waiting,
    input logic      [GROUPS-1:0]      disable_done,
    input logic      [GROUPS-1:0]      release_busy,
    input logic      [GROUPS-1:0]      room,
    input logic      [GROUPS-1:0]      active,
    input logic      [GROUPS-1:0]      pending,
    input logic      [GROUPS-1:0]      blocked,
    input logic      [GROUPS-1:0]      stopped,
    input logic      [GROUPS-1:0]      group_active,
    input logic      [GROUPS-1:0]      parked,
    input logic      [GROUPS-1:0][11:0] credit,
    input logic      [             7:0] last_total,
    input logic      [GROUPS-1:0]      owed
);

  logic              pop_outstanding_q;
  logic [GROUPS-1:0] group_event;  // opened, closed or stopped
  logic [GROUPS-1:0] group_event_q;
  psn_t [GROUPS-1:0] doorbell_q;  // producer PSN of the previous cycle
  logic [GROUPS-1:0] room_q;

  assign group_event = grp_open | grp_close | ({GROUPS{error_valid}} & (GROUPS'(1) << error_group));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_event_q <= '0;
    end else begin
      group_event_q <= group_event;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      doorbell_q[g] <= grp_ctl[g].doorbell_psn;
    end
    room_q <= room;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_outstanding_q <= 1'b0;
    end else if (req_valid || rsp_valid) begin
      pop_outstanding_q <= req_valid;
    end
  end

  // JOB HANDSHAKE
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready && !group_event[job.group] |=> job_valid && $stable(
      job
  ));

  // An event of the group withdraws the offer at the edge that steps the
  // epoch, so no job of an old epoch is ever offered.
  a_job_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready && group_event[job.group] |=> !job_valid);

  a_job_epoch_current :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job.epoch == epoch[job.group]);

  // The room of a DATA job is checked at the decision, the cycle before the
  // offer, and that of a REPAIR when its pop is requested.
  a_data_had_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && $rose(
      job_valid
  ) && !job.repair |-> room_q[job.group]);

  a_pop_had_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> room_q[req_group]);

  // A new DATA job lies in the window of its group and is never an old PSN.
  a_data_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && $rose(
      job_valid
  ) && !job.repair |-> in_window(
      cumack[job.group], job.psn
  ) && (job.psn == next[job.group]) && (job.psn != grp_ctl[job.group].doorbell_psn));

  // LAST is decided against the producer PSN of the decide cycle, the cycle
  // before the job is offered.
  a_data_last :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && $rose(
      job_valid
  ) && !job.repair |-> job.last == ((job.psn + 1'b1) == doorbell_q[job.group]));

  a_repair_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job.repair |-> !job.last);

  a_job_group_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> grp_ctl[job.group].enable);

  // REPAIR POP
  a_pop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> !req_valid);

  a_one_pop_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !pop_outstanding_q);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pop_outstanding_q);

  a_pop_group_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !group_event_q[req_group] |-> grp_ctl[req_group].enable);

  a_no_job_during_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_outstanding_q |-> !job_valid);

  // RELEASE HOLD
  a_hold_is_offered_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold.valid |-> job_valid && job.repair && (hold.psn == job.psn) && (hold.group == job.group));

  a_hold_until_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job.repair |-> hold.valid);

  // CONTEXT STATE
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    a_next_steps :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        next[g]
    ) |-> $past(
        grp_open[g]
    ) || (next[g] == $past(
        next[g]
    ) + 1'b1));

    a_epoch_steps :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        epoch[g]
    ) |-> $past(
        grp_close[g]
    ) || $past(
        error_valid && (error_group == g)
    ));

    // Active follows enable, stop and work to send a cycle late, parked or not.
    a_active :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 active[g] == $past(
        grp_ctl[g].enable && !stopped[g] && (pending[g] || !blocked[g])
    ));

    // Owed follows a cycle late from a group that is active, not parked, and
    // holds a positive credit of at least twice the credited total of the
    // last pick.
    a_owed :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 owed[g] == $past(
        group_active[g] && !parked[g] && int'($signed(credit[g])) >= 2 * int'(last_total)
        && credit[g] != '0
    ));

    a_owed_active :
    assert property (@(posedge clk) disable iff (!rst_n) owed[g] |-> active[g]);

    a_disable_done_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) disable_done[g] |-> !grp_ctl[g].enable);

    a_disable_done_idle :
    assert property (@(posedge clk) disable iff (!rst_n) disable_done[g] |-> waiting[g] == '0);

    // The DMA holds at most one job per transmit-buffer slot
    a_waiting_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) waiting[g] <= 5'(TX_SLOTS));

    // The DMA takes no release record of a group whose disable is done.
    a_disable_done_no_release :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        release_busy[g]
    ) |-> !$past(
        disable_done[g]
    ));
  end

  a_data_notice :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> $past(
      job_valid && job_ready && !job.repair
  ));

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, req_valid, data_valid, hold.valid, disable_done}
  ));

endmodule
