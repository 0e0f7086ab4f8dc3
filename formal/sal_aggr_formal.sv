// Subtree minimum and NACK union of the aggregator, on groups 0 and 1.
module sal_aggr_formal
  import sal_pkg::*;
#(
    parameter bit          CHECK_MINIMUM = 1'b1,
    parameter bit          CHECK_UNION   = 1'b1,
    parameter int unsigned LIVE_CHILDREN = CHILDREN,  // a power of two
    parameter bit          CHILD_NACKS   = 1'b1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    idle,               // held during the init sweeps
    input logic                    tick_us_in,
    input gcfg_t                   gcfg_in,
    input grp_ctl_t   [GROUPS-1:0] grp_ctl_in,
    input logic                    enable_write_in,    // a GROUP_ENABLE write
    input logic       [GROUPS-1:0] enable_value_in,
    input logic                    child_valid_in,
    input ctl_evt_t                child_in,
    input logic                    own_ack_valid_in,
    input group_psn_t              own_ack_in,
    input logic                    own_nack_valid_in,
    input nack_t                   own_nack_in,
    input psn_t       [GROUPS-1:0] highest_in,
    input logic                    data_valid_in,
    input group_t                  data_group_in,
    input logic                    data_last_in,
    input logic                    sync_valid_in,
    input group_t                  sync_group_in,
    input logic                    tx_ready_in,
    input group_t                  watch_group_in,     // the NACK bit under watch
    input psn_t                    watch_base_in,
    input logic       [       5:0] watch_bit_in
);

  localparam int unsigned ACTIVE = 2;
  localparam int unsigned OWN_STEP_MAX = 2 * WINDOW_PSNS;
  localparam int unsigned HIGH_REACH = 1 << (PSN_W - 2);
  // No segments are modelled, so both segment counts and every stamp are
  // one constant and no child ACK waits for DATA.
  localparam seg_seq_t SEG_STAMP = '0;

  // STIMULUS
  // Frames name groups 0 and 1 only, so the state of the other groups folds
  // to constants and the model stays small.
  logic                    tick_us;
  gcfg_t                   gcfg;
  grp_ctl_t   [GROUPS-1:0] grp_ctl;
  grp_ctl_t   [GROUPS-1:0] grp_ctl_live;
  logic                    enable_write;
  logic       [GROUPS-1:0] enable_value;
  logic                    child_valid;
  ctl_evt_t                child;
  logic                    own_ack_valid;
  group_psn_t              own_ack;
  logic                    own_nack_valid;
  nack_t                   own_nack;
  psn_t       [GROUPS-1:0] highest;
  logic                    data_valid;
  group_t                  data_group;
  logic                    data_last;
  logic                    sync_valid;
  group_t                  sync_group;
  logic                    tx_ready;
  group_t                  watch_group;
  psn_t                    watch_base;
  logic       [       5:0] watch_bit;

  function automatic group_t active_group(input group_t group);
    return group_t'(group[0]);
  endfunction

  always_comb begin
    tick_us        = tick_us_in;
    gcfg           = gcfg_in;
    grp_ctl        = grp_ctl_in;
    enable_write   = enable_write_in;
    enable_value   = enable_value_in & GROUPS'((1 << ACTIVE) - 1);
    child_valid    = child_valid_in;
    child          = child_in;
    child.group    = active_group(child_in.group);
    child.child    = child_in.child & child_t'(LIVE_CHILDREN - 1);
    child.seg_seq  = SEG_STAMP;
    child.epoch    = '0;
    child.stale    = 1'b0;
    own_ack_valid  = own_ack_valid_in;
    own_ack        = own_ack_in;
    own_ack.group  = active_group(own_ack_in.group);
    own_nack_valid = own_nack_valid_in;
    own_nack       = own_nack_in;
    own_nack.group = active_group(own_nack_in.group);
    highest        = highest_in;
    data_valid     = data_valid_in;
    data_group     = active_group(data_group_in);
    data_last      = data_last_in;
    sync_valid     = sync_valid_in;
    sync_group     = active_group(sync_group_in);
    tx_ready       = tx_ready_in;
    watch_group    = active_group(watch_group_in);
    watch_base     = watch_base_in;
    watch_bit      = watch_bit_in;
    for (int g = 0; g < ACTIVE; g++) begin
      grp_ctl[g].child_mask = grp_ctl_in[g].child_mask & CHILDREN'((1 << LIVE_CHILDREN) - 1);
    end
    if (!CHILD_NACKS) begin
      child.opcode   = OP_ACK;
      own_nack_valid = 1'b0;
    end
    for (int g = ACTIVE; g < GROUPS; g++) begin
      grp_ctl[g] = '0;
      highest[g] = '0;
    end
    if (idle) begin
      tick_us        = '0;
      gcfg           = '0;
      grp_ctl        = '0;
      enable_write   = '0;
      enable_value   = '0;
      child_valid    = '0;
      child          = '0;
      own_ack_valid  = '0;
      own_ack        = '0;
      own_nack_valid = '0;
      own_nack       = '0;
      highest        = '0;
      data_valid     = '0;
      data_group     = '0;
      data_last      = '0;
      sync_valid     = '0;
      sync_group     = '0;
      tx_ready       = '0;
      watch_group    = '0;
      watch_base     = '0;
      watch_bit      = '0;
    end
  end

  // GROUP ENABLE
  // Enables change through register writes, at most one every two cycles.
  // A write pulses open or close and the new enable shows in the next cycle.
  logic [GROUPS-1:0] enable_q;
  logic [GROUPS-1:0] grp_open;
  logic [GROUPS-1:0] grp_close;
  logic              write_q;

  assign grp_open  = enable_write ? (enable_value & ~enable_q) : '0;
  assign grp_close = enable_write ? (enable_q & ~enable_value) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      write_q  <= 1'b0;
    end else begin
      if (enable_write) begin
        enable_q <= enable_value;
      end
      write_q <= enable_write;
    end
  end

  always_comb begin
    grp_ctl_live = grp_ctl;
    for (int g = 0; g < GROUPS; g++) begin
      grp_ctl_live[g].enable = enable_q[g];
    end
  end

  // AGGREGATOR
  logic                     init_done;
  logic                     child_ready;
  logic                     own_nack_ready;
  logic                     tx_valid;
  tx_ctl_t                  tx;
  logic                     rsp_valid;
  logic    [APB_DATA_W-1:0] rsp_data;
  psn_t    [    GROUPS-1:0] reported;
  logic    [     STATS-1:0] stat;
  logic    [IRQ_CAUSES-1:0] irq;

  sal_aggr u_aggr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tick_us              (tick_us),
      .regs_aggr_gcfg       (gcfg),
      .regs_aggr_grp_ctl    (grp_ctl_live),
      .regs_aggr_grp_open   (grp_open),
      .regs_aggr_grp_close  (grp_close),
      .aggr_init_done       (init_done),
      .rx_aggr_ctl_valid    (child_valid),
      .rx_aggr_ctl          (child),
      .aggr_rx_ctl_ready    (child_ready),
      .track_aggr_ack_valid (own_ack_valid),
      .track_aggr_ack       (own_ack),
      .track_aggr_nack_valid(own_nack_valid),
      .track_aggr_nack      (own_nack),
      .aggr_track_nack_ready(own_nack_ready),
      .track_aggr_highest   (highest),
      .track_aggr_data_valid(data_valid),
      .track_aggr_data_group(data_group),
      .track_aggr_data_last (data_last),
      .track_aggr_sync_valid(sync_valid),
      .track_aggr_sync_group(sync_group),
      .track_aggr_seg_seq   (SEG_STAMP),
      .rx_aggr_seg_seq      (SEG_STAMP),
      .track_aggr_epoch     ('0),
      .aggr_tx_ctl_valid    (tx_valid),
      .aggr_tx_ctl          (tx),
      .tx_aggr_ctl_ready    (tx_ready),
      .regs_aggr_req_valid  (1'b0),
      .regs_aggr_req_write  (1'b0),
      .regs_aggr_req_addr   ('0),
      .regs_aggr_req_wdata  ('0),
      .aggr_regs_rsp_valid  (rsp_valid),
      .aggr_regs_rsp_data   (rsp_data),
      .aggr_regs_reported   (reported),
      .aggr_regs_stat       (stat),
      .aggr_regs_irq        (irq)
  );

  // INPUT HISTORY
  logic                  idle_q;
  logic                  child_valid_q;
  logic                  child_ready_q;
  ctl_evt_t              child_q;
  logic                  own_nack_valid_q;
  logic                  own_nack_ready_q;
  nack_t                 own_nack_q;
  gcfg_t                 gcfg_q;
  grp_ctl_t [GROUPS-1:0] grp_ctl_q;
  group_t                watch_group_q;
  psn_t                  watch_base_q;
  logic     [       5:0] watch_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q           <= 1'b1;
      child_valid_q    <= 1'b0;
      child_ready_q    <= 1'b0;
      own_nack_valid_q <= 1'b0;
      own_nack_ready_q <= 1'b0;
    end else begin
      idle_q           <= idle;
      child_valid_q    <= child_valid;
      child_ready_q    <= child_ready;
      own_nack_valid_q <= own_nack_valid;
      own_nack_ready_q <= own_nack_ready;
    end
  end

  always_ff @(posedge clk) begin
    child_q       <= child;
    own_nack_q    <= own_nack;
    gcfg_q        <= gcfg;
    grp_ctl_q     <= grp_ctl;
    watch_group_q <= watch_group;
    watch_base_q  <= watch_base;
    watch_bit_q   <= watch_bit;
  end

  // OWN VALUE
  // The own value of a group is the start PSN from an open without join, then
  // every ACK of the tracker taken while the group is enabled, each less than
  // two windows ahead of the last. The highest PSN + 1 of a group with a known
  // own value is at or after both the own and the reported value and less
  // than 2^22 ahead of them, so every value a child may report is ordered
  // against the reported value. It never moves back while the group stays
  // enabled.
  psn_t [ACTIVE-1:0] own_value_q;
  logic [ACTIVE-1:0] own_known_q;
  logic [ACTIVE-1:0] own_taken;

  for (genvar g = 0; g < ACTIVE; g++) begin : g_own
    assign own_taken[g] = own_ack_valid && (own_ack.group == group_t'(g)) && enable_q[g] && !grp_close[g];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_value_q <= '0;
      own_known_q <= '0;
    end else begin
      for (int g = 0; g < ACTIVE; g++) begin
        if (grp_open[g]) begin
          own_value_q[g] <= grp_ctl[g].start_psn;
          own_known_q[g] <= !grp_ctl[g].join_mode;
        end else if (grp_close[g]) begin
          own_known_q[g] <= 1'b0;
        end else if (own_taken[g]) begin
          own_value_q[g] <= own_ack.psn;
          own_known_q[g] <= 1'b1;
        end
      end
    end
  end

  // h + 1 of the cycle before, and whether the group was enabled with an own
  // value then
  psn_t [ACTIVE-1:0] limit_q;
  logic [ACTIVE-1:0] limit_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q       <= '0;
      limit_known_q <= '0;
    end else begin
      for (int g = 0; g < ACTIVE; g++) begin
        limit_q[g]       <= highest[g] + 1'b1;
        limit_known_q[g] <= own_known_q[g] && enable_q[g] && !grp_open[g] && !grp_close[g];
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    assume (rst_n);
    assume (!idle);
    assume ((child.opcode == OP_ACK) || (child.opcode == OP_NACK));
    assume (!(enable_write && write_q));
    for (int g = 0; g < ACTIVE; g++) begin
      if (own_taken[g] && own_known_q[g]) begin
        assume (psn_t'(own_ack.psn - own_value_q[g]) < psn_t'(OWN_STEP_MAX));
      end
      if (own_known_q[g]) begin
        assume (psn_t'(highest[g] + 1'b1 - own_value_q[g]) < psn_t'(HIGH_REACH));
        assume (psn_t'(highest[g] + 1'b1 - reported[g]) < psn_t'(HIGH_REACH));
      end
      if (limit_known_q[g] && own_known_q[g]) begin
        assume (!psn_before(highest[g] + 1'b1, limit_q[g]));
      end
    end
  end

  // Frames wait unchanged until taken, and settings hold still.
  always_ff @(posedge clk) begin
    if (!idle_q) begin
      assume (!(child_valid_q && !child_ready_q) || (child_valid && (child == child_q)));
      assume (!(own_nack_valid_q && !own_nack_ready_q) || (own_nack_valid && (own_nack == own_nack_q)));
      assume (gcfg == gcfg_q);
      assume (grp_ctl == grp_ctl_q);
      assume (watch_group == watch_group_q);
      assume (watch_base == watch_base_q);
      assume (watch_bit == watch_bit_q);
    end
  end

  // CHILD ACKS AS STORED
  // The last ACK the table took from each child
  psn_t [ACTIVE-1:0][CHILDREN-1:0] child_ack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_ack_q <= '0;
    end else if (u_aggr.u_table.row_write && (u_aggr.u_table.c_event_q.group < ACTIVE)) begin
      child_ack_q[u_aggr.u_table.c_event_q.group[0]][u_aggr.u_table.c_event_q.child] <=
          u_aggr.u_table.c_event_q.psn;
    end
  end

  // MINIMUM
  // An ACK is checked when the aggregator commits its value, which is the
  // cycle it enters the output register. The value is never beyond the own
  // value nor beyond the stored ACK of any child counted then, and never
  // behind the group's last ACK since the open.
  logic                 ack_sent;
  tx_ctl_t              ack_out;
  logic    [ACTIVE-1:0] sent_q;
  psn_t    [ACTIVE-1:0] last_sent_q;

  assign ack_sent = u_aggr.ack_sent;
  assign ack_out  = u_aggr.out_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q      <= '0;
      last_sent_q <= '0;
    end else begin
      for (int g = 0; g < ACTIVE; g++) begin
        if (grp_open[g]) begin
          sent_q[g] <= 1'b0;
        end else if (ack_sent && (ack_out.group == group_t'(g))) begin
          sent_q[g]      <= 1'b1;
          last_sent_q[g] <= ack_out.psn;
        end
      end
    end
  end

  for (genvar g = 0; g < ACTIVE; g++) begin : g_minimum
    logic [CHILDREN-1:0] counted;
    logic                commit_here;

    assign counted = u_aggr.u_table.state_q[g].alive & ~u_aggr.u_table.state_q[g].pending
                     & ~u_aggr.u_table.state_q[g].waiting;
    assign commit_here = ack_sent && (ack_out.group == group_t'(g));

    always_ff @(posedge clk) begin
      if (CHECK_MINIMUM) begin
        assert (!commit_here || (own_known_q[g] && !psn_before(own_value_q[g], ack_out.psn)));
        assert (!(commit_here && sent_q[g]) || !psn_before(ack_out.psn, last_sent_q[g]));
        for (int c = 0; c < CHILDREN; c++) begin
          assert (!(commit_here && counted[c]) || !psn_before(child_ack_q[g][c], ack_out.psn));
        end
      end
    end
  end

  // UNION
  // A NACK sent upstream carries a PSN only if a NACK taken from a child or
  // from the own tracker asked for it.
  logic asked_q;
  logic child_asks;
  logic own_asks;
  logic nack_sent;

  assign child_asks = u_aggr.table_nack_valid && u_aggr.table_nack_ready
                      && (u_aggr.table_nack.group == watch_group) && (u_aggr.table_nack.base == watch_base)
                      && u_aggr.table_nack.bitmap[watch_bit];
  assign own_asks   = own_nack_valid && own_nack_ready && (own_nack.group == watch_group)
                      && (own_nack.base == watch_base) && own_nack.bitmap[watch_bit];
  assign nack_sent  = tx_valid && tx_ready && (tx.opcode == OP_NACK) && (tx.group == watch_group)
                      && (tx.psn == watch_base) && tx.bitmap[watch_bit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q <= 1'b0;
    end else if (!idle && (child_asks || own_asks)) begin
      asked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (CHECK_UNION && nack_sent) begin
      assert (asked_q);
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (!idle_q) begin
      cover (nack_sent);
      cover (ack_sent && (u_aggr.u_table.state_q[ack_out.group[0]].alive != '0));
      cover (u_aggr.u_table.c_valid_q && u_aggr.u_table.c_readmit && !u_aggr.u_table.c_ignored);
    end
  end

endmodule
