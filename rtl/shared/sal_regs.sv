// APB register file with statistics counters and interrupt status.
module sal_regs
  import sal_pkg::*;
#(
    parameter int unsigned             BUILD         = BUILD_SOURCE,
    parameter logic        [STATS-1:0] STATS_PRESENT = '1
) (
    input logic clk,
    input logic rst_n,

    // APB SLAVE
    input  logic                  apb_regs_psel,
    input  logic                  apb_regs_penable,
    input  logic                  apb_regs_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_regs_paddr,
    input  logic [APB_DATA_W-1:0] apb_regs_pwdata,
    input  logic [           3:0] apb_regs_pstrb,
    output logic [APB_DATA_W-1:0] regs_apb_prdata,
    output logic                  regs_apb_pready,
    output logic                  regs_apb_pslverr,

    // CONFIGURATION TO THE UNITS
    input  logic                  unit_regs_init_done,
    output gcfg_t                 regs_unit_gcfg,
    output grp_cfg_t [GROUPS-1:0] regs_unit_grp_cfg,
    output grp_ctl_t [GROUPS-1:0] regs_unit_grp_ctl,
    output logic     [GROUPS-1:0] regs_unit_grp_open,
    output logic     [GROUPS-1:0] regs_unit_grp_close,

    // STATUS FROM THE UNITS
    input psn_t [    GROUPS-1:0] unit_regs_psn_a,
    input psn_t [    GROUPS-1:0] unit_regs_psn_b,
    input psn_t [    GROUPS-1:0] unit_regs_psn_c,
    input logic [    GROUPS-1:0] unit_regs_disable_done,
    input logic [    GROUPS-1:0] unit_regs_group_error,
    input logic [     STATS-1:0] unit_regs_stat,
    input logic [IRQ_CAUSES-1:0] unit_regs_irq,

    // REGISTERS HELD IN A UNIT
    output logic                  regs_unit_req_valid,
    output logic                  regs_unit_req_write,
    output logic [          11:0] regs_unit_req_addr,
    output logic [APB_DATA_W-1:0] regs_unit_req_wdata,
    input  logic                  unit_regs_rsp_valid,
    input  logic [APB_DATA_W-1:0] unit_regs_rsp_data,

    output logic regs_host_irq
);

  // REGISTER INDICES
  typedef enum logic [4:0] {
    G_ID,
    G_STATUS,
    G_IRQ_STATUS,
    G_IRQ_ENABLE,
    G_NODE_MAC_LO,
    G_NODE_MAC_HI,
    G_NODE_IP,
    G_UDP_PORT,
    G_IP_TTL,
    G_PRESCALE,
    G_SUPP_INTERVAL,
    G_RETRY_DELAY,
    G_HOLDOFF,
    G_ACK_INTERVAL,
    G_ACK_QUIET,
    G_MISSED_LIMIT,
    G_TAIL_INTERVAL,
    G_PACE_RATE,
    G_PARK_LIMIT,
    G_GROUP_ENABLE,
    G_GROUP_JOIN,
    G_DISABLE_DONE,
    G_GROUP_ERROR,
    G_STATS_CLEAR,
    G_COUNT
  } global_reg_e;

  typedef enum logic [3:0] {
    R_GROUP_IP,
    R_PARENT_IP,
    R_PARENT_MAC_LO,
    R_PARENT_MAC_HI,
    R_TREE,
    R_RING_BASE_LO,
    R_RING_BASE_HI,
    R_RING_LOG2,
    R_RECORD_BASE_LO,
    R_RECORD_BASE_HI,
    R_SEG_LEN,
    R_START_PSN,
    R_DOORBELL,
    R_STATUS_A,
    R_STATUS_B,
    R_STATUS_C
  } group_reg_e;

  localparam int unsigned GLOBAL_REGS = int'(G_COUNT);
  localparam int unsigned GROUP_REGS = 16;
  localparam logic [15:0] ID_MAGIC = 16'h5341;
  localparam logic [7:0] ID_VERSION = 8'd1;
  localparam int unsigned STAT_HALF_W = 16;
  localparam logic [STAT_HALF_W-1:0] STAT_LOW_BEFORE_FULL = {{(STAT_HALF_W - 1) {1'b1}}, 1'b0};

  // Writable bits and reset value of each plain read-write register.
  localparam logic [31:0] GLOBAL_WMASK[GLOBAL_REGS] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0007,
      32'hffff_ffff,
      32'h0000_ffff,
      32'hffff_ffff,
      32'h0000_ffff,
      32'h0000_00ff,
      32'h0000_007f,
      32'h0000_00ff,
      32'h0000_00ff,
      32'h0000_00ff,
      32'h0000_0fff,
      32'h0000_00ff,
      32'h0000_000f,
      32'h0000_0fff,
      32'h0000_ffff,
      32'h0000_0007,
      32'h0000_ffff,
      32'h0000_ffff,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  localparam logic [31:0] GLOBAL_RESET[GLOBAL_REGS] = '{
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'h0000_d5a0,
      32'd64,
      32'd95,
      32'd16,
      32'd80,
      32'd24,
      32'd256,
      32'd8,
      32'd4,
      32'd50,
      32'h0000_0cdd,
      32'd2,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0
  };

  localparam logic [31:0] GROUP_WMASK[GROUP_REGS] = '{
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'h0000_ffff,
      32'h0fff_0f07,
      32'hffff_f000,
      32'h0000_ffff,
      32'h0000_001f,
      32'hffff_fff0,
      32'h0000_ffff,
      32'h0000_1fff,
      32'h00ff_ffff,
      32'h00ff_ffff,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  localparam logic [31:0] TREE_CHILD_MASK = 32'h00ff_0000;
  localparam logic [31:0] TREE_SHARE = 32'h0f00_0000;

  // FIELDS OF ONE BUILD
  // A field that only the other build uses has no flops, reads 0 and ignores
  // writes, as a counter that the build never moves does.
  function automatic logic [31:0] global_bits(input global_reg_e index);
    logic [31:0] other;
    other = '0;
    if (BUILD == BUILD_SOURCE) begin
      case (index)
        G_IRQ_ENABLE: other[IRQ_CHILD_DROP] = 1'b1;
        G_SUPP_INTERVAL, G_RETRY_DELAY, G_ACK_QUIET, G_MISSED_LIMIT, G_GROUP_JOIN: other = '1;
        default: other = '0;
      endcase
    end else begin
      case (index)
        G_TAIL_INTERVAL, G_PACE_RATE, G_PARK_LIMIT: other = '1;
        default: other = '0;
      endcase
    end
    return GLOBAL_WMASK[index] & ~other;
  endfunction

  function automatic logic [31:0] group_bits(input group_reg_e index);
    logic [31:0] other;
    other = '0;
    if (BUILD == BUILD_SOURCE) begin
      case (index)
        R_PARENT_IP, R_PARENT_MAC_LO, R_PARENT_MAC_HI: other = '1;
        R_TREE: other = TREE_CHILD_MASK;
        default: other = '0;
      endcase
    end else begin
      case (index)
        R_SEG_LEN: other = '1;
        R_TREE: other = TREE_SHARE;
        default: other = '0;
      endcase
    end
    return GROUP_WMASK[index] & ~other;
  endfunction

  // Each run of kept bits is one field with a flop word of its own
  function automatic bit field_start(input logic [31:0] bits, input int unsigned index);
    return bits[index[4:0]] && ((index == 0) || !bits[index[4:0]-5'd1]);
  endfunction

  function automatic int unsigned field_width(input logic [31:0] bits, input int unsigned lsb);
    int unsigned width;
    logic        running;
    width   = 0;
    running = 1'b1;
    for (int unsigned index = 0; index < 32; index++) begin
      if (index >= lsb) begin
        running = running && bits[index[4:0]];
        width   = width + 32'(running);
      end
    end
    return width;
  endfunction

  localparam logic [31:0] IRQ_BITS = global_bits(G_IRQ_ENABLE);
  localparam logic [IRQ_CAUSES-1:0] IRQ_KEPT = IRQ_BITS[IRQ_CAUSES-1:0];

  // APB PHASES
  logic               apb_setup;
  logic               apb_access;
  logic               init_done_q;
  logic               apb_open_q;
  logic        [31:0] apb_wmask;
  logic               sel_global;
  logic               sel_group;
  logic               sel_stat;
  logic               sel_child;
  logic               sel_mapped;
  logic               sel_read_only;
  global_reg_e        global_index;
  group_reg_e         group_index;
  group_t             group_sel;
  logic        [ 5:0] stat_index;
  logic               child_done_q;
  logic               child_busy_q;
  logic        [31:0] child_data_q;
  logic               child_wait;
  logic               refused;
  logic               child_wait_q;
  logic               child_sel_q;
  logic               refused_q;
  logic               transfer_done;
  logic               write_commit;
  logic        [31:0] read_data_s0;
  logic        [31:0] read_data_q;

  logic               word_aligned;
  logic               child_partial;

  assign word_aligned = apb_regs_paddr[1:0] == 2'b00;
  assign apb_setup = apb_regs_psel && !apb_regs_penable;
  assign apb_access = apb_regs_psel && apb_regs_penable;
  assign apb_wmask = {
    {8{apb_regs_pstrb[3]}}, {8{apb_regs_pstrb[2]}}, {8{apb_regs_pstrb[1]}}, {8{apb_regs_pstrb[0]}}
  };
  assign global_index = global_reg_e'(apb_regs_paddr[6:2]);
  assign group_index = group_reg_e'(apb_regs_paddr[5:2]);
  assign group_sel = apb_regs_paddr[9:6];
  assign stat_index = apb_regs_paddr[7:2];

  // ADDRESS DECODE
  assign sel_global = (apb_regs_paddr[15:7] == '0) && (apb_regs_paddr[6:2] < 5'(GLOBAL_REGS));
  assign sel_group = apb_regs_paddr[15:10] == 6'b000001;
  assign sel_stat = (apb_regs_paddr[15:8] == 8'h08) && (stat_index < 6'(STATS));
  assign sel_child = (BUILD == BUILD_RECEIVER) && (apb_regs_paddr[15:9] == 7'b0000110);
  assign sel_mapped = word_aligned && (sel_global || sel_group || sel_stat || sel_child);

  // Child addresses sit in a RAM word and are only written whole
  assign child_partial = sel_child && apb_regs_pwrite && (apb_regs_pstrb != 4'hf);

  always_comb begin
    sel_read_only = 1'b0;
    if (sel_stat) begin
      sel_read_only = 1'b1;
    end else if (sel_global) begin
      sel_read_only = global_index inside {G_ID, G_STATUS, G_DISABLE_DONE, G_GROUP_ERROR};
    end else if (sel_group) begin
      sel_read_only = group_index inside {R_STATUS_A, R_STATUS_B, R_STATUS_C};
    end
  end

  assign child_wait = sel_child && sel_mapped && !child_partial;
  assign refused    = !sel_mapped || child_partial || (apb_regs_pwrite && sel_read_only);

  // The decode is taken in the setup phase, while address and direction are
  // already stable, so the access phase answers from flops and the address
  // never reaches pready, pslverr or prdata.
  sal_reg_nr #(
      .WIDTH(3)
  ) u_decode (
      .clk(clk),
      .en (apb_setup),
      .d  ({child_wait, sel_child, refused}),
      .q  ({child_wait_q, child_sel_q, refused_q})
  );

  // APB RESPONSE
  // The slave opens one cycle after initialisation ends, so an access that
  // waited for it reads status taken after the end.
  assign regs_apb_pready = apb_access && apb_open_q && (!child_wait_q || child_done_q);
  assign regs_apb_pslverr = regs_apb_pready && refused_q;
  assign regs_apb_prdata  = (regs_apb_pready && !apb_regs_pwrite)
                            ? (child_sel_q ? child_data_q : read_data_q) : '0;
  assign transfer_done = regs_apb_pready;
  assign write_commit = transfer_done && apb_regs_pwrite && !refused_q;

  sal_reg #(
      .WIDTH(1)
  ) u_init_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (unit_regs_init_done != init_done_q),
      .d    (unit_regs_init_done),
      .q    (init_done_q)
  );

  sal_reg #(
      .WIDTH(1)
  ) u_apb_open (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_done_q != apb_open_q),
      .d    (init_done_q),
      .q    (apb_open_q)
  );

  // UNIT-HELD REGISTERS
  // The child-address RAM belongs to the aggregator. One request goes out per
  // access and pready waits for its answer.
  assign regs_unit_req_valid = apb_access && apb_open_q && child_wait_q && !child_busy_q && !child_done_q;
  assign regs_unit_req_write = apb_regs_pwrite;
  assign regs_unit_req_addr = {5'd0, apb_regs_paddr[8:2]};
  assign regs_unit_req_wdata = apb_regs_pwdata;

  sal_reg #(
      .WIDTH(2)
  ) u_child_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (regs_unit_req_valid || unit_regs_rsp_valid || (transfer_done && child_sel_q)),
      .d    ({unit_regs_rsp_valid && child_busy_q, regs_unit_req_valid}),
      .q    ({child_done_q, child_busy_q})
  );

  sal_reg_nr #(
      .WIDTH(32)
  ) u_child_data (
      .clk(clk),
      .en (unit_regs_rsp_valid && child_busy_q),
      .d  (unit_regs_rsp_data),
      .q  (child_data_q)
  );

  // GLOBAL REGISTERS
  logic [31:0] global_q      [GLOBAL_REGS];
  logic        global_write  [GLOBAL_REGS];
  logic [31:0] irq_status_q;
  logic [31:0] irq_status_d;
  logic        irq_status_en;

  for (genvar i = 0; i < GLOBAL_REGS; i++) begin : g_global
    localparam logic [31:0] BITS = global_bits(global_reg_e'(i));

    assign global_write[i] = write_commit && sel_global && (global_index == global_reg_e'(i));
    if (BITS != '0 && i != int'(G_IRQ_STATUS)) begin : g_rw
      logic [31:0] write_value;
      logic        unused_bits;

      assign write_value = (global_q[i] & ~apb_wmask) | (apb_regs_pwdata & apb_wmask & BITS);
      assign unused_bits = ^(write_value & ~BITS);

      for (genvar b = 0; b < 32; b++) begin : g_bit
        if (field_start(BITS, b)) begin : g_field
          localparam int unsigned WIDTH = field_width(BITS, b);

          sal_reg #(
              .WIDTH      (WIDTH),
              .RESET_VALUE(GLOBAL_RESET[i][b+:WIDTH])
          ) u_reg (
              .clk  (clk),
              .rst_n(rst_n),
              .en   (global_write[i]),
              .d    (write_value[b+:WIDTH]),
              .q    (global_q[i][b+:WIDTH])
          );
        end else if (!BITS[b]) begin : g_zero
          assign global_q[i][b] = 1'b0;
        end
      end
    end else begin : g_const
      assign global_q[i] = '0;
    end
  end

  // INTERRUPTS
  // Causes are registered first, like the statistics pulses, so no unit's
  // logic runs on into the status merge.
  logic [IRQ_CAUSES-1:0] irq_cause_q;
  logic                  unused_irq;

  always_comb begin
    irq_status_d = irq_status_q;
    if (global_write[G_IRQ_STATUS]) begin
      irq_status_d = irq_status_d & ~(apb_regs_pwdata & apb_wmask);
    end
    irq_status_d[IRQ_CAUSES-1:0] = irq_status_d[IRQ_CAUSES-1:0] | irq_cause_q;
  end

  assign irq_status_en = global_write[G_IRQ_STATUS] || (irq_cause_q != '0);

  // A cause of the other build has no flops, like its enable bit
  for (genvar c = 0; c < IRQ_CAUSES; c++) begin : g_irq
    if (IRQ_KEPT[c]) begin : g_cause
      sal_reg u_cause (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (unit_regs_irq[c] || irq_cause_q[c]),
          .d    (unit_regs_irq[c]),
          .q    (irq_cause_q[c])
      );

      sal_reg u_status (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (irq_status_en),
          .d    (irq_status_d[c]),
          .q    (irq_status_q[c])
      );
    end else begin : g_absent
      assign irq_cause_q[c]  = 1'b0;
      assign irq_status_q[c] = 1'b0;
    end
  end

  assign irq_status_q[31:IRQ_CAUSES] = '0;
  assign unused_irq = |(unit_regs_irq & ~IRQ_KEPT);
  assign regs_host_irq = |(irq_status_q[IRQ_CAUSES-1:0] & global_q[G_IRQ_ENABLE][IRQ_CAUSES-1:0]);

  // GROUP ENABLE EDGES
  // The open and close pulses leave from flops, so no APB input reaches the
  // units that they reset. The edges of a GROUP_ENABLE write are formed in the
  // setup phase, while the write data is stable and the enable bits cannot
  // change before the access completes. The pulse flops are loaded one cycle
  // ahead of pready, which for this register waits only for the slave to
  // open, and the open flop copies init_done_q. The pulses therefore rely on
  // the master completing every access that it sets up, as APB requires.
  logic [GROUPS-1:0] enable_q;
  logic [GROUPS-1:0] enable_new;
  logic              enable_write_s0;
  logic [GROUPS-1:0] open_s0;
  logic [GROUPS-1:0] close_s0;
  logic [GROUPS-1:0] open_q;
  logic [GROUPS-1:0] close_q;
  logic              edge_next;
  logic [GROUPS-1:0] open_next;
  logic [GROUPS-1:0] close_next;

  assign enable_q = global_q[G_GROUP_ENABLE][GROUPS-1:0];
  assign enable_new          = ((enable_q & ~apb_wmask[GROUPS-1:0]) |
                                (apb_regs_pwdata[GROUPS-1:0] & apb_wmask[GROUPS-1:0]));
  assign enable_write_s0 = apb_regs_pwrite && !refused && sel_global &&
                           (global_index == G_GROUP_ENABLE);
  assign open_s0 = enable_write_s0 ? (enable_new & ~enable_q) : '0;
  assign close_s0 = enable_write_s0 ? (enable_q & ~enable_new) : '0;

  sal_reg_nr #(
      .WIDTH(2 * GROUPS)
  ) u_enable_edges (
      .clk(clk),
      .en (apb_setup),
      .d  ({open_s0, close_s0}),
      .q  ({open_q, close_q})
  );

  // Pulse in the next cycle
  assign edge_next  = init_done_q && (apb_setup || (apb_access && !regs_apb_pready));
  assign open_next  = !edge_next ? '0 : apb_setup ? open_s0 : open_q;
  assign close_next = !edge_next ? '0 : apb_setup ? close_s0 : close_q;

  sal_reg #(
      .WIDTH(2 * GROUPS)
  ) u_enable_pulses (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ({open_next, close_next} != {regs_unit_grp_open, regs_unit_grp_close}),
      .d    ({open_next, close_next}),
      .q    ({regs_unit_grp_open, regs_unit_grp_close})
  );

  // GLOBAL CONFIGURATION
  always_comb begin
    regs_unit_gcfg                  = '0;
    regs_unit_gcfg.node_mac         = {global_q[G_NODE_MAC_HI][15:0], global_q[G_NODE_MAC_LO]};
    regs_unit_gcfg.node_ip          = global_q[G_NODE_IP];
    regs_unit_gcfg.udp_port         = global_q[G_UDP_PORT][15:0];
    regs_unit_gcfg.ip_ttl           = global_q[G_IP_TTL][7:0];
    regs_unit_gcfg.prescale         = global_q[G_PRESCALE][PRESCALE_W-1:0];
    regs_unit_gcfg.supp_interval_us = global_q[G_SUPP_INTERVAL][TIMER_W-1:0];
    regs_unit_gcfg.retry_us         = global_q[G_RETRY_DELAY][TIMER_W-1:0];
    regs_unit_gcfg.holdoff_us       = global_q[G_HOLDOFF][TIMER_W-1:0];
    regs_unit_gcfg.ack_interval_us  = global_q[G_ACK_INTERVAL][LONG_TIMER_W-1:0];
    regs_unit_gcfg.ack_quiet_us     = global_q[G_ACK_QUIET][TIMER_W-1:0];
    regs_unit_gcfg.missed_limit     = global_q[G_MISSED_LIMIT][3:0];
    regs_unit_gcfg.tail_interval_us = global_q[G_TAIL_INTERVAL][LONG_TIMER_W-1:0];
    regs_unit_gcfg.pace_rate        = global_q[G_PACE_RATE][PACE_W-1:0];
    regs_unit_gcfg.park_limit       = global_q[G_PARK_LIMIT][2:0];
  end

  // GROUP REGISTERS
  logic [31:0] group_q[GROUPS][GROUP_REGS];

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar r = 0; r < GROUP_REGS; r++) begin : g_reg
      localparam logic [31:0] BITS = group_bits(group_reg_e'(r));
      localparam logic [31:0] RESET = (r == int'(R_RING_LOG2)) ? RING_LOG2_MIN : 32'd0;

      if (BITS != '0) begin : g_rw
        logic        write_en;
        logic [31:0] merged;
        logic [31:0] write_value;
        logic        unused_bits;

        assign write_en = write_commit && sel_group && (group_sel == group_t'(g)) &&
                          (group_index == group_reg_e'(r));
        assign merged = ((group_q[g][r] & ~apb_wmask) | (apb_regs_pwdata & apb_wmask)) & BITS;

        // Ring size and segment length are clamped to their legal ranges
        always_comb begin
          write_value = merged;
          if (r == int'(R_RING_LOG2)) begin
            if (merged[4:0] < 5'(RING_LOG2_MIN)) begin
              write_value = RING_LOG2_MIN;
            end else if (merged[4:0] > 5'(RING_LOG2_MAX)) begin
              write_value = RING_LOG2_MAX;
            end
          end else if (r == int'(R_SEG_LEN)) begin
            if (merged[12:0] > 13'(SEG_BYTES_MAX)) begin
              write_value = SEG_BYTES_MAX;
            end
          end
        end

        assign unused_bits = ^(write_value & ~BITS);

        for (genvar b = 0; b < 32; b++) begin : g_bit
          if (field_start(BITS, b)) begin : g_field
            localparam int unsigned WIDTH = field_width(BITS, b);

            sal_reg #(
                .WIDTH      (WIDTH),
                .RESET_VALUE(RESET[b+:WIDTH])
            ) u_reg (
                .clk  (clk),
                .rst_n(rst_n),
                .en   (write_en),
                .d    (write_value[b+:WIDTH]),
                .q    (group_q[g][r][b+:WIDTH])
            );
          end else if (!BITS[b]) begin : g_zero
            assign group_q[g][r][b] = 1'b0;
          end
        end
      end else if (GROUP_WMASK[r] != '0) begin : g_absent
        assign group_q[g][r] = '0;
      end else begin : g_status
        assign group_q[g][r] = (r == int'(R_STATUS_A)) ? 32'(unit_regs_psn_a[g]) :
                               (r == int'(R_STATUS_B)) ? 32'(unit_regs_psn_b[g]) :
                                                         32'(unit_regs_psn_c[g]);
      end
    end

    always_comb begin
      regs_unit_grp_cfg[g] = '0;
      regs_unit_grp_cfg[g].group_ip = group_q[g][R_GROUP_IP];
      regs_unit_grp_cfg[g].parent_ip = group_q[g][R_PARENT_IP];
      regs_unit_grp_cfg[g].parent_mac = {
        group_q[g][R_PARENT_MAC_HI][15:0], group_q[g][R_PARENT_MAC_LO]
      };
      regs_unit_grp_cfg[g].child_index = group_q[g][R_TREE][CHILD_W-1:0];
      regs_unit_grp_cfg[g].level = group_q[g][R_TREE][8+:LEVEL_W];
      regs_unit_grp_cfg[g].ring_base = {
        group_q[g][R_RING_BASE_HI][15:0], group_q[g][R_RING_BASE_LO][31:12]
      };
      regs_unit_grp_cfg[g].ring_log2 = group_q[g][R_RING_LOG2][RING_LOG2_W-1:0];
      regs_unit_grp_cfg[g].record_base = {
        group_q[g][R_RECORD_BASE_HI][15:0], group_q[g][R_RECORD_BASE_LO][31:4]
      };
      regs_unit_grp_cfg[g].seg_len = group_q[g][R_SEG_LEN][LEN_W-1:0];

      regs_unit_grp_ctl[g] = '0;
      regs_unit_grp_ctl[g].enable = enable_q[g];
      regs_unit_grp_ctl[g].join_mode = global_q[G_GROUP_JOIN][g];
      regs_unit_grp_ctl[g].share = group_q[g][R_TREE][27:24];
      regs_unit_grp_ctl[g].child_mask = group_q[g][R_TREE][16+:CHILDREN];
      regs_unit_grp_ctl[g].start_psn = group_q[g][R_START_PSN][PSN_W-1:0];
      regs_unit_grp_ctl[g].doorbell_psn = group_q[g][R_DOORBELL][PSN_W-1:0];
    end
  end

  // STATISTICS
  // Each pulse is taken into a flop beside its counter, so no path runs from a
  // unit into an increment. The counter is split into two halves, and the
  // upper half counts when a pulse meets the flag flop that marks a full lower
  // half, so the count is exact in every cycle. A counter that the build never
  // moves has no flops and reads 0.
  logic [     31:0] stat_q                                     [STATS];
  logic [STATS-1:0] stat_pulse_q;
  logic [STATS-1:0] stat_low_full_q;  // lower half is all ones
  logic             stats_clear;

  assign stats_clear = global_write[G_STATS_CLEAR] && apb_regs_pwdata[0] && apb_regs_pstrb[0];

  for (genvar s = 0; s < STATS; s++) begin : g_stat
    if (STATS_PRESENT[s]) begin : g_count
      logic [STAT_HALF_W-1:0] low_q;
      logic [STAT_HALF_W-1:0] high_q;
      logic                   low_full_d;

      sal_reg u_pulse (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (unit_regs_stat[s] || stat_pulse_q[s]),
          .d    (unit_regs_stat[s]),
          .q    (stat_pulse_q[s])
      );

      assign low_full_d = low_q == STAT_LOW_BEFORE_FULL;

      sal_reg #(
          .WIDTH(STAT_HALF_W + 1)
      ) u_low (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (stat_pulse_q[s] || stats_clear),
          .d    (stats_clear ? '0 : {low_full_d, low_q + 1'b1}),
          .q    ({stat_low_full_q[s], low_q})
      );

      sal_reg #(
          .WIDTH(STAT_HALF_W)
      ) u_high (
          .clk  (clk),
          .rst_n(rst_n),
          .en   ((stat_pulse_q[s] && stat_low_full_q[s]) || stats_clear),
          .d    (stats_clear ? '0 : high_q + 1'b1),
          .q    (high_q)
      );

      assign stat_q[s] = {high_q, low_q};
    end else begin : g_absent
      assign stat_pulse_q[s]    = 1'b0;
      assign stat_low_full_q[s] = 1'b0;
      assign stat_q[s]          = '0;
    end
  end

  // Inputs and tied flags of absent counters
  logic unused_stat;

  assign unused_stat = |((unit_regs_stat | stat_pulse_q | stat_low_full_q) & ~STATS_PRESENT);

  // READ DATA
  // Padded to the decoded index range, so a read never indexes past an array
  logic [31:0] global_read[32];
  logic [31:0] stat_read  [64];

  for (genvar i = 0; i < 32; i++) begin : g_global_read
    assign global_read[i] = (i < GLOBAL_REGS) ? global_q[i%GLOBAL_REGS] : '0;
  end

  for (genvar i = 0; i < 64; i++) begin : g_stat_read
    assign stat_read[i] = (i < STATS) ? stat_q[i%STATS] : '0;
  end

  // The read value is taken in the setup phase, and again while the access
  // waits for initialisation, so the access phase answers from a flop and the
  // wide read multiplexer stays off the pready path.
  always_comb begin
    read_data_s0 = '0;
    if (sel_global) begin
      case (global_index)
        G_ID:           read_data_s0 = {ID_MAGIC, ID_VERSION, 8'(BUILD)};
        G_STATUS:       read_data_s0 = {31'd0, init_done_q};
        G_IRQ_STATUS:   read_data_s0 = irq_status_q;
        G_DISABLE_DONE: read_data_s0 = 32'(unit_regs_disable_done);
        G_GROUP_ERROR:  read_data_s0 = 32'(unit_regs_group_error);
        default:        read_data_s0 = global_read[global_index];
      endcase
    end else if (sel_group) begin
      read_data_s0 = group_q[group_sel][group_index];
    end else if (sel_stat) begin
      read_data_s0 = stat_read[stat_index];
    end
  end

  sal_reg_nr #(
      .WIDTH(32)
  ) u_read_data (
      .clk(clk),
      .en ((apb_setup || (apb_access && !apb_open_q)) && !apb_regs_pwrite),
      .d  (read_data_s0),
      .q  (read_data_q)
  );

endmodule
