// Child addresses, child ACK table and child liveness of the aggregator.
module sal_aggr_table
  import sal_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,

  // CONFIGURATION
  input  grp_ctl_t [GROUPS-1:0]   regs_table_grp_ctl,
  input  logic [3:0]              regs_table_missed_limit,
  input  logic     [GROUPS-1:0]   regs_table_grp_open,
  input  logic     [GROUPS-1:0]   regs_table_grp_close,
  output logic                    table_init_done,

  // CHILD FRAMES
  input  logic                    rx_table_ctl_valid,
  input  ctl_evt_t                rx_table_ctl,
  output logic                    table_rx_ctl_ready,

  // SOFTWARE ACCESS TO CHILD ADDRESSES
  input  logic                    regs_table_req_valid,
  input  logic                    regs_table_req_write,
  input  logic [6:0]              regs_table_req_index,
  input  logic [APB_DATA_W-1:0]   regs_table_req_wdata,
  output logic                    table_regs_rsp_valid,
  output logic [APB_DATA_W-1:0]   table_regs_rsp_data,

  // GROUP STATE OF THE SENDER
  input  psn_t     [GROUPS-1:0]   send_table_reported,
  input  logic     [GROUPS-1:0]   send_table_own_known,
  input  psn_t     [GROUPS-1:0]   track_table_highest,
  input  logic     [GROUPS-1:0]   send_table_scan,

  // RESULTS
  output psn_t     [GROUPS-1:0]   table_send_child_min,
  output logic     [GROUPS-1:0]   table_send_child_valid,
  output logic     [GROUPS-1:0]   table_send_gate_pending,
  output logic     [GROUPS-1:0]   table_send_need_scan,
  output logic                    table_filter_nack_valid,
  output nack_t                   table_filter_nack,
  input  logic                    filter_table_nack_ready,
  output logic     [STATS-1:0]    table_regs_stat,
  output logic [IRQ_CAUSES-1:0]   table_regs_irq
);

  localparam int unsigned ADDR_WORDS = GROUPS * CHILDREN;
  localparam int unsigned ADDR_INDEX_W = $clog2(ADDR_WORDS);
  localparam int unsigned MISS_W = 4;
  localparam int unsigned OFFSET_W = 10;
  localparam int unsigned ROW_W = CHILDREN * PSN_W;
  localparam psn_t ACK_REACH = psn_t'(WINDOW_PSNS);

  typedef struct packed {
    logic [CHILDREN-1:0]             alive;
    logic [CHILDREN-1:0]             known;
    logic [CHILDREN-1:0]             pending;
    logic [CHILDREN-1:0]             heard;
    logic [CHILDREN-1:0][MISS_W-1:0] miss;
    psn_t                            child_min;
    logic                            child_valid;
    logic                            drop_pending;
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
  } table_event_t;

  // INIT SWEEP
  logic                    init_active;
  logic [ADDR_INDEX_W:0]   init_count_q;

  assign init_active     = !init_count_q[ADDR_INDEX_W];
  assign table_init_done = !init_active;

  sal_reg #(
    .WIDTH(ADDR_INDEX_W + 1)
  ) u_init_count (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (init_active),
    .d    (init_count_q + 1'b1),
    .q    (init_count_q)
  );

  // FRAME STAGES
  // Stage one reads the child's configured address, stage two holds the
  // checked frame until its consumer takes it. A new frame enters only when
  // both are empty, which still keeps up with one frame every 6.76 cycles.
  logic                    frame_accept;
  logic                    s1_valid_q;
  ctl_evt_t                s1_event_q;
  logic                    s2_valid_q;
  ctl_evt_t                s2_event_q;
  logic                    s2_address_ok_q;
  logic                    s2_take;
  logic                    s2_is_ack;
  logic                    s2_drop;
  logic                    s2_to_table;
  logic                    address_ok_s1;
  logic [APB_DATA_W-1:0]   address_rdata;

  logic                    sw_pending_q;
  logic                    sw_write_q;
  logic [6:0]              sw_index_q;
  logic [APB_DATA_W-1:0]   sw_wdata_q;
  logic                    sw_grant;
  logic                    sw_read_done_q;

  assign table_rx_ctl_ready = table_init_done && !s1_valid_q && !s2_valid_q;
  assign frame_accept       = rx_table_ctl_valid && table_rx_ctl_ready;
  assign sw_grant           = sw_pending_q && table_init_done && !frame_accept;

  // CHILD ADDRESS RAM
  logic                    address_req;
  logic                    address_we;
  logic [ADDR_INDEX_W-1:0] address_index;
  logic [APB_DATA_W-1:0]   address_wdata;

  always_comb begin
    address_req   = 1'b0;
    address_we    = 1'b0;
    address_index = {rx_table_ctl.group, rx_table_ctl.child};
    address_wdata = '0;
    if (init_active) begin
      address_req   = 1'b1;
      address_we    = 1'b1;
      address_index = init_count_q[ADDR_INDEX_W-1:0];
    end else if (frame_accept) begin
      address_req = 1'b1;
    end else if (sw_grant) begin
      address_req   = 1'b1;
      address_we    = sw_write_q;
      address_index = sw_index_q;
      address_wdata = sw_wdata_q;
    end
  end

  sal_ram_1p #(
    .WORDS(ADDR_WORDS),
    .WIDTH(APB_DATA_W)
  ) u_address_ram (
    .clk  (clk),
    .req  (address_req),
    .we   (address_we),
    .addr (address_index),
    .wdata(address_wdata),
    .wmask('1),
    .rdata(address_rdata)
  );

  // SOFTWARE REQUEST
  sal_reg #(
    .WIDTH(1)
  ) u_sw_pending (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (regs_table_req_valid || sw_grant),
    .d    (regs_table_req_valid),
    .q    (sw_pending_q)
  );

  sal_reg_nr #(
    .WIDTH(1 + 7 + APB_DATA_W)
  ) u_sw_request (
    .clk(clk),
    .en (regs_table_req_valid),
    .d  ({regs_table_req_write, regs_table_req_index, regs_table_req_wdata}),
    .q  ({sw_write_q, sw_index_q, sw_wdata_q})
  );

  sal_reg #(
    .WIDTH(1)
  ) u_sw_done (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (sw_grant || sw_read_done_q),
    .d    (sw_grant),
    .q    (sw_read_done_q)
  );

  assign table_regs_rsp_valid = sw_read_done_q;
  assign table_regs_rsp_data  = sw_write_q ? sw_wdata_q : address_rdata;

  // STAGE ONE
  sal_reg #(
    .WIDTH(1)
  ) u_s1_valid (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (frame_accept || s1_valid_q),
    .d    (frame_accept),
    .q    (s1_valid_q)
  );

  sal_reg_nr #(
    .WIDTH($bits(ctl_evt_t))
  ) u_s1_event (
    .clk(clk),
    .en (frame_accept),
    .d  (rx_table_ctl),
    .q  (s1_event_q)
  );

  // Flags, level and source address are not needed past the address check
  logic unused_s2_fields;

  assign unused_s2_fields = ^{s2_event_q.flags, s2_event_q.level, s2_event_q.src_ip};
  assign address_ok_s1 = (address_rdata == s1_event_q.src_ip) &&
                         regs_table_grp_ctl[s1_event_q.group].child_mask[s1_event_q.child];

  // STAGE TWO
  sal_reg #(
    .WIDTH(1)
  ) u_s2_valid (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (s1_valid_q || s2_take),
    .d    (s1_valid_q),
    .q    (s2_valid_q)
  );

  sal_reg_nr #(
    .WIDTH($bits(ctl_evt_t) + 1)
  ) u_s2_event (
    .clk(clk),
    .en (s1_valid_q),
    .d  ({s1_event_q, address_ok_s1}),
    .q  ({s2_event_q, s2_address_ok_q})
  );

  // An ACK that arrives before the node has a base of its own cannot be
  // placed against a reported value, so it is ignored and the child's next
  // keepalive brings it in.
  assign s2_is_ack = s2_event_q.opcode == OP_ACK;
  assign s2_drop   = !s2_address_ok_q ||
                     (s2_is_ack && !send_table_own_known[s2_event_q.group]) ||
                     (!s2_is_ack && (s2_event_q.psn[BLOCK_SHIFT-1:0] != '0));

  assign table_filter_nack_valid  = s2_valid_q && !s2_drop && !s2_is_ack;
  assign table_filter_nack.group  = s2_event_q.group;
  assign table_filter_nack.base   = s2_event_q.psn;
  assign table_filter_nack.bitmap = s2_event_q.bitmap;

  // CHILD TABLE PIPELINE
  child_state_t [GROUPS-1:0] state_q;
  child_state_t [GROUPS-1:0] state_d;
  logic         [GROUPS-1:0] state_en;
  logic         [GROUPS-1:0] scan_pending_q;
  logic         [GROUPS-1:0] scan_pending_d;
  logic                      issue_busy_q;
  logic                      issue_valid;
  table_event_t              issue_event;
  logic                      c_valid_q;
  table_event_t              c_event_q;
  logic [ROW_W-1:0]          row_rdata;
  logic [ROW_W-1:0]          row_wdata;
  logic                      row_write;
  group_t                    drop_group;
  logic                      drop_found;
  group_t                    scan_group;
  logic                      scan_found;

  assign s2_to_table = s2_valid_q && !s2_drop && s2_is_ack;

  always_comb begin
    drop_found = 1'b0;
    drop_group = '0;
    scan_found = 1'b0;
    scan_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (state_q[g].drop_pending) begin
        drop_found = 1'b1;
        drop_group = group_t'(g);
      end
      if (scan_pending_q[g]) begin
        scan_found = 1'b1;
        scan_group = group_t'(g);
      end
    end
  end

  // Issue once every two cycles: the write back of the event in stage C
  // takes the RAM port in the cycle after its read.
  always_comb begin
    issue_valid = 1'b0;
    issue_event = '0;
    if (table_init_done && !issue_busy_q) begin
      if (s2_to_table) begin
        issue_valid       = 1'b1;
        issue_event.opcode = EV_ACK;
        issue_event.group = s2_event_q.group;
        issue_event.child = s2_event_q.child;
        issue_event.psn   = s2_event_q.psn;
      end else if (drop_found) begin
        issue_valid       = 1'b1;
        issue_event.opcode = EV_DROP;
        issue_event.group = drop_group;
      end else if (scan_found) begin
        issue_valid       = 1'b1;
        issue_event.opcode = EV_SCAN;
        issue_event.group = scan_group;
      end
    end
  end

  assign s2_take = s2_valid_q && (s2_drop || (s2_is_ack ? (issue_valid && issue_event.opcode == EV_ACK)
                                                         : filter_table_nack_ready));

  sal_reg #(
    .WIDTH(2)
  ) u_issue_state (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (issue_valid || issue_busy_q),
    .d    ({issue_valid, issue_valid}),
    .q    ({issue_busy_q, c_valid_q})
  );

  sal_reg_nr #(
    .WIDTH($bits(table_event_t))
  ) u_c_event (
    .clk(clk),
    .en (issue_valid),
    .d  (issue_event),
    .q  (c_event_q)
  );

  sal_ram_1p #(
    .WORDS(GROUPS),
    .WIDTH(ROW_W)
  ) u_child_ram (
    .clk  (clk),
    .req  (issue_valid || row_write),
    .we   (row_write),
    .addr (row_write ? c_event_q.group : issue_event.group),
    .wdata(row_wdata),
    .wmask('1),
    .rdata(row_rdata)
  );

  // STAGE C: EVENT RESULT
  child_state_t          c_state;
  child_state_t          c_update;
  child_state_t          c_next;
  psn_t [CHILDREN-1:0]   c_acks;
  psn_t [CHILDREN-1:0]   c_acks_next;
  psn_t                  c_reported;
  psn_t                  c_limit;
  psn_t                  c_offset;
  logic                  c_far;
  logic                  c_before_reported;
  logic [CHILDREN-1:0]   c_drop_candidates;
  logic [CHILDREN-1:0]   c_drop_one;
  logic                  c_ignored;
  logic                  c_readmit;
  logic                  c_dropped;
  logic [OFFSET_W-1:0]   c_offsets[CHILDREN];
  logic [OFFSET_W-1:0]   c_min_offset;
  logic [CHILDREN-1:0]   c_eligible;

  assign c_state    = state_q[c_event_q.group];
  assign c_acks     = row_rdata;
  assign c_reported = send_table_reported[c_event_q.group];
  assign c_limit    = track_table_highest[c_event_q.group] + 1'b1;
  assign c_offset   = c_event_q.psn - c_reported;
  assign c_before_reported = c_offset[PSN_W-1];
  assign c_far      = !c_before_reported && (c_offset > ACK_REACH);

  always_comb begin
    c_update      = c_state;
    c_acks_next = c_acks;
    c_ignored   = 1'b0;
    c_readmit   = 1'b0;
    c_drop_one  = '0;

    case (c_event_q.opcode)
      EV_ACK: begin
        c_update.heard[c_event_q.child] = 1'b1;
        c_update.miss[c_event_q.child]  = '0;
        if (c_far) begin
          c_ignored = 1'b1;
        end else if (c_state.alive[c_event_q.child] && c_state.known[c_event_q.child]) begin
          if (psn_before(c_event_q.psn, c_acks[c_event_q.child])) begin
            c_ignored = 1'b1;
          end else begin
            c_acks_next[c_event_q.child] = c_event_q.psn;
          end
        end else begin
          // First report after a restart, or a dropped child coming back:
          // anything behind the reported value was released without it.
          c_readmit = !c_state.alive[c_event_q.child];
          c_update.alive[c_event_q.child]   = 1'b1;
          c_update.known[c_event_q.child]   = 1'b1;
          c_update.pending[c_event_q.child] = 1'b0;
          c_acks_next[c_event_q.child] = c_before_reported ? c_reported : c_event_q.psn;
        end
      end
      EV_SCAN: begin
        for (int c = 0; c < CHILDREN; c++) begin
          if (c_state.alive[c]) begin
            if (c_state.heard[c]) begin
              c_update.heard[c] = 1'b0;
              c_update.miss[c]  = '0;
            end else if (!c_state.known[c] || psn_before(c_acks[c], c_limit)) begin
              if (c_state.miss[c] != '1) begin
                c_update.miss[c] = c_state.miss[c] + 1'b1;
              end
            end
          end
        end
      end
      default: begin
      end
    endcase

    // One child leaves per event; the rest follow in drop events.
    for (int c = 0; c < CHILDREN; c++) begin
      c_drop_candidates[c] = (c_event_q.opcode != EV_ACK) && c_update.alive[c] &&
                             (regs_table_missed_limit != '0) &&
                             (c_update.miss[c] >= regs_table_missed_limit);
    end
    for (int c = CHILDREN - 1; c >= 0; c--) begin
      if (c_drop_candidates[c]) begin
        c_drop_one = CHILDREN'(1) << c;
      end
    end
    c_update.alive   = c_update.alive & ~c_drop_one;
    c_update.known   = c_update.known & ~c_drop_one;
    c_update.pending = c_update.pending & ~c_drop_one;
    c_update.drop_pending = (c_drop_candidates & ~c_drop_one) != '0;
  end

  assign c_dropped = c_drop_one != '0;

  // Subtree minimum of the children, as offsets from the reported value
  always_comb begin
    c_next       = c_update;
    c_eligible   = c_update.alive & c_update.known;
    c_min_offset = '1;
    for (int c = 0; c < CHILDREN; c++) begin
      c_offsets[c] = c_eligible[c] ? OFFSET_W'(c_acks_next[c] - c_reported) : '1;
      if (c_offsets[c] < c_min_offset) begin
        c_min_offset = c_offsets[c];
      end
    end
    c_next.child_valid = c_eligible != '0;
    c_next.child_min   = c_reported + psn_t'(c_min_offset);
  end

  assign row_write = c_valid_q && (c_event_q.opcode == EV_ACK) && !c_ignored;
  assign row_wdata = c_acks_next;

  // GROUP STATE
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      state_d[g]  = state_q[g];
      state_en[g] = 1'b0;
      scan_pending_d[g] = (scan_pending_q[g] || send_table_scan[g]) &&
                          !(issue_valid && issue_event.opcode == EV_SCAN && issue_event.group == group_t'(g));
      if (regs_table_grp_open[g]) begin
        state_d[g]         = '0;
        state_d[g].alive   = regs_table_grp_ctl[g].child_mask;
        state_d[g].pending = regs_table_grp_ctl[g].child_mask;
        state_en[g]        = 1'b1;
        scan_pending_d[g]  = 1'b0;
      end else if (regs_table_grp_close[g]) begin
        state_d[g]        = '0;
        state_en[g]       = 1'b1;
        scan_pending_d[g] = 1'b0;
      end else if (c_valid_q && c_event_q.group == group_t'(g)) begin
        state_d[g]  = c_next;
        state_en[g] = 1'b1;
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_state
    sal_reg #(
      .WIDTH($bits(child_state_t))
    ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_en[g]),
      .d    (state_d[g]),
      .q    (state_q[g])
    );

    assign table_send_child_min[g]    = state_q[g].child_min;
    assign table_send_child_valid[g]  = state_q[g].child_valid;
    assign table_send_gate_pending[g] = state_q[g].pending != '0;
    assign table_send_need_scan[g]    = regs_table_grp_ctl[g].enable &&
                                        ((state_q[g].pending != '0) ||
                                         (state_q[g].child_valid &&
                                          psn_before(state_q[g].child_min, track_table_highest[g] + 1'b1)));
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
  always_comb begin
    table_regs_stat = '0;
    table_regs_irq  = '0;
    table_regs_stat[ST_CHILD_BAD_IP]  = s2_take && !s2_address_ok_q;
    table_regs_stat[ST_UNALIGNED]     = s2_take && s2_address_ok_q && !s2_is_ack &&
                                        (s2_event_q.psn[BLOCK_SHIFT-1:0] != '0);
    table_regs_stat[ST_ACK_IGNORED]   = (s2_take && s2_address_ok_q && s2_is_ack && s2_drop) ||
                                        (c_valid_q && (c_event_q.opcode == EV_ACK) && c_ignored);
    table_regs_stat[ST_CHILD_READMIT] = c_valid_q && (c_event_q.opcode == EV_ACK) && !c_ignored && c_readmit;
    table_regs_stat[ST_CHILD_DROP]    = c_valid_q && c_dropped;
    table_regs_irq[IRQ_CHILD_DROP]    = c_valid_q && c_dropped;
  end

endmodule
