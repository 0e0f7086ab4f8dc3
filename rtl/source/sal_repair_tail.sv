// Tail timers that ask for a SYNC probe while a group waits for its final ACK.
module sal_repair_tail
  import sal_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tick_us,
    input  long_timer_t              regs_tail_interval_us,
    input  grp_ctl_t    [GROUPS-1:0] regs_tail_grp_ctl,
    input  logic        [GROUPS-1:0] regs_tail_grp_open,
    input  logic        [GROUPS-1:0] regs_tail_grp_close,
    input  psn_t        [GROUPS-1:0] ack_tail_cumack,
    input  psn_t        [GROUPS-1:0] sched_tail_next,
    input  logic        [GROUPS-1:0] sched_tail_blocked,
    input  logic                     sched_tail_data_valid,
    input  group_t                   sched_tail_data_group,
    output logic        [GROUPS-1:0] tail_ctl_sync,
    input  logic                     ctl_tail_sync_taken,
    input  group_t                   ctl_tail_sync_group
);

  localparam int unsigned SCALE_W = 2;
  localparam int unsigned REMAIN_W = LONG_TIMER_W + 3;
  localparam logic [SCALE_W-1:0] SCALE_MAX = '1;

  typedef logic [REMAIN_W-1:0] remain_t;

  long_timer_t interval;

  // An interval of 0 acts as 1 us.
  assign interval = (regs_tail_interval_us == '0) ? long_timer_t'(1) : regs_tail_interval_us;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    remain_t               remain_q;
    remain_t               remain_d;
    remain_t               current;
    logic    [SCALE_W-1:0] scale_q;
    logic    [SCALE_W-1:0] scale_d;
    logic                  sync_q;
    logic                  group_reset;
    logic                  data_sent;
    logic                  acked;
    logic                  running;
    logic                  expire;
    logic                  sync_taken;

    assign group_reset = regs_tail_grp_open[g] || regs_tail_grp_close[g];
    assign data_sent = sched_tail_data_valid && (sched_tail_data_group == group_t'(g));
    assign acked = ack_tail_cumack[g] == sched_tail_next[g];
    assign running = regs_tail_grp_ctl[g].enable && sched_tail_blocked[g] && !acked;
    assign sync_taken = ctl_tail_sync_taken && (ctl_tail_sync_group == group_t'(g));

    // The count starts at the first tick of a run and a remaining count of 0
    // means not started, so a stopped timer holds no state.
    assign current = (remain_q == '0) ? remain_t'(interval) << scale_q : remain_q;
    assign expire = tick_us && running && !data_sent && !group_reset && (current == remain_t'(1));

    always_comb begin
      remain_d = remain_q;
      scale_d  = scale_q;
      if (group_reset || data_sent) begin
        remain_d = '0;
        scale_d  = '0;
      end else if (!running) begin
        remain_d = '0;
        if (acked) begin
          scale_d = '0;
        end
      end else if (tick_us) begin
        remain_d = expire ? '0 : current - 1'b1;
        if (expire && (scale_q != SCALE_MAX)) begin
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
