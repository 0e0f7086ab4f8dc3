// Tail timers that ask for a SYNC probe while a group waits for its final ACK.
module sal_repair_tail
  import sal_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tick_us,
    input  long_timer_t              regs_tail_interval_us,
    input  long_timer_t              regs_tail_ack_interval_us,
    input  grp_ctl_t    [GROUPS-1:0] regs_tail_grp_ctl,
    input  logic        [GROUPS-1:0] regs_tail_grp_open,
    input  logic        [GROUPS-1:0] regs_tail_grp_close,
    input  psn_t        [GROUPS-1:0] ack_tail_cumack,
    input  logic        [GROUPS-1:0] ack_tail_partial,
    input  psn_t        [GROUPS-1:0] sched_tail_next,
    input  logic        [GROUPS-1:0] sched_tail_blocked,
    input  logic                     sched_tail_data_valid,
    input  group_t                   sched_tail_data_group,
    input  logic                     tx_tail_data_valid,
    input  group_t                   tx_tail_data_group,
    input  logic                     tx_tail_data_last,
    output logic        [GROUPS-1:0] tail_tx_last_ok,
    output logic        [GROUPS-1:0] tail_ctl_sync,
    input  logic        [GROUPS-1:0] ctl_tail_sync_taken
);

  localparam int unsigned SCALE_W = 4;
  localparam int unsigned REMAIN_W = LONG_TIMER_W + 8;
  localparam int unsigned SPACING_W = LONG_TIMER_W + 1;
  localparam logic [SCALE_W-1:0] SCALE_MAX_UNACKED = 4'd3;  // 8 x TAIL_INTERVAL
  localparam logic [SCALE_W-1:0] SCALE_MAX_PARTIAL = 4'd8;  // 256 x TAIL_INTERVAL

  typedef logic [REMAIN_W-1:0] remain_t;
  typedef logic [SPACING_W-1:0] spacing_t;

  long_timer_t interval;
  spacing_t    spacing_load;

  // An interval of 0 acts as 1 us.
  assign interval = (regs_tail_interval_us == '0) ? long_timer_t'(1) : regs_tail_interval_us;

  // The spacing count starts one above the ACK interval, because its first
  // tick can come at once.
  assign spacing_load = spacing_t'(regs_tail_ack_interval_us) + 1'b1;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    remain_t                remain_q;
    remain_t                remain_d;
    remain_t                current;
    logic     [SCALE_W-1:0] scale_q;
    logic     [SCALE_W-1:0] scale_d;
    logic     [SCALE_W-1:0] scale_max;
    spacing_t               spacing_q;
    logic                   spaced;
    spacing_t               spacing_d;
    logic                   last_data_q;
    logic                   sync_q;
    logic                   group_reset;
    logic                   data_sent;
    logic                   data_taken;
    logic                   last_taken;
    logic                   acked;
    logic                   running;
    logic                   due;
    logic                   expire;
    logic                   sync_taken;

    assign group_reset = regs_tail_grp_open[g] || regs_tail_grp_close[g];
    assign data_sent = sched_tail_data_valid && (sched_tail_data_group == group_t'(g));
    assign data_taken = tx_tail_data_valid && (tx_tail_data_group == group_t'(g));
    assign last_taken = data_taken && tx_tail_data_last;
    assign acked = ack_tail_cumack[g] == sched_tail_next[g];
    assign running = regs_tail_grp_ctl[g].enable && sched_tail_blocked[g]
        && (!acked || ack_tail_partial[g]);
    assign sync_taken = ctl_tail_sync_taken[g];
    assign scale_max = acked ? SCALE_MAX_PARTIAL : SCALE_MAX_UNACKED;

    // LAST AND SYNC SPACING
    assign spaced = spacing_q == '0;
    assign tail_tx_last_ok[g] = spaced;

    // The SYNC pick follows APB late in the cycle, so it steers the last select.
    always_comb begin
      spacing_d = group_reset ? '0 : spacing_q - 1'b1;
      if ((last_taken || sync_taken) && !group_reset) begin
        spacing_d = spacing_load;
      end
    end

    sal_reg #(
        .WIDTH(SPACING_W)
    ) u_spacing (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_reset || last_taken || sync_taken || (tick_us && !spaced)),
        .d    (spacing_d),
        .q    (spacing_q)
    );

    sal_reg u_last_data (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_reset || data_taken),
        .d    (!group_reset && tx_tail_data_last),
        .q    (last_data_q)
    );

    // TIMER
    // The count starts at the first tick of a run and a remaining count of 0
    // means not started, so a stopped timer holds no state. A count that has
    // run out waits at 1 for the spacing unless the last DATA carried LAST.
    assign current = (remain_q == '0) ? remain_t'(interval) << scale_q : remain_q;
    assign due = tick_us && running && !data_sent && !data_taken && !group_reset
        && (current == remain_t'(1));
    assign expire = due && (spaced || last_data_q);

    always_comb begin
      remain_d = remain_q;
      scale_d  = scale_q;
      if (group_reset || data_sent || data_taken) begin
        remain_d = '0;
        scale_d  = '0;
      end else if (!running) begin
        remain_d = '0;
        if (acked && !ack_tail_partial[g]) begin
          scale_d = '0;
        end
      end else if (tick_us) begin
        if (expire) begin
          remain_d = '0;
        end else if (!due) begin
          remain_d = current - 1'b1;
        end else begin
          remain_d = current;
        end
        if (expire && (scale_q < scale_max)) begin
          scale_d = scale_q + 1'b1;
        end
      end
    end

    sal_reg #(
        .WIDTH(REMAIN_W)
    ) u_remain (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (remain_d != remain_q),
        .d    (remain_d),
        .q    (remain_q)
    );

    sal_reg #(
        .WIDTH(SCALE_W)
    ) u_scale (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (scale_d != scale_q),
        .d    (scale_d),
        .q    (scale_q)
    );

    sal_reg u_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_reset || expire || sync_taken),
        .d    (!group_reset && expire),
        .q    (sync_q)
    );

    assign tail_ctl_sync[g] = sync_q;
  end

endmodule
