// Child ACK table and child liveness of the aggregator.
module sal_aggr_table
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input  grp_ctl_t [GROUPS-1:0] regs_table_grp_ctl,
    input  logic     [       3:0] regs_table_missed_limit,
    input  logic     [GROUPS-1:0] regs_table_grp_open,
    input  logic     [GROUPS-1:0] regs_table_grp_close,
    input  epoch_t   [GROUPS-1:0] track_table_epoch,
    output logic                  table_init_done,

    // CHILD FRAMES
    input  logic     rx_table_ctl_valid,
    input  ctl_evt_t rx_table_ctl,
    output logic     table_rx_ctl_ready,

    // SOFTWARE ACCESS TO CHILD ADDRESSES
    input  logic                  regs_table_req_valid,
    input  logic                  regs_table_req_write,
    input  logic [           6:0] regs_table_req_index,
    input  logic [APB_DATA_W-1:0] regs_table_req_wdata,
    output logic                  table_regs_rsp_valid,
    output logic [APB_DATA_W-1:0] table_regs_rsp_data,

    // GROUP STATE OF THE SENDER
    input psn_t     [GROUPS-1:0] send_table_reported,
    input logic     [GROUPS-1:0] send_table_own_known,
    input psn_t     [GROUPS-1:0] send_table_limit,
    input seg_seq_t              send_table_seg_taken,
    input seg_seq_t              send_table_seg_queued,
    input logic     [GROUPS-1:0] send_table_scan,
    input logic     [GROUPS-1:0] send_table_expire,

    // RESULTS
    output psn_t  [    GROUPS-1:0] table_send_child_min,
    output logic  [    GROUPS-1:0] table_send_child_valid,
    output logic  [    GROUPS-1:0] table_send_gate_pending,
    output logic  [    GROUPS-1:0] table_send_partial,
    output logic  [    GROUPS-1:0] table_send_busy,
    output logic  [    GROUPS-1:0] table_send_need_scan,
    output logic  [    GROUPS-1:0] table_send_child_behind,
    output logic                   table_filter_nack_valid,
    output nack_t                  table_filter_nack,
    input  logic                   filter_table_nack_ready,
    output logic  [     STATS-1:0] table_regs_stat,
    output logic  [IRQ_CAUSES-1:0] table_regs_irq
);

  localparam int unsigned MISS_W = 4;
  localparam int unsigned ROW_W = CHILDREN * PSN_W;
  localparam psn_t FIRST_REACH = psn_t'(WINDOW_PSNS);

  // True when two or more bits are set. It stands in for the candidates left
  // after the drop pick, so it does not wait for the pick.
  function automatic logic more_than_one(input logic [CHILDREN-1:0] bits);
    logic any;
    logic two;
    any = 1'b0;
    two = 1'b0;
    for (int c = 0; c < CHILDREN; c++) begin
      two = two || (any && bits[c]);
      any = any || bits[c];
    end
    return two;
  endfunction

  typedef struct packed {
    logic [CHILDREN-1:0]             alive;         // not dropped
    logic [CHILDREN-1:0]             pending;       // no report since the enable
    logic [CHILDREN-1:0]             waiting;       // readmitted, still behind the reported value
    logic [CHILDREN-1:0]             partial;       // last ACK carried PARTIAL
    logic [CHILDREN-1:0]             heard;
    logic [CHILDREN-1:0][MISS_W-1:0] miss;
    logic                            drop_pending;
    logic                            expired;       // gate time passed
  } child_state_t;

  typedef enum logic [1:0] {
    EV_ACK,
    EV_SCAN,
    EV_DROP
  } event_e;

  typedef struct packed {
    event_e opcode;
    group_t group;
    child_t child;
    psn_t   psn;
    logic   partial;
  } table_event_t;

  // CHILD ADDRESSES
  logic     s2_valid_q;
  ctl_evt_t s2_event_q;
  logic     s2_address_ok_q;
  logic     s2_take;
  logic     s2_is_ack;
  logic     s2_drop;
  logic     s2_to_table;
  logic     s2_heard;
  psn_t     s2_limit;
  logic     s2_beyond;
  seg_seq_t s2_frames_owed;
  seg_seq_t s2_frames_open;
  logic     s2_owed;
  logic     s2_wait;
  logic     s2_old;

  sal_aggr_address u_address (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_address_grp_ctl   (regs_table_grp_ctl),
      .address_table_init_done(table_init_done),
      .rx_address_ctl_valid   (rx_table_ctl_valid),
      .rx_address_ctl         (rx_table_ctl),
      .address_rx_ctl_ready   (table_rx_ctl_ready),
      .regs_address_req_valid (regs_table_req_valid),
      .regs_address_req_write (regs_table_req_write),
      .regs_address_req_index (regs_table_req_index),
      .regs_address_req_wdata (regs_table_req_wdata),
      .address_regs_rsp_valid (table_regs_rsp_valid),
      .address_regs_rsp_data  (table_regs_rsp_data),
      .address_table_valid    (s2_valid_q),
      .address_table_event    (s2_event_q),
      .address_table_ok       (s2_address_ok_q),
      .table_address_take     (s2_take)
  );

  // Level, source address and the other flags are not needed past the
  // address check
  logic unused_s2_fields;

  assign unused_s2_fields = ^{s2_event_q.flags.reserved, s2_event_q.flags.last, s2_event_q.flags.released,
                              s2_event_q.level, s2_event_q.src_ip};

  // An ACK that finds the node without a base of its own, once the frames
  // queued before it are taken, cannot be placed against a reported value,
  // so it is ignored and the child's next keepalive brings it in.
  assign s2_is_ack = s2_event_q.opcode == OP_ACK;
  assign s2_drop   = !s2_address_ok_q || s2_old ||
                     (s2_is_ack && !send_table_own_known[s2_event_q.group] && !s2_wait) ||
                     (!s2_is_ack && (s2_event_q.psn[BLOCK_SHIFT-1:0] != '0));

  // OLD RUN
  // A child ACK or NACK that arrived before its group's close is dropped,
  // however many times the group was opened again meanwhile. The frame
  // receiver's queue marks it when the tracker's run count steps, in the
  // cycle after the disable, and the mark is kept here while the event
  // waits, from the low bit of the count, which flips at every step.
  logic s2_moved;
  logic s2_mark_q;

  assign s2_moved = s2_event_q.epoch[0] != track_table_epoch[s2_event_q.group][0];
  assign s2_old   = s2_event_q.stale || s2_mark_q
      || (s2_event_q.epoch != track_table_epoch[s2_event_q.group]);

  sal_reg u_s2_mark (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s2_take || (s2_valid_q && s2_moved && !s2_mark_q)),
      .d    (!s2_take),
      .q    (s2_mark_q)
  );

  assign table_filter_nack_valid = s2_valid_q && !s2_drop && !s2_is_ack;
  assign table_filter_nack.group = s2_event_q.group;
  assign table_filter_nack.base = s2_event_q.psn;
  assign table_filter_nack.bitmap = s2_event_q.bitmap;

  // A NACK from the configured address shows the child is there, unless it
  // is of an old run
  assign s2_heard = s2_take && s2_address_ok_q && !s2_is_ack && !s2_old;

  // CHILD ACK AFTER DATA OR SYNC
  // The tracker moves h and sets a joining group's base only as it takes
  // DATA, REPAIR, CONFIRM and SYNC frames from its queues, which may lag the
  // frames behind them. A child ACK beyond h + 1, or one that finds no own
  // base, therefore waits here until the tracker has counted every such
  // frame queued before it, and is judged after that. Events behind it wait
  // in arrival order, and the own tracker's ACKs and NACKs do not pass this
  // stage, so they are still taken.
  assign s2_limit = send_table_limit[s2_event_q.group];
  assign s2_beyond = (s2_event_q.psn != s2_limit) && !psn_earlier(s2_event_q.psn, s2_limit);
  // The ACK still owes frames while its stamp lies after the count taken and
  // at or before the count queued. Fewer than 2^SEG_SEQ_W frames are ever
  // queued and not counted (24 in the queues, and fewer than 20 taken while
  // the tracker holds its count for a first own ACK), so a stamp that has
  // fallen a whole wrap of the count behind, while the ACK sat in the frame
  // receiver, waits at most until the frames queued now are taken.
  assign s2_frames_owed = s2_event_q.seg_seq - send_table_seg_taken;
  assign s2_frames_open = send_table_seg_queued - send_table_seg_taken;
  assign s2_owed = (s2_frames_owed != '0) && (s2_frames_owed <= s2_frames_open);
  assign s2_wait = s2_is_ack && s2_owed && !s2_old
      && (s2_beyond || !send_table_own_known[s2_event_q.group]);

  // CHILD TABLE PIPELINE
  child_state_t [GROUPS-1:0] state_q;
  child_state_t [GROUPS-1:0] state_d;
  logic         [GROUPS-1:0] state_en;
  logic         [GROUPS-1:0] scan_pending_q;
  logic         [GROUPS-1:0] scan_pending_d;
  logic         [GROUPS-1:0] group_reset;
  logic         [GROUPS-1:0] drop_ready;
  logic                      issue_busy_q;
  logic                      issue_valid;
  table_event_t              issue_event;
  logic         [ ROW_W-1:0] row_rdata;
  logic                      row_write;
  logic         [ ROW_W-1:0] row_wdata;
  logic         [ ROW_W-1:0] row_wmask;
  group_t                    drop_group;
  logic                      drop_found;
  group_t                    scan_group;
  logic                      scan_found;
  logic                      r_valid_q;
  table_event_t              r_event_q;
  logic                      c_valid_q;
  table_event_t              c_event_q;
  logic                      b_write_q;
  logic                      b_held_q;
  group_t                    b_group_q;
  child_t                    b_child_q;
  psn_t                      b_psn_q;

  assign s2_to_table = s2_valid_q && !s2_drop && s2_is_ack && !s2_wait;
  assign group_reset = regs_table_grp_open | regs_table_grp_close;

  // The group in stage C writes its state at the end of this cycle, so its
  // stale drop flag must not issue a second drop event.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      drop_ready[g] = state_q[g].drop_pending && !(c_valid_q && (c_event_q.group == group_t'(g)));
    end
  end

  always_comb begin
    drop_found = 1'b0;
    drop_group = '0;
    scan_found = 1'b0;
    scan_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (drop_ready[g]) begin
        drop_found = 1'b1;
        drop_group = group_t'(g);
      end
      if (scan_pending_q[g]) begin
        scan_found = 1'b1;
        scan_group = group_t'(g);
      end
    end
  end

  // Issue at most every second cycle, and never in the cycle the write back
  // takes the RAM port. Write backs land three cycles after their read, so
  // the odd cycles left by a steady issue stay free for them.
  always_comb begin
    issue_valid = 1'b0;
    issue_event = '0;
    if (table_init_done && !issue_busy_q && !b_write_q) begin
      if (s2_to_table) begin
        issue_valid         = 1'b1;
        issue_event.opcode  = EV_ACK;
        issue_event.group   = s2_event_q.group;
        issue_event.child   = s2_event_q.child;
        issue_event.psn     = s2_event_q.psn;
        issue_event.partial = s2_event_q.flags.partial;
      end else if (drop_found) begin
        issue_valid        = 1'b1;
        issue_event.opcode = EV_DROP;
        issue_event.group  = drop_group;
      end else if (scan_found) begin
        issue_valid        = 1'b1;
        issue_event.opcode = EV_SCAN;
        issue_event.group  = scan_group;
      end
    end
  end

  assign s2_take = s2_valid_q && (s2_drop || (s2_is_ack ? (issue_valid && issue_event.opcode == EV_ACK)
                                                         : filter_table_nack_ready));

  sal_reg #(
      .WIDTH(1)
  ) u_issue_busy (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (issue_valid || issue_busy_q),
      .d    (issue_valid),
      .q    (issue_busy_q)
  );

  // The write back stores only the event's own lane
  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      row_wmask[c*PSN_W+:PSN_W] = (b_child_q == child_t'(c)) ? '1 : '0;
    end
  end

  sal_ram_1p #(
      .WORDS(GROUPS),
      .WIDTH(ROW_W),
      .MACRO(1'b1)
  ) u_child_ram (
      .clk  (clk),
      .req  (issue_valid || b_write_q),
      .we   (b_write_q),
      .addr (b_write_q ? b_group_q : issue_event.group),
      .wdata({CHILDREN{b_psn_q}}),
      .wmask(row_wmask),
      .rdata(row_rdata)
  );

  // STAGE R: READ
  // The macro's read data arrives late in the cycle, so it goes straight
  // into a register. The checks that need only the event are done here.
  psn_t                        r_reported;
  psn_t                        r_limit;
  logic                        r_before_reported;
  logic                        r_beyond;
  logic                        r_lag_far;
  logic         [CHILDREN-1:0] r_forward;
  logic                        r_forward_event_behind;
  logic                        r_forward_lane_behind;
  child_state_t                r_state;

  sal_reg #(
      .WIDTH(1)
  ) u_r_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (issue_valid || r_valid_q),
      .d    (issue_valid),
      .q    (r_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(table_event_t))
  ) u_r_event (
      .clk(clk),
      .en (issue_valid),
      .d  (issue_event),
      .q  (r_event_q)
  );

  assign r_reported        = send_table_reported[r_event_q.group];
  assign r_limit           = send_table_limit[r_event_q.group];
  assign r_before_reported = psn_earlier(r_event_q.psn, r_reported);
  assign r_beyond          = (r_event_q.psn != r_limit) && !psn_earlier(r_event_q.psn, r_limit);
  assign r_lag_far         = psn_diff(r_reported, r_event_q.psn) > FIRST_REACH;

  // The event before this one may have read its row ahead of the last write
  // back. The write back register holds that write until this event leaves
  // stage C, so its lane is taken from there.
  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      r_forward[c] = b_held_q && (b_group_q == r_event_q.group) && (b_child_q == child_t'(c));
    end
  end

  assign r_forward_event_behind = psn_earlier(r_event_q.psn, b_psn_q);
  assign r_forward_lane_behind  = psn_earlier(b_psn_q, r_limit);

  // The group's state is selected here and registered, so stage C does not
  // wait for the group select. Stage C is empty while an event sits in stage
  // R, and the heard and expiry updates of this cycle are applied to the
  // copy, so it matches the group's state during stage C.
  always_comb begin
    r_state = state_q[r_event_q.group];
    if (s2_heard && (s2_event_q.group == r_event_q.group)) begin
      r_state.heard[s2_event_q.child] = 1'b1;
    end
    if (send_table_expire[r_event_q.group]) begin
      r_state.expired      = 1'b1;
      r_state.drop_pending = r_state.drop_pending || (r_state.pending != '0);
    end
  end

  // STAGE C: EVENT RESULT
  logic         [   ROW_W-1:0] c_row_q;
  logic         [CHILDREN-1:0] c_forward;
  logic                        c_before_reported;
  logic                        c_beyond;
  logic                        c_lag_far;
  child_state_t                c_state;
  child_state_t                c_update;
  logic                        c_alive;
  psn_t         [CHILDREN-1:0] c_acks;
  psn_t         [CHILDREN-1:0] c_acks_next;
  psn_t                        c_limit;
  logic                        c_is_ack;
  logic                        c_live;
  logic                        c_first;
  logic                        c_behind_stored;
  logic                        c_forward_event_behind;
  logic                        c_forward_lane_behind;
  logic         [CHILDREN-1:0] c_event_behind;
  logic         [CHILDREN-1:0] c_lane_behind;
  logic                        c_too_far;
  logic                        c_ignored;
  logic                        c_readmit;
  logic                        c_dropped;
  logic         [CHILDREN-1:0] c_drop_candidates;
  logic         [CHILDREN-1:0] c_candidates_before;
  logic         [CHILDREN-1:0] c_ack_lane;
  logic         [CHILDREN-1:0] c_scan_raise;
  logic         [CHILDREN-1:0] c_drop_one;
  logic         [CHILDREN-1:0] c_counted;

  sal_reg #(
      .WIDTH(1)
  ) u_c_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (r_valid_q || c_valid_q),
      .d    (r_valid_q && !group_reset[r_event_q.group]),
      .q    (c_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(table_event_t) + ROW_W + 5 + CHILDREN + PSN_W)
  ) u_c_event (
      .clk(clk),
      .en(r_valid_q),
      .d({
        r_event_q,
        row_rdata,
        r_before_reported,
        r_beyond,
        r_lag_far,
        r_forward,
        r_forward_event_behind,
        r_forward_lane_behind,
        r_limit
      }),
      .q({
        c_event_q,
        c_row_q,
        c_before_reported,
        c_beyond,
        c_lag_far,
        c_forward,
        c_forward_event_behind,
        c_forward_lane_behind,
        c_limit
      })
  );

  // Every lane is compared before the child's result is picked, so the child
  // select does not wait for the compare. A forwarded lane takes the compares
  // made in stage R.
  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      c_acks[c] = c_forward[c] ? b_psn_q : c_row_q[c*PSN_W+:PSN_W];
      c_event_behind[c] = c_forward[c] ? c_forward_event_behind :
          psn_earlier(c_event_q.psn, c_row_q[c*PSN_W+:PSN_W]);
      c_lane_behind[c] = c_forward[c] ? c_forward_lane_behind :
          psn_earlier(c_row_q[c*PSN_W+:PSN_W], c_limit);
    end
  end

  sal_reg_nr #(
      .WIDTH($bits(child_state_t) + CHILDREN)
  ) u_c_state (
      .clk(clk),
      .en (r_valid_q),
      .d  ({r_state, CHILDREN'(1) << r_event_q.child}),
      .q  ({c_state, c_ack_lane})
  );

  assign c_is_ack = c_event_q.opcode == EV_ACK;
  assign c_live   = c_valid_q && regs_table_grp_ctl[c_event_q.group].enable &&
                    !regs_table_grp_close[c_event_q.group];
  assign c_alive = (c_state.alive & c_ack_lane) != '0;
  assign c_first = (c_state.pending & c_ack_lane) != '0;

  // Child ACK acceptance
  assign c_behind_stored = (c_ack_lane & c_state.alive & ~c_state.pending & c_event_behind) != '0;
  assign c_too_far = c_first && c_before_reported && c_lag_far;
  assign c_ignored = c_is_ack && (c_beyond || c_behind_stored || c_too_far);

  always_comb begin
    c_update    = c_state;
    c_acks_next = c_acks;
    c_readmit   = 1'b0;
    c_drop_one  = '0;

    case (c_event_q.opcode)
      EV_ACK: begin
        c_readmit = !c_ignored && !c_alive;
        for (int c = 0; c < CHILDREN; c++) begin
          if (!c_ignored && c_ack_lane[c]) begin
            c_update.heard[c]   = 1'b1;
            c_update.miss[c]    = '0;
            c_update.partial[c] = c_event_q.partial;
            c_acks_next[c]      = c_event_q.psn;
            if (!c_alive) begin
              c_update.alive[c]   = 1'b1;
              c_update.waiting[c] = c_before_reported;
            end else if (c_first) begin
              c_update.pending[c] = 1'b0;
              c_update.waiting[c] = 1'b0;
            end else if (!c_before_reported) begin
              c_update.waiting[c] = 1'b0;
            end
          end
        end
      end
      EV_SCAN: begin
        for (int c = 0; c < CHILDREN; c++) begin
          if (c_state.alive[c] && !c_state.pending[c]) begin
            if (c_state.heard[c]) begin
              c_update.heard[c] = 1'b0;
              c_update.miss[c]  = '0;
            end else if (c_lane_behind[c] && (c_state.miss[c] != '1)) begin
              c_update.miss[c] = c_state.miss[c] + 1'b1;
            end
          end
        end
      end
      default: begin
      end
    endcase

    // Drops: one child per scan or drop event, the rest follow in drop
    // events. An ACK event keeps the candidates waiting. Candidacy is formed
    // from the state before the event for both outcomes of the scan compare,
    // which then only picks one.
    for (int c = 0; c < CHILDREN; c++) begin
      c_candidates_before[c] = c_state.alive[c] &&
                               (c_state.pending[c] ? c_state.expired
                                                   : ((regs_table_missed_limit != '0) &&
                                                      (c_state.miss[c] >= regs_table_missed_limit)));
      c_scan_raise[c] = (regs_table_missed_limit != '0) &&
                        (((c_state.miss[c] != '1) ? c_state.miss[c] + 1'b1 : c_state.miss[c]) >=
                         regs_table_missed_limit);
      c_drop_candidates[c] = c_candidates_before[c];
      if ((c_event_q.opcode == EV_SCAN) && c_state.alive[c] && !c_state.pending[c]) begin
        c_drop_candidates[c] = !c_state.heard[c] && (c_lane_behind[c] ? c_scan_raise[c]
                                                                     : c_candidates_before[c]);
      end
    end
    if (!c_is_ack) begin
      for (int c = CHILDREN - 1; c >= 0; c--) begin
        if (c_drop_candidates[c]) begin
          c_drop_one = CHILDREN'(1) << c;
        end
      end
    end
    c_update.alive   = c_update.alive & ~c_drop_one;
    c_update.pending = c_update.pending & ~c_drop_one;
    c_update.waiting = c_update.waiting & ~c_drop_one;
    c_update.partial = c_update.partial & ~c_drop_one;
    c_update.heard   = c_update.heard & ~c_drop_one;

    // An ACK event leaves every other child's candidacy as it was and clears
    // the candidacy of a child whose ACK it takes, so the flag does not wait
    // for the ACK compare.
    if (c_is_ack) begin
      c_update.drop_pending = ((c_candidates_before & ~c_ack_lane) != '0) ||
                              (c_ignored && ((c_candidates_before & c_ack_lane) != '0));
    end else begin
      c_update.drop_pending = more_than_one(c_drop_candidates);
    end
  end

  assign c_dropped = c_drop_one != '0;
  assign c_counted = c_update.alive & ~c_update.pending & ~c_update.waiting;
  assign row_write = c_valid_q && c_is_ack && !c_ignored;
  assign row_wdata = c_acks_next;

  // STAGE B: WRITE BACK
  sal_reg #(
      .WIDTH(2)
  ) u_b_write (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (row_write || b_write_q),
      .d    ({row_write, 1'b1}),
      .q    ({b_write_q, b_held_q})
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W + CHILD_W + PSN_W)
  ) u_b_lane (
      .clk(clk),
      .en (row_write),
      .d  ({c_event_q.group, c_event_q.child, c_event_q.psn}),
      .q  ({b_group_q, b_child_q, b_psn_q})
  );

  // CHILD MINIMUM
  // The subtree minimum of the counted children is taken in two stages after
  // the event's result, by pairs. Counted values are at or after the reported
  // value r, except first reports since the enable, which are at most
  // FIRST_REACH behind it, so every pair within 2^23 - FIRST_REACH ahead of
  // r is ordered by its difference.
  psn_t [GROUPS-1:0] child_min;
  logic [GROUPS-1:0] child_valid;
  logic [GROUPS-1:0] child_behind;
  logic [GROUPS-1:0] min_busy;

  sal_aggr_min u_min (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_min_grp_reset    (group_reset),
      .send_min_limit        (send_table_limit),
      .table_min_valid       (c_valid_q),
      .table_min_group       (c_event_q.group),
      .table_min_counted     (c_counted),
      .table_min_acks        (row_wdata),
      .min_table_child_min   (child_min),
      .min_table_child_valid (child_valid),
      .min_table_child_behind(child_behind),
      .min_table_busy        (min_busy)
  );

  // GROUP STATE
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      state_d[g] = state_q[g];
      scan_pending_d[g] = (scan_pending_q[g] || send_table_scan[g]) &&
                          !(issue_valid && issue_event.opcode == EV_SCAN && issue_event.group == group_t'(g));
      if (c_valid_q && c_event_q.group == group_t'(g)) begin
        state_d[g] = c_update;
      end
      if (s2_heard && (s2_event_q.group == group_t'(g))) begin
        state_d[g].heard[s2_event_q.child] = 1'b1;
      end
      if (send_table_expire[g]) begin
        state_d[g].expired      = 1'b1;
        state_d[g].drop_pending = state_d[g].drop_pending || (state_d[g].pending != '0);
      end
      if (regs_table_grp_open[g]) begin
        state_d[g]         = '0;
        state_d[g].alive   = regs_table_grp_ctl[g].child_mask;
        state_d[g].pending = regs_table_grp_ctl[g].child_mask;
        scan_pending_d[g]  = 1'b0;
      end else if (regs_table_grp_close[g]) begin
        state_d[g]        = '0;
        scan_pending_d[g] = 1'b0;
      end
      state_en[g] = (c_valid_q && (c_event_q.group == group_t'(g))) ||
                    (s2_heard && (s2_event_q.group == group_t'(g))) || send_table_expire[g] ||
                    group_reset[g];
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_state
    logic [CHILDREN-1:0] dropped;

    sal_reg #(
        .WIDTH($bits(child_state_t))
    ) u_state (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (state_en[g]),
        .d    (state_d[g]),
        .q    (state_q[g])
    );

    assign dropped = regs_table_grp_ctl[g].child_mask & ~state_q[g].alive;

    assign table_send_child_min[g] = child_min[g];
    assign table_send_child_valid[g] = child_valid[g];
    assign table_send_child_behind[g] = child_behind[g];
    assign table_send_gate_pending[g] = state_q[g].pending != '0;
    assign table_send_busy[g]         = (r_valid_q && (r_event_q.group == group_t'(g))) ||
                                        (c_valid_q && (c_event_q.group == group_t'(g))) || min_busy[g];
    assign table_send_partial[g]      = (dropped != '0) || (state_q[g].waiting != '0) ||
                                        ((state_q[g].partial & state_q[g].alive) != '0);
    assign table_send_need_scan[g]    = regs_table_grp_ctl[g].enable &&
                                        ((state_q[g].waiting != '0) || child_behind[g]);
  end

  sal_reg #(
      .WIDTH(GROUPS)
  ) u_scan_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (scan_pending_d != scan_pending_q),
      .d    (scan_pending_d),
      .q    (scan_pending_q)
  );

  // STATISTICS
  // An event of a group that closed while it was in flight counts nothing
  always_comb begin
    table_regs_stat = '0;
    table_regs_irq = '0;
    table_regs_stat[ST_CHILD_BAD_IP] = s2_take && !s2_address_ok_q && !s2_old;
    table_regs_stat[ST_UNALIGNED]     = s2_take && s2_address_ok_q && !s2_is_ack && !s2_old &&
                                        (s2_event_q.psn[BLOCK_SHIFT-1:0] != '0);
    table_regs_stat[ST_ACK_IGNORED]   = (s2_take && s2_address_ok_q && s2_is_ack && s2_drop && !s2_old) ||
                                        (c_live && c_ignored);
    table_regs_stat[ST_CHILD_READMIT] = c_live && c_readmit;
    table_regs_stat[ST_CHILD_DROP] = c_live && c_dropped;
    table_regs_irq[IRQ_CHILD_DROP] = c_live && c_dropped;
  end

endmodule
