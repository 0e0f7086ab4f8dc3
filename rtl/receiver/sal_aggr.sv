// Aggregator: merges the children's ACKs and NACKs into one stream upstream.
module sal_aggr
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tick_us,

    // CONFIGURATION
    input  gcfg_t                 regs_aggr_gcfg,
    input  grp_ctl_t [GROUPS-1:0] regs_aggr_grp_ctl,
    input  logic     [GROUPS-1:0] regs_aggr_grp_open,
    input  logic     [GROUPS-1:0] regs_aggr_grp_close,
    output logic                  aggr_init_done,

    // CHILD FRAMES
    input  logic     rx_aggr_ctl_valid,
    input  ctl_evt_t rx_aggr_ctl,
    output logic     aggr_rx_ctl_ready,

    // OWN TRACKER
    input  logic                    track_aggr_ack_valid,
    input  group_psn_t              track_aggr_ack,
    input  logic                    track_aggr_nack_valid,
    input  nack_t                   track_aggr_nack,
    output logic                    aggr_track_nack_ready,
    input  psn_t       [GROUPS-1:0] track_aggr_highest,
    input  logic                    track_aggr_data_valid,
    input  group_t                  track_aggr_data_group,
    input  logic                    track_aggr_data_last,
    input  logic                    track_aggr_sync_valid,
    input  group_t                  track_aggr_sync_group,
    input  seg_seq_t                track_aggr_seg_seq,
    input  seg_seq_t                rx_aggr_seg_seq,
    input  epoch_t     [GROUPS-1:0] track_aggr_epoch,

    // UPSTREAM FRAMES
    output logic    aggr_tx_ctl_valid,
    output tx_ctl_t aggr_tx_ctl,
    input  logic    tx_aggr_ctl_ready,

    // CHILD ADDRESS REGISTERS
    input  logic                  regs_aggr_req_valid,
    input  logic                  regs_aggr_req_write,
    input  logic [          11:0] regs_aggr_req_addr,
    input  logic [APB_DATA_W-1:0] regs_aggr_req_wdata,
    output logic                  aggr_regs_rsp_valid,
    output logic [APB_DATA_W-1:0] aggr_regs_rsp_data,

    output psn_t [    GROUPS-1:0] aggr_regs_reported,
    output logic [     STATS-1:0] aggr_regs_stat,
    output logic [IRQ_CAUSES-1:0] aggr_regs_irq
);

  localparam int unsigned NACK_QUEUE = 4;
  localparam int unsigned HELD_INFLIGHT = 2;

  typedef struct packed {
    psn_t        own_ack;
    logic        own_known;
    psn_t        reported;
    long_timer_t since_ack;
    logic [3:0]  gate_intervals;
    timer_t      quiet;
    logic        last_seen;
    logic        sync_pending;
  } send_state_t;

  typedef struct packed {
    group_t group;
    psn_t   base;
    logic   from_child;
  } held_tag_t;

  // CHILD TABLE
  psn_t  [    GROUPS-1:0] table_child_min;
  logic  [    GROUPS-1:0] table_child_valid;
  logic  [    GROUPS-1:0] table_gate_pending;
  logic  [    GROUPS-1:0] table_partial;
  logic  [    GROUPS-1:0] table_busy;
  logic  [    GROUPS-1:0] table_need_scan;
  logic  [    GROUPS-1:0] table_child_behind;
  logic  [    GROUPS-1:0] send_scan;
  logic  [    GROUPS-1:0] send_expire;
  logic  [    GROUPS-1:0] own_known;
  psn_t  [    GROUPS-1:0] reported;
  logic                   table_init_done;
  logic                   held_init_done;
  logic                   table_nack_valid;
  nack_t                  table_nack;
  logic                   table_nack_ready;
  logic  [     STATS-1:0] table_stat;
  logic  [IRQ_CAUSES-1:0] table_irq;
  psn_t  [    GROUPS-1:0] limit_q;
  // Only the child index of the request address and part of the global
  // configuration reach this unit
  logic                   unused_inputs;

  assign unused_inputs = ^{regs_aggr_req_addr[11:7], regs_aggr_gcfg.node_mac, regs_aggr_gcfg.node_ip,
                           regs_aggr_gcfg.udp_port, regs_aggr_gcfg.ip_ttl, regs_aggr_gcfg.prescale,
                           regs_aggr_gcfg.supp_interval_us, regs_aggr_gcfg.retry_us,
                           regs_aggr_gcfg.tail_interval_us, regs_aggr_gcfg.pace_rate,
                           regs_aggr_gcfg.park_limit};

  // LIVE GROUPS
  // A group stops being live in the cycle of its close, so nothing of it is
  // loaded for upstream from the close's pready on.
  logic [GROUPS-1:0] group_live;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_live[g] = regs_aggr_grp_ctl[g].enable && !regs_aggr_grp_close[g];
    end
  end

  // TRACKER LIMIT
  // The next PSN to expect (h + 1) is registered here, so no compare waits on
  // the increment or on the tracker's logic ahead of its highest PSN. The
  // tracker's count of frames taken is registered with it, so the two stay in
  // step, and so is the frame receiver's count of frames queued.
  seg_seq_t seg_taken_q;
  seg_seq_t seg_queued_q;

  sal_reg #(
      .WIDTH(SEG_SEQ_W)
  ) u_seg_queued (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seg_queued_q != rx_aggr_seg_seq),
      .d    (rx_aggr_seg_seq),
      .q    (seg_queued_q)
  );

  sal_reg #(
      .WIDTH(SEG_SEQ_W)
  ) u_seg_taken (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seg_taken_q != track_aggr_seg_seq),
      .d    (track_aggr_seg_seq),
      .q    (seg_taken_q)
  );

  for (genvar g = 0; g < GROUPS; g++) begin : g_limit
    psn_t limit_d;

    assign limit_d = track_aggr_highest[g] + 1'b1;

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_limit (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (limit_d != limit_q[g]),
        .d    (limit_d),
        .q    (limit_q[g])
    );
  end

  sal_aggr_table u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_table_grp_ctl     (regs_aggr_grp_ctl),
      .regs_table_missed_limit(regs_aggr_gcfg.missed_limit),
      .regs_table_grp_open    (regs_aggr_grp_open),
      .regs_table_grp_close   (regs_aggr_grp_close),
      .track_table_epoch      (track_aggr_epoch),
      .table_init_done        (table_init_done),
      .rx_table_ctl_valid     (rx_aggr_ctl_valid),
      .rx_table_ctl           (rx_aggr_ctl),
      .table_rx_ctl_ready     (aggr_rx_ctl_ready),
      .regs_table_req_valid   (regs_aggr_req_valid),
      .regs_table_req_write   (regs_aggr_req_write),
      .regs_table_req_index   (regs_aggr_req_addr[6:0]),
      .regs_table_req_wdata   (regs_aggr_req_wdata),
      .table_regs_rsp_valid   (aggr_regs_rsp_valid),
      .table_regs_rsp_data    (aggr_regs_rsp_data),
      .send_table_reported    (reported),
      .send_table_own_known   (own_known),
      .send_table_limit       (limit_q),
      .send_table_seg_taken   (seg_taken_q),
      .send_table_seg_queued  (seg_queued_q),
      .send_table_scan        (send_scan),
      .send_table_expire      (send_expire),
      .table_send_child_min   (table_child_min),
      .table_send_child_valid (table_child_valid),
      .table_send_gate_pending(table_gate_pending),
      .table_send_partial     (table_partial),
      .table_send_busy        (table_busy),
      .table_send_need_scan   (table_need_scan),
      .table_send_child_behind(table_child_behind),
      .table_filter_nack_valid(table_nack_valid),
      .table_filter_nack      (table_nack),
      .filter_table_nack_ready(table_nack_ready),
      .table_regs_stat        (table_stat),
      .table_regs_irq         (table_irq)
  );

  // ACK INTERVAL
  // One interval counter serves every group. It runs only while some group
  // has a child to watch, so an idle node keeps it still.
  long_timer_t interval_q;
  logic        interval_run;
  logic        interval_end;

  assign interval_run = (table_need_scan != '0) && tick_us;
  assign interval_end = interval_run && (interval_q + 1'b1 >= regs_aggr_gcfg.ack_interval_us);
  assign send_scan    = interval_end ? table_need_scan : '0;

  sal_reg #(
      .WIDTH(LONG_TIMER_W)
  ) u_interval (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (interval_run || ((table_need_scan == '0) && (interval_q != '0))),
      .d    ((interval_end || (table_need_scan == '0)) ? '0 : interval_q + 1'b1),
      .q    (interval_q)
  );

  // SEND STATE PER GROUP
  send_state_t [GROUPS-1:0] state_q;
  send_state_t [GROUPS-1:0] state_d;
  logic        [GROUPS-1:0] state_en;
  psn_t        [GROUPS-1:0] minimum;
  logic        [GROUPS-1:0] want_ack;
  logic                     ack_found;
  group_t                   ack_group;
  logic                     ack_sent;
  logic                     nack_out_valid;
  nack_t                    nack_out;
  logic                     nack_out_pop;

  // SUBTREE MINIMUM
  // The minimum over the own value and the counted children is registered,
  // and so is whether the own value is behind the limit. Both follow their
  // inputs one cycle later, so a group whose own value or table has just
  // changed sends nothing in that cycle. No ACK of a group leaves while the
  // table holds an event of that group either, so the value committed always
  // matches the table state that opened the gate.
  psn_t        [GROUPS-1:0] minimum_d;
  logic        [GROUPS-1:0] own_behind_d;
  logic        [GROUPS-1:0] own_behind_q;
  logic        [GROUPS-1:0] settle_d;
  logic        [GROUPS-1:0] settle_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      minimum_d[g] = state_q[g].own_ack;
      if (table_child_valid[g] && psn_before(table_child_min[g], state_q[g].own_ack)) begin
        minimum_d[g] = table_child_min[g];
      end
      own_behind_d[g] = psn_before(state_q[g].own_ack, limit_q[g]);
      settle_d[g] = table_busy[g] || regs_aggr_grp_open[g] || regs_aggr_grp_close[g] ||
                    (track_aggr_ack_valid && (track_aggr_ack.group == group_t'(g)));
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_minimum
    sal_reg #(
        .WIDTH(PSN_W)
    ) u_minimum (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (settle_q[g]),
        .d    (minimum_d[g]),
        .q    (minimum[g])
    );
  end

  sal_reg #(
      .WIDTH(2 * GROUPS)
  ) u_settle (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((settle_d != settle_q) || (own_behind_d != own_behind_q)),
      .d    ({settle_d, own_behind_d}),
      .q    ({settle_q, own_behind_q})
  );

  // Send triggers
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic changed;
      logic interval_done;
      logic quiet_done;
      logic outstanding;

      interval_done = state_q[g].since_ack >= regs_aggr_gcfg.ack_interval_us;
      quiet_done = state_q[g].quiet >= regs_aggr_gcfg.ack_quiet_us;
      changed = minimum[g] != state_q[g].reported;
      outstanding = own_behind_q[g] || table_child_behind[g];
      want_ack[g] = group_live[g] && state_q[g].own_known && !table_gate_pending[g] &&
                    !table_busy[g] && !settle_q[g] &&
                    ((changed && ((block_base(minimum[g]) != block_base(state_q[g].reported)) ||
          interval_done || (state_q[g].last_seen && quiet_done))) ||
          (outstanding && interval_done) || state_q[g].sync_pending);
    end
  end

  // Restart gate timer. Before the gate opens the interval timer counts whole
  // ACK intervals from the enable, and at MISSED_LIMIT of them the table
  // drops the children that have not reported. MISSED_LIMIT 0 turns drops
  // off, so the gate then waits for every child.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      send_expire[g] = tick_us && regs_aggr_grp_ctl[g].enable && !regs_aggr_grp_open[g] &&
                       table_gate_pending[g] && (regs_aggr_gcfg.missed_limit != '0) &&
                       (state_q[g].gate_intervals + 1'b1 == regs_aggr_gcfg.missed_limit) &&
                       (32'(state_q[g].since_ack) + 1 >= 32'(regs_aggr_gcfg.ack_interval_us));
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic interval_done;
      logic quiet_done;
      logic gate_running;
      logic data_here;
      logic sync_here;
      logic own_here;

      interval_done = state_q[g].since_ack >= regs_aggr_gcfg.ack_interval_us;
      quiet_done = state_q[g].quiet >= regs_aggr_gcfg.ack_quiet_us;
      gate_running  = table_gate_pending[g] && (regs_aggr_gcfg.missed_limit != '0) &&
                      (state_q[g].gate_intervals < regs_aggr_gcfg.missed_limit);
      data_here = track_aggr_data_valid && (track_aggr_data_group == group_t'(g));
      sync_here = track_aggr_sync_valid && (track_aggr_sync_group == group_t'(g));
      own_here = track_aggr_ack_valid && (track_aggr_ack.group == group_t'(g));

      state_d[g] = state_q[g];
      if (tick_us && gate_running &&
          (32'(state_q[g].since_ack) + 1 >= 32'(regs_aggr_gcfg.ack_interval_us))) begin
        // The last gate interval leaves the timer expired, so the first ACK
        // is not held back by the interval rule.
        state_d[g].gate_intervals = state_q[g].gate_intervals + 1'b1;
        state_d[g].since_ack = send_expire[g] ? regs_aggr_gcfg.ack_interval_us : '0;
      end else if (tick_us && !interval_done) begin
        state_d[g].since_ack = state_q[g].since_ack + 1'b1;
      end
      if (tick_us && state_q[g].last_seen && !quiet_done) begin
        state_d[g].quiet = state_q[g].quiet + 1'b1;
      end
      if (data_here) begin
        state_d[g].quiet     = '0;
        state_d[g].last_seen = track_aggr_data_last;
      end
      if (sync_here) begin
        state_d[g].sync_pending = 1'b1;
      end
      if (own_here) begin
        state_d[g].own_ack   = track_aggr_ack.psn;
        state_d[g].own_known = 1'b1;
        if (!state_q[g].own_known) begin
          state_d[g].reported = track_aggr_ack.psn;
        end
      end
      if (ack_sent && (ack_group == group_t'(g))) begin
        state_d[g].reported     = minimum[g];
        state_d[g].since_ack    = '0;
        state_d[g].sync_pending = 1'b0;
      end

      if (regs_aggr_grp_open[g]) begin
        state_d[g]           = '0;
        state_d[g].own_known = !regs_aggr_grp_ctl[g].join_mode;
        state_d[g].own_ack   = regs_aggr_grp_ctl[g].start_psn;
        state_d[g].reported  = regs_aggr_grp_ctl[g].start_psn;
      end else if (regs_aggr_grp_close[g] || !regs_aggr_grp_ctl[g].enable) begin
        state_d[g] = state_q[g];
        state_d[g].own_known    = 1'b0;
        state_d[g].sync_pending = 1'b0;
        state_d[g].last_seen    = 1'b0;
      end

      state_en[g] = state_d[g] != state_q[g];
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_state
    sal_reg #(
        .WIDTH($bits(send_state_t))
    ) u_state (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (state_en[g]),
        .d    (state_d[g]),
        .q    (state_q[g])
    );

    assign own_known[g]          = state_q[g].own_known;
    assign reported[g]           = state_q[g].reported;
    assign aggr_regs_reported[g] = state_q[g].reported;
  end

  always_comb begin
    ack_found = 1'b0;
    ack_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (want_ack[g]) begin
        ack_found = 1'b1;
        ack_group = group_t'(g);
      end
    end
  end

  // UPSTREAM QUEUE
  // The next frame is loaded into an output register, so the request stays
  // stable until the frame transmitter takes it or its group closes.
  // Forwarded NACKs go ahead of ACKs, and an ACK commits its value when it is
  // loaded. A NACK of a closed group is dropped when it reaches the head.
  logic    out_valid_q;
  tx_ctl_t out_q;
  tx_ctl_t out_d;
  logic    out_load;
  logic    out_withdraw;
  logic    out_free;
  logic    nack_out_live;
  logic    nack_out_killed;

  assign nack_out_live = nack_out_valid && !nack_out_killed && group_live[nack_out.group];
  assign out_withdraw  = out_valid_q && regs_aggr_grp_close[out_q.group];
  assign out_free      = !out_valid_q || tx_aggr_ctl_ready || out_withdraw;
  assign out_load      = out_free && (nack_out_live || ack_found);
  assign nack_out_pop  = nack_out_valid && (!nack_out_live || out_load);
  assign ack_sent      = out_load && !nack_out_live;

  always_comb begin
    out_d = '0;
    if (nack_out_live) begin
      out_d.opcode = OP_NACK;
      out_d.group  = nack_out.group;
      out_d.psn    = nack_out.base;
      out_d.bitmap = nack_out.bitmap;
    end else begin
      out_d.opcode        = OP_ACK;
      out_d.group         = ack_group;
      out_d.psn           = minimum[ack_group];
      out_d.flags.partial = table_partial[ack_group];
    end
  end

  sal_reg #(
      .WIDTH(1)
  ) u_out_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (out_load || (out_valid_q && (tx_aggr_ctl_ready || out_withdraw))),
      .d    (out_load),
      .q    (out_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(tx_ctl_t))
  ) u_out (
      .clk(clk),
      .en (out_load),
      .d  (out_d),
      .q  (out_q)
  );

  assign aggr_tx_ctl_valid = out_valid_q;
  assign aggr_tx_ctl       = out_q;

  // NACK FILTER
  logic            held_req_valid;
  logic            held_req_ready;
  nack_t           held_req;
  logic            held_req_child;
  logic            held_rsp_valid;
  bitmap_t         held_rsp_fresh;
  bitmap_t         held_rsp_held;
  logic            tag_out_valid;
  held_tag_t       tag_out;
  logic      [1:0] tag_count;
  logic      [2:0] nack_queue_count;
  logic            queue_room;
  logic            nack_push;
  nack_t           nack_push_data;
  logic            nack_push_ready;
  logic            tag_in_ready;
  logic            unused_held;
  logic            unused_tag;
  logic            held_req_any;
  logic            held_req_live;
  logic            tag_live;

  assign unused_held           = ^held_rsp_held;
  assign unused_tag            = tag_out_valid ^ nack_push_ready ^ tag_in_ready;

  // Every request in flight keeps a place in the upstream NACK queue. A NACK
  // of a group that is not live is taken with the same ready and dropped, so
  // the ready depends on no input of this cycle.
  assign queue_room            = (32'(nack_queue_count) + 32'(tag_count)) < NACK_QUEUE;
  assign held_req              = table_nack_valid ? table_nack : track_aggr_nack;
  assign held_req_any          = table_nack_valid || track_aggr_nack_valid;
  assign held_req_live         = group_live[held_req.group];
  assign held_req_valid        = queue_room && held_req_any && held_req_live;
  assign held_req_child        = table_nack_valid;
  assign table_nack_ready      = queue_room && held_req_ready;
  assign aggr_track_nack_ready = queue_room && held_req_ready && !table_nack_valid;

  sal_held #(
      .GROUPS(GROUPS)
  ) u_filter (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick_us       (tick_us),
      .cfg_holdoff_us(regs_aggr_gcfg.holdoff_us),
      .group_clear   ('0),
      .init_done     (held_init_done),
      .req_valid     (held_req_valid),
      .req_ready     (held_req_ready),
      .req_group     (held_req.group),
      .req_base      (held_req.base),
      .req_bitmap    (held_req.bitmap),
      .rsp_valid     (held_rsp_valid),
      .rsp_fresh     (held_rsp_fresh),
      .rsp_held      (held_rsp_held)
  );

  sal_fifo #(
      .WIDTH($bits(held_tag_t)),
      .DEPTH(HELD_INFLIGHT)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (held_req_valid && held_req_ready),
      .in_ready (tag_in_ready),
      .in_data  ({held_req.group, held_req.base, held_req_child}),
      .out_valid(tag_out_valid),
      .out_ready(held_rsp_valid),
      .out_data (tag_out),
      .count    (tag_count)
  );

  assign nack_push             = held_rsp_valid && tag_live && (held_rsp_fresh != '0);
  assign nack_push_data.group  = tag_out.group;
  assign nack_push_data.base   = tag_out.base;
  assign nack_push_data.bitmap = held_rsp_fresh;

  sal_fifo #(
      .WIDTH($bits(nack_t)),
      .DEPTH(NACK_QUEUE)
  ) u_nack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nack_push),
      .in_ready (nack_push_ready),
      .in_data  (nack_push_data),
      .out_valid(nack_out_valid),
      .out_ready(nack_out_pop),
      .out_data (nack_out),
      .count    (nack_queue_count)
  );

  // CLOSE OF QUEUED NACKS
  // Flags beside the tag FIFO and the NACK queue, kept in the same order by
  // their own pointers, mark the entries of a group closed since they were
  // queued.
  localparam int unsigned TAG_PTR_W = $clog2(HELD_INFLIGHT);
  localparam int unsigned QUEUE_PTR_W = $clog2(NACK_QUEUE);

  logic   [  TAG_PTR_W-1:0] tag_write_q;
  logic   [  TAG_PTR_W-1:0] tag_read_q;
  group_t [HELD_INFLIGHT-1:0] tag_group_q;
  logic   [HELD_INFLIGHT-1:0] tag_killed_q;
  logic   [QUEUE_PTR_W-1:0] queue_write_q;
  logic   [QUEUE_PTR_W-1:0] queue_read_q;
  group_t [   NACK_QUEUE-1:0] queue_group_q;
  logic   [   NACK_QUEUE-1:0] queue_killed_q;

  sal_reg #(
      .WIDTH(2 * TAG_PTR_W + 2 * QUEUE_PTR_W)
  ) u_close_pointers (
      .clk(clk),
      .rst_n(rst_n),
      .en((held_req_valid && held_req_ready) || held_rsp_valid || nack_push || nack_out_pop),
      .d({
        (held_req_valid && held_req_ready) ? tag_write_q + 1'b1 : tag_write_q,
        held_rsp_valid ? tag_read_q + 1'b1 : tag_read_q,
        nack_push ? queue_write_q + 1'b1 : queue_write_q,
        nack_out_pop ? queue_read_q + 1'b1 : queue_read_q
      }),
      .q({tag_write_q, tag_read_q, queue_write_q, queue_read_q})
  );

  for (genvar t = 0; t < HELD_INFLIGHT; t++) begin : g_tag_close
    logic write;

    assign write = held_req_valid && held_req_ready && (tag_write_q == TAG_PTR_W'(t));

    sal_reg_nr #(
        .WIDTH(GROUP_W)
    ) u_group (
        .clk(clk),
        .en (write),
        .d  (held_req.group),
        .q  (tag_group_q[t])
    );

    sal_reg u_killed (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write || regs_aggr_grp_close[tag_group_q[t]]),
        .d    (!write),
        .q    (tag_killed_q[t])
    );
  end

  for (genvar e = 0; e < NACK_QUEUE; e++) begin : g_queue_close
    logic write;

    assign write = nack_push && (queue_write_q == QUEUE_PTR_W'(e));

    sal_reg_nr #(
        .WIDTH(GROUP_W)
    ) u_group (
        .clk(clk),
        .en (write),
        .d  (nack_push_data.group),
        .q  (queue_group_q[e])
    );

    sal_reg u_killed (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write || regs_aggr_grp_close[queue_group_q[e]]),
        .d    (!write),
        .q    (queue_killed_q[e])
    );
  end

  assign tag_live        = !tag_killed_q[tag_read_q] && group_live[tag_out.group];
  assign nack_out_killed = queue_killed_q[queue_read_q];

  assign aggr_init_done  = table_init_done && held_init_done;

  // STATISTICS
  // Pulses and the interrupt cause leave through a register, so the
  // register block sees no logic of this unit ahead of its counters.
  logic [     STATS-1:0] stat_d;
  logic [IRQ_CAUSES-1:0] irq_d;

  always_comb begin
    stat_d = table_stat;
    stat_d[ST_NACK_SENT]      = out_valid_q && tx_aggr_ctl_ready && !out_withdraw && (out_q.opcode == OP_NACK);
    stat_d[ST_NACK_FORWARDED] = nack_push && tag_out.from_child;
    stat_d[ST_NACK_ABSORBED] = held_rsp_valid && tag_live && (held_rsp_fresh == '0);
    irq_d = table_irq;
  end

  sal_reg #(
      .WIDTH(STATS + IRQ_CAUSES)
  ) u_stat (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((stat_d != '0) || (irq_d != '0) || (aggr_regs_stat != '0) || (aggr_regs_irq != '0)),
      .d    ({stat_d, irq_d}),
      .q    ({aggr_regs_stat, aggr_regs_irq})
  );

endmodule
