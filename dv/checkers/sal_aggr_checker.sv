// Assertions bound to the ports of the aggregator.
module sal_aggr_checker
  import sal_pkg::*;
#(
    // Own ACK in the top bits of the send state; alive, pending and waiting
    // in the top bits of the child table record
    parameter int unsigned SEND_STATE_W  = 75,
    parameter int unsigned TABLE_STATE_W = 74
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tick_us,
    input gcfg_t                       regs_aggr_gcfg,
    input grp_ctl_t   [    GROUPS-1:0] regs_aggr_grp_ctl,
    input logic       [    GROUPS-1:0] regs_aggr_grp_open,
    input logic       [    GROUPS-1:0] regs_aggr_grp_close,
    input logic                        aggr_init_done,
    input logic                        rx_aggr_ctl_valid,
    input ctl_evt_t                    rx_aggr_ctl,
    input logic                        aggr_rx_ctl_ready,
    input logic                        track_aggr_ack_valid,
    input group_psn_t                  track_aggr_ack,
    input logic                        track_aggr_nack_valid,
    input nack_t                       track_aggr_nack,
    input logic                        aggr_track_nack_ready,
    input epoch_t     [    GROUPS-1:0] track_aggr_epoch,
    input logic                        aggr_tx_ctl_valid,
    input tx_ctl_t                     aggr_tx_ctl,
    input logic                        tx_aggr_ctl_ready,
    input logic                        regs_aggr_req_valid,
    input logic                        aggr_regs_rsp_valid,
    input logic       [     STATS-1:0] aggr_regs_stat,
    input logic       [IRQ_CAUSES-1:0] aggr_regs_irq,

    // Internal state, packed as the send state and child table records
    input logic                                       ack_commit,
    input tx_ctl_t                                    ack_out,
    input logic     [  GROUPS-1:0]                    table_busy,
    input logic     [  GROUPS-1:0][ SEND_STATE_W-1:0] send_state,
    input logic     [  GROUPS-1:0][TABLE_STATE_W-1:0] table_state,
    input logic                                       row_write,
    input group_t                                     row_group,
    input psn_t     [CHILDREN-1:0]                    row_acks,
    input logic                                       compute_valid,
    input logic                                       row_read,
    input logic                                       row_write_back,
    input logic                                       read_valid,
    input group_t                                     compute_group,
    input psn_t     [CHILDREN-1:0]                    compute_acks,
    input logic                                       table_nack_valid,
    input logic                                       table_nack_ready,
    input nack_t                                      table_nack,
    input psn_t     [  GROUPS-1:0]                    limit,
    input seg_seq_t                                   seg_taken,
    input seg_seq_t                                   seg_queued,
    input logic     [  GROUPS-1:0]                    own_known,
    input logic                                       child_ack_issue,
    input logic                                       child_ack_ignored,
    input ctl_evt_t                                   child_ack_event
);

  // The gate may open this many microsecond ticks early, for the tick that
  // is in flight when the group is enabled.
  localparam int unsigned GATE_SLACK_US = 2;

  function automatic logic [STATS-1:0] aggr_stats();
    logic [STATS-1:0] mask;
    mask = '0;
    mask[ST_NACK_SENT] = 1'b1;
    mask[ST_NACK_FORWARDED] = 1'b1;
    mask[ST_NACK_ABSORBED] = 1'b1;
    mask[ST_CHILD_DROP] = 1'b1;
    mask[ST_CHILD_READMIT] = 1'b1;
    mask[ST_CHILD_BAD_IP] = 1'b1;
    mask[ST_ACK_IGNORED] = 1'b1;
    mask[ST_UNALIGNED] = 1'b1;
    return mask;
  endfunction

  localparam logic [STATS-1:0] AGGR_STATS = aggr_stats();

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic checks_on = 1'b0;

  // Assertions sample this flop instead of the reset, which the flops of the
  // design take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // FAILURE COUNT
  // The run stops at this many failed assertions, so a design that is stuck
  // cannot flood the log.
  localparam int unsigned FAILURES_FATAL = 100;

  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
    if (failures >= FAILURES_FATAL) begin
      $fatal(1, "sal_aggr_checker: %0d assertions failed", failures);
    end
  endfunction

  // REQUEST TRACKING
  logic rsp_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_owed_q <= 1'b0;
    end else if (regs_aggr_req_valid) begin
      rsp_owed_q <= 1'b1;
    end else if (aggr_regs_rsp_valid) begin
      rsp_owed_q <= 1'b0;
    end
  end

  // GATE TRACKING
  // A child counts as reported once any ACK with its index was taken, so the
  // gate check below can only be weaker than the rule, never stricter.
  logic [GROUPS-1:0][CHILDREN-1:0] reported_q;
  logic [GROUPS-1:0]               own_seen_q;
  logic [GROUPS-1:0]               join_q;
  logic [GROUPS-1:0][    US_W-1:0] open_us_q;
  logic [  US_W-1:0]               gate_us;

  assign gate_us = US_W'(regs_aggr_gcfg.missed_limit) * US_W'(regs_aggr_gcfg.ack_interval_us);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= '0;
      own_seen_q <= '0;
      join_q     <= '0;
      open_us_q  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (regs_aggr_grp_open[g]) begin
          reported_q[g] <= '0;
          own_seen_q[g] <= 1'b0;
          join_q[g]     <= regs_aggr_grp_ctl[g].join_mode;
          open_us_q[g]  <= '0;
        end else begin
          if (rx_aggr_ctl_valid && aggr_rx_ctl_ready && rx_aggr_ctl.opcode == OP_ACK
              && rx_aggr_ctl.group == group_t'(g)) begin
            reported_q[g][rx_aggr_ctl.child] <= 1'b1;
          end
          if (track_aggr_ack_valid && track_aggr_ack.group == group_t'(g)) begin
            own_seen_q[g] <= 1'b1;
          end
          if (tick_us && open_us_q[g] != '1) begin
            open_us_q[g] <= open_us_q[g] + 1'b1;
          end
        end
      end
    end
  end

  // INIT
  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!checks_on)
      !aggr_init_done |-> !aggr_rx_ctl_ready && !aggr_track_nack_ready && !aggr_tx_ctl_valid
      && !aggr_regs_rsp_valid)
  else failed("a_nothing_before_init");

  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!checks_on) aggr_init_done |=> aggr_init_done)
  else failed("a_init_stays_done");

  // HANDSHAKES
  // A frame on offer is withdrawn only by the close of its group
  a_tx_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      aggr_tx_ctl_valid && !tx_aggr_ctl_ready && !regs_aggr_grp_close[aggr_tx_ctl.group]
      |=> aggr_tx_ctl_valid && $stable(
      aggr_tx_ctl
  ))
  else failed("a_tx_held");

  // GROUP CLOSE
  // From the cycle after the close's pready no frame of the group is offered
  // while it stays disabled, and a frame on offer at the close is withdrawn.
  a_no_frame_of_disabled_group :
  assert property (@(posedge clk) disable iff (!checks_on)
      aggr_tx_ctl_valid |-> regs_aggr_grp_ctl[aggr_tx_ctl.group].enable)
  else failed("a_no_frame_of_disabled_group");

  a_frame_withdrawn_at_close :
  assert property (@(posedge clk) disable iff (!checks_on)
      aggr_tx_ctl_valid && regs_aggr_grp_close[aggr_tx_ctl.group]
      |=> !aggr_tx_ctl_valid || ($past(
      aggr_tx_ctl.group
  ) != aggr_tx_ctl.group))
  else failed("a_frame_withdrawn_at_close");

  // The up queue may mark its held head stale in place, so the mark may
  // rise while the rest of the event holds.
  ctl_evt_t rx_ctl_unmarked;

  always_comb begin
    rx_ctl_unmarked       = rx_aggr_ctl;
    rx_ctl_unmarked.stale = 1'b0;
  end

  a_rx_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      rx_aggr_ctl_valid && !aggr_rx_ctl_ready |=> rx_aggr_ctl_valid && $stable(
      rx_ctl_unmarked
  ) && (rx_aggr_ctl.stale || !$past(
      rx_aggr_ctl.stale
  )))
  else failed("a_rx_held");

  // The tracker withdraws an offered NACK only in the cycle its group's epoch moves.
  group_t own_nack_group_q;
  epoch_t own_nack_epoch_q;

  always_ff @(posedge clk) begin
    own_nack_group_q <= track_aggr_nack.group;
    own_nack_epoch_q <= track_aggr_epoch[track_aggr_nack.group];
  end

  a_own_nack_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      track_aggr_nack_valid && !aggr_track_nack_ready
      |=> (track_aggr_nack_valid && $stable(track_aggr_nack))
      || (!track_aggr_nack_valid && (track_aggr_epoch[own_nack_group_q] != own_nack_epoch_q)))
  else failed("a_own_nack_held");

  // SOFTWARE ACCESS
  a_rsp_answers_request :
  assert property (@(posedge clk) disable iff (!checks_on) aggr_regs_rsp_valid |-> rsp_owed_q)
  else failed("a_rsp_answers_request");

  a_one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!checks_on) regs_aggr_req_valid |-> !rsp_owed_q)
  else failed("a_one_request_at_a_time");

  // UPSTREAM FRAMES
  a_frame_opcode :
  assert property (@(posedge clk) disable iff (!checks_on)
      aggr_tx_ctl_valid |-> aggr_tx_ctl.opcode == OP_ACK || aggr_tx_ctl.opcode == OP_NACK)
  else failed("a_frame_opcode");

  a_ack_fields :
  assert property (@(posedge clk) disable iff (!checks_on)
      aggr_tx_ctl_valid && aggr_tx_ctl.opcode == OP_ACK |-> aggr_tx_ctl.bitmap == '0
      && aggr_tx_ctl.flags.reserved == '0 && !aggr_tx_ctl.flags.last && !aggr_tx_ctl.flags.released)
  else failed("a_ack_fields");

  a_nack_fields :
  assert property (@(posedge clk) disable iff (!checks_on)
      aggr_tx_ctl_valid && aggr_tx_ctl.opcode == OP_NACK |-> aggr_tx_ctl.psn[BLOCK_SHIFT-1:0] == '0
      && aggr_tx_ctl.bitmap != '0 && aggr_tx_ctl.flags == '0)
  else failed("a_nack_fields");

  // COUNTERS AND INTERRUPTS
  a_own_stats_only :
  assert property (@(posedge clk) disable iff (!checks_on) (aggr_regs_stat & ~AGGR_STATS) == '0)
  else failed("a_own_stats_only");

  a_child_drop_irq_only :
  assert property (@(posedge clk) disable iff (!checks_on)
      !aggr_regs_irq[IRQ_COMPLETION] && !aggr_regs_irq[IRQ_ERROR])
  else failed("a_child_drop_irq_only");

  // CHILD ACKS AS STORED
  psn_t [GROUPS-1:0][CHILDREN-1:0] child_ack_q;

  always_ff @(posedge clk) begin
    if (row_write) begin
      child_ack_q[row_group] <= row_acks;
    end
  end

  // One port for the table's reads and lane writes
  a_port_shared :
  assert property (@(posedge clk) disable iff (!checks_on) !(row_read && row_write_back))
  else failed("a_port_shared");

  // Stage C takes the group state registered in stage R, so the two stages
  // never hold events at once
  a_read_compute_apart :
  assert property (@(posedge clk) disable iff (!checks_on) !(read_valid && compute_valid))
  else failed("a_read_compute_apart");

  // The row a compute stage works on holds every write back, including one
  // that reached the RAM after the row was read
  for (genvar c = 0; c < CHILDREN; c++) begin : g_row
    logic known;

    assign known = table_state[compute_group][TABLE_STATE_W-CHILDREN+c]
        && !table_state[compute_group][TABLE_STATE_W-2*CHILDREN+c];

    a_row_current :
    assert property (@(posedge clk) disable iff (!checks_on)
        compute_valid && known |-> compute_acks[c] == child_ack_q[compute_group][c])
    else failed("a_row_current");
  end

  // LAST ACK SENT
  logic [GROUPS-1:0] sent_q;
  psn_t [GROUPS-1:0] last_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (regs_aggr_grp_open[g]) begin
          sent_q[g] <= 1'b0;
        end else if (ack_commit && (ack_out.group == group_t'(g))) begin
          sent_q[g] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ack_commit) begin
      last_sent_q[ack_out.group] <= ack_out.psn;
    end
  end

  // MINIMUM
  // An ACK is checked in the cycle its value is committed. It is taken from
  // the table as it stands, never beyond the own value or a counted child,
  // and never behind the last ACK of the group.
  for (genvar g = 0; g < GROUPS; g++) begin : g_minimum
    psn_t                own_ack;
    logic [CHILDREN-1:0] counted;
    logic                commit_here;

    assign own_ack = send_state[g][SEND_STATE_W-1-:PSN_W];
    assign counted = table_state[g][TABLE_STATE_W-1-:CHILDREN]
        & ~table_state[g][TABLE_STATE_W-1-CHILDREN-:CHILDREN]
        & ~table_state[g][TABLE_STATE_W-1-2*CHILDREN-:CHILDREN];
    assign commit_here = ack_commit && (ack_out.group == group_t'(g));

    a_ack_from_settled_table :
    assert property (@(posedge clk) disable iff (!checks_on) commit_here |-> !table_busy[g])
    else failed("a_ack_from_settled_table");

    a_ack_within_own :
    assert property (@(posedge clk) disable iff (!checks_on) commit_here |-> !psn_before(
        own_ack, ack_out.psn
    ))
    else failed("a_ack_within_own");

    a_ack_not_backwards :
    assert property (@(posedge clk) disable iff (!checks_on)
        commit_here && sent_q[g] |-> !psn_before(
        ack_out.psn, last_sent_q[g]
    ))
    else failed("a_ack_not_backwards");

    for (genvar c = 0; c < CHILDREN; c++) begin : g_child
      a_ack_within_child :
      assert property (@(posedge clk) disable iff (!checks_on)
          commit_here && counted[c] |-> !psn_before(
          child_ack_q[g][c], ack_out.psn
      ))
      else failed("a_ack_within_child");
    end
  end

  // UNION
  // A forwarded NACK asks only for PSNs that a NACK taken from a child or
  // from the own tracker asked for. The filter takes the table's NACK first,
  // so one update per cycle is enough.
  bitmap_t asked_q[logic [GROUP_W+PSN_W-1:0]];

  function automatic bitmap_t asked_bits(input group_t group, input psn_t base);
    return asked_q.exists({group, base}) ? asked_q[{group, base}] : '0;
  endfunction

  // A dynamic array takes only blocking writes, so the assertion may see the
  // update of the same edge. A NACK spends several cycles in the filter, so
  // that never lets a frame through. A close forgets what the group asked
  // for, so a NACK queued before it cannot leave after a later enable, and a
  // NACK of a group that is not enabled asks for nothing.
  function automatic logic nack_live(input group_t group);
    return regs_aggr_grp_ctl[group].enable && !regs_aggr_grp_close[group];
  endfunction

  always @(posedge clk) begin
    foreach (asked_q[key]) begin
      if (regs_aggr_grp_close[key[GROUP_W+PSN_W-1-:GROUP_W]]) begin
        asked_q.delete(key);
      end
    end
    if (table_nack_valid && table_nack_ready) begin
      if (nack_live(table_nack.group)) begin
        asked_q[{table_nack.group, table_nack.base}] =
            asked_bits(table_nack.group, table_nack.base) | table_nack.bitmap;
      end
    end else if (track_aggr_nack_valid && aggr_track_nack_ready) begin
      if (nack_live(track_aggr_nack.group)) begin
        asked_q[{track_aggr_nack.group, track_aggr_nack.base}] =
            asked_bits(track_aggr_nack.group, track_aggr_nack.base) | track_aggr_nack.bitmap;
      end
    end
  end

  a_nack_union :
  assert property (@(posedge clk) disable iff (!checks_on)
      aggr_tx_ctl_valid && tx_aggr_ctl_ready && (aggr_tx_ctl.opcode == OP_NACK)
      |-> (aggr_tx_ctl.bitmap & ~asked_bits(
      aggr_tx_ctl.group, aggr_tx_ctl.psn
  )) == '0)
  else failed("a_nack_union");

  // CHILD ACK AFTER DATA OR SYNC
  // A child ACK beyond h + 1 goes into the table, and one that finds the node
  // without a base of its own is ignored, only once the tracker has counted
  // every segment, CONFIRM and SYNC queued before it.
  logic     child_ack_beyond;
  seg_seq_t child_ack_frames_owed;
  seg_seq_t child_ack_frames_open;
  logic     child_ack_owes;

  assign child_ack_beyond = (child_ack_event.psn != limit[child_ack_event.group]) && !psn_earlier(
      child_ack_event.psn, limit[child_ack_event.group]
  );
  assign child_ack_frames_owed = child_ack_event.seg_seq - seg_taken;
  assign child_ack_frames_open = seg_queued - seg_taken;
  assign child_ack_owes = (child_ack_frames_owed != '0) && (child_ack_frames_owed <= child_ack_frames_open);

  a_child_ack_after_frames :
  assert property (@(posedge clk) disable iff (!checks_on)
      child_ack_issue && child_ack_beyond |-> !child_ack_owes)
  else failed("a_child_ack_after_frames");

  a_child_ack_base_after_frames :
  assert property (@(posedge clk) disable iff (!checks_on)
      child_ack_ignored && !own_known[child_ack_event.group] |-> !child_ack_owes)
  else failed("a_child_ack_base_after_frames");

  // RESTART GATE
  for (genvar g = 0; g < GROUPS; g++) begin : g_gate
    logic unreported;
    logic gate_time;

    assign unreported = (regs_aggr_grp_ctl[g].child_mask & ~reported_q[g]) != '0;
    assign gate_time  = 32'(open_us_q[g]) + GATE_SLACK_US >= 32'(gate_us);

    a_no_ack_before_own_base :
    assert property (@(posedge clk) disable iff (!checks_on)
        aggr_tx_ctl_valid && aggr_tx_ctl.opcode == OP_ACK && aggr_tx_ctl.group == group_t'(g)
        |-> !join_q[g] || own_seen_q[g])
    else failed("a_no_ack_before_own_base");

    a_no_ack_while_gated :
    assert property (@(posedge clk) disable iff (!checks_on)
        aggr_tx_ctl_valid && aggr_tx_ctl.opcode == OP_ACK && aggr_tx_ctl.group == group_t'(g)
        |-> !unreported || gate_time)
    else failed("a_no_ack_while_gated");
  end

endmodule
