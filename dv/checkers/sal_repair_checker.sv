// Assertions bound to the repair engine.
module sal_repair_checker
  import sal_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input grp_ctl_t   [   GROUPS-1:0] grp_ctl,
    input logic       [   GROUPS-1:0] grp_open,
    input logic       [   GROUPS-1:0] grp_close,
    input logic                       error_valid,
    input group_t                     error_group,
    input logic                       rx_valid,
    input logic                       rx_ready,
    input logic                       rx_stale,
    input logic                       req_valid,
    input logic                       rsp_valid,
    input psn_t       [   GROUPS-1:0] cumack,
    input psn_t       [   GROUPS-1:0] released,
    input psn_hold_t                  sched_hold,
    input psn_hold_t  [ TX_SLOTS-1:0] busy,
    input logic                       tx_valid,
    input logic                       tx_ready,
    input tx_ctl_t                    tx_ctl,
    input logic                       release_valid,
    input logic                       release_ready,
    input group_psn_t                 release_record,
    input logic                       sweep_active,
    input logic                       ram_read_s2,
    input logic                       ram_write_s4,
    input logic                       ram_write_s5,
    input logic                       held_req_valid,
    input logic                       held_req_ready,
    input logic                       held_rsp_valid,
    input logic                       valid_s1,
    input group_t                     group_s1,
    input logic                       issue,
    input logic                       valid_s2,
    input logic                       valid_s5,
    input logic                       push_valid,
    input logic       [          2:0] confirm_free,
    input logic       [          3:0] merge_hit,
    input psn_t       [   GROUPS-1:0] next,
    input psn_hold_t                  pop_hold,
    input logic                       live_s2,
    input group_t                     group_s2,
    input psn_t                       cumack_s2,
    input psn_t                       next_s2,
    input logic       [          2:0] eval_valid,
    input group_t     [          2:0] eval_group,
    input logic       [         10:0] eval_offset_s2,
    input logic       [         10:0] eval_min_s3,
    input psn_t                       eval_base_s3
);

  logic                 pop_outstanding_q;
  logic [ TX_SLOTS-1:0] busy_stale_q;
  logic [   GROUPS-1:0] group_event;  // opened, closed or stopped
  logic [   GROUPS-1:0] blocked_q;  // closed or stopped, until opened
  psn_t [   GROUPS-1:0] next_q;
  logic                 tx_load_q;  // the control output may take a new entry

  always_comb begin
    group_event = grp_open | grp_close;
    if (error_valid) begin
      group_event[error_group] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '0;
      tx_load_q <= 1'b1;
    end else begin
      blocked_q <= (blocked_q | group_event) & ~grp_open;
      tx_load_q <= !tx_valid || tx_ready;
    end
  end

  always_ff @(posedge clk) begin
    next_q <= next;
  end

  // A fetch that outlives a reopen of its group belongs to the old epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_stale_q <= '0;
    end else begin
      for (int slot = 0; slot < TX_SLOTS; slot++) begin
        if (!busy[slot].valid) begin
          busy_stale_q[slot] <= 1'b0;
        end else if (grp_open[busy[slot].group]) begin
          busy_stale_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_outstanding_q <= 1'b0;
    end else if (req_valid || rsp_valid) begin
      pop_outstanding_q <= req_valid;
    end
  end

  // INIT
  a_no_event_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !rx_ready);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // HANDSHAKES
  // A CONFIRM or SYNC and a release record are withdrawn only at an event of
  // their group.
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready && !group_event[tx_ctl.group] |=> tx_valid && $stable(
      tx_ctl
  ));

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready && !grp_open[release_record.group]
      && !grp_close[release_record.group] |=> release_valid
      && $stable(
      release_record
  ));

  // GROUP EVENTS
  // Nothing of a closed or stopped group is offered after the event, and a
  // SYNC carries the next PSN of the cycle it was taken in.
  a_tx_group_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> grp_ctl[tx_ctl.group].enable && !blocked_q[tx_ctl.group]);

  a_sync_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_load_q && (tx_ctl.opcode == OP_SYNC) |-> tx_ctl.psn == next_q[tx_ctl.group]);

  a_release_group_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> grp_ctl[release_record.group].enable);

  a_tx_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> (tx_ctl.opcode == OP_CONFIRM) || (tx_ctl.opcode == OP_SYNC));

  a_confirm_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (tx_ctl.opcode == OP_CONFIRM)
      |-> (tx_ctl.psn[BLOCK_SHIFT-1:0] == '0) && (tx_ctl.bitmap != '0));

  // POPS
  a_one_pop_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !pop_outstanding_q || rsp_valid);

  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pop_outstanding_q);

  // PIPELINE
  a_ram_port_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sweep_active, ram_read_s2, ram_write_s4, ram_write_s5}
  ));

  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |=> !valid_s2);

  a_holdoff_ready :
  assert property (@(posedge clk) disable iff (!rst_n) held_req_valid |-> held_req_ready);

  a_holdoff_answer :
  assert property (@(posedge clk) disable iff (!rst_n) held_rsp_valid == valid_s5);

  a_confirm_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (merge_hit == '0) |-> confirm_free != '0);

  // OLD RUNS
  // An event taken stale, or whose group is opened, closed or disabled while
  // it waits in stage 1, enters stage 2 dead.
  logic old_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_s1_q <= 1'b0;
    end else if (rx_valid && rx_ready) begin
      old_s1_q <= rx_stale;
    end else if (!valid_s1) begin
      old_s1_q <= 1'b0;
    end else if (group_event[group_s1] || !grp_ctl[group_s1].enable) begin
      old_s1_q <= 1'b1;
    end
  end

  a_old_run_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && (old_s1_q || group_event[group_s1] || !grp_ctl[group_s1].enable) |=> !live_s2);

  // RELEASE
  // The released PSN never passes the cumulative ACK nor a REPAIR that is
  // popped, offered or fetched.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    a_released_behind_cumack :
    assert property (@(posedge clk) disable iff (!rst_n) !psn_before(cumack[g], released[g]));

    a_released_forward :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        released[g]
    ) |-> $past(
        grp_open[g]
    ) || psn_before(
        $past(released[g]), released[g]
    ));

    a_released_behind_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_hold.valid && (sched_hold.group == g) |-> !psn_before(
        sched_hold.psn, released[g]
    ));

    a_released_behind_pop :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_hold.valid && (pop_hold.group == g) |-> !psn_before(
        pop_hold.psn, released[g]
    ));

    // An ACK of the group cannot issue while its pop is in stage 3 or 4, so
    // the pop's answer is never behind the cumulative ACK and the pop term
    // never holds the released PSN on its own.
    a_pop_not_behind_cumack :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_hold.valid && (pop_hold.group == g) |-> !psn_before(
        pop_hold.psn, cumack[g]
    ));

    // Facts that make the formal proof of a_released_behind_cumack inductive
    a_next_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        !grp_open[g] |-> (psn_t'(next[g] - block_base(
        cumack[g]
    )) <= psn_t'(WINDOW_PSNS)) && (psn_t'(next[g] - cumack[g]) <= psn_t'(WINDOW_PSNS)));

    a_stage2_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_s2 && live_s2 && (group_s2 == g)
        |-> (cumack_s2 == cumack[g]) && (psn_t'(next_s2 - cumack[g]) <= psn_t'(next[g] - cumack[g])));

    a_release_offset_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        eval_valid[1] && (eval_group[1] == g) |-> psn_t'(eval_offset_s2) <= psn_t'(cumack[g] - released[g]));

    a_release_minimum_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        eval_valid[2] && (eval_group[2] == g) |-> psn_t'(eval_min_s3) <= psn_t'(cumack[g] - released[g]));

    for (genvar slot = 0; slot < TX_SLOTS; slot++) begin : g_slot
      a_released_behind_fetch :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy[slot].valid && !busy_stale_q[slot] && (busy[slot].group == g)
          |-> !psn_before(
          busy[slot].psn, released[g]
      ));
    end
  end

  a_release_base_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_valid[2] |-> eval_base_s3 == released[eval_group[2]]);

  a_release_groups_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(eval_valid[0] && eval_valid[1] && (eval_group[0] == eval_group[1]))
      && !(eval_valid[0] && eval_valid[2] && (eval_group[0] == eval_group[2]))
      && !(eval_valid[1] && eval_valid[2] && (eval_group[1] == eval_group[2])));

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_done, rx_ready, rsp_valid, tx_valid, release_valid}
  ));

endmodule
