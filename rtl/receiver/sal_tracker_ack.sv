// Ring limits and own ACK values of every group, with each change of an ACK sent to the aggregator.
module sal_tracker_ack
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  grp_cfg_t   [GROUPS-1:0]                  regs_ack_grp_cfg,
    input  grp_ctl_t   [GROUPS-1:0]                  regs_ack_grp_ctl,
    input  mode_e      [GROUPS-1:0]                  groups_mode,
    input  psn_t       [GROUPS-1:0]                  groups_base,
    input  logic       [GROUPS-1:0]                  groups_closing,
    output logic                                     track_aggr_ack_valid,
    output group_psn_t                               track_aggr_ack,
    output logic                                     ack_first_pending,
    output psn_t       [GROUPS-1:0]                  ack_pipe_ring_limit,
    output logic       [GROUPS-1:0][RING_LOG2_W-1:0] ack_pipe_ring_log2
);

  localparam psn_t LIMIT_RESET = psn_t'(1) << RING_LOG2_MIN;

  psn_t   [GROUPS-1:0] own_value;
  logic   [GROUPS-1:0] own_pending;
  logic   [GROUPS-1:0] own_first;
  logic   [GROUPS-1:0] own_send;
  group_t              send_group;
  logic                send_any;

  // Consumer PSN plus 2^ring_log2. Bit i flips when bits ring_log2 to i - 1
  // are all ones, and each flip is found by its own AND tree rather than a
  // ripple carry.
  function automatic psn_t add_ring(input psn_t consumer, input logic [RING_LOG2_W-1:0] ring_log2);
    psn_t sum;
    psn_t low;
    for (int i = 0; i < PSN_W; i++) begin
      low[i] = RING_LOG2_W'(i) < ring_log2;
    end
    for (int i = 0; i < PSN_W; i++) begin
      psn_t below;
      below  = (psn_t'(1) << i) - 1'b1;
      sum[i] = consumer[i] ^ (!low[i] && (&(consumer | low | ~below)));
    end
    return sum;
  endfunction

  // RING LIMIT
  // The limit is registered whenever the consumer PSN or the ring size
  // changes, which keeps the shift and the addition off the paths from the
  // base to the own ACK and from the pipeline's fetch stage. The change is
  // found against a copy of the consumer PSN, not against the sum, so the
  // adder does not feed the enable.
  for (genvar g = 0; g < GROUPS; g++) begin : g_limit
    psn_t                   limit_d;
    psn_t                   consumer_d;
    psn_t                   consumer_q;
    logic [RING_LOG2_W-1:0] log2_d;
    logic                   change;

    assign log2_d     = regs_ack_grp_cfg[g].ring_log2;
    assign consumer_d = regs_ack_grp_ctl[g].doorbell_psn;
    assign limit_d    = add_ring(consumer_d, log2_d);
    assign change     = {consumer_d, log2_d} != {consumer_q, ack_pipe_ring_log2[g]};

    sal_reg #(
        .WIDTH      (PSN_W + PSN_W + RING_LOG2_W),
        .RESET_VALUE({psn_t'(0), LIMIT_RESET, RING_LOG2_W'(RING_LOG2_MIN)})
    ) u_limit (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (change),
        .d    ({consumer_d, limit_d, log2_d}),
        .q    ({consumer_q, ack_pipe_ring_limit[g], ack_pipe_ring_log2[g]})
    );
  end

  // OWN VALUE
  // The own ACK is formed from registered copies of the base, of the ring
  // limit less a window and of whether the base is held at that limit, all
  // taken in the same cycle, so the path into the ACK output holds no adder
  // and the ACK follows the base one cycle later. A consumer PSN ahead of the
  // base, which software reaches when it reads a record before the tracker
  // sees its B response, never limits.
  for (genvar g = 0; g < GROUPS; g++) begin : g_own
    logic held_valid_d;
    psn_t held_d;
    logic held_valid_q;
    psn_t held_q;
    psn_t base_q;
    logic active_q;
    logic sent_valid_q;
    psn_t sent_q;

    assign held_valid_d = ack_limited(
        groups_base[g], ack_pipe_ring_limit[g], ack_pipe_ring_log2[g]
    );
    assign held_d = ack_pipe_ring_limit[g] - psn_t'(WINDOW_PSNS);

    sal_reg u_held_valid (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (held_valid_d != held_valid_q),
        .d    (held_valid_d),
        .q    (held_valid_q)
    );

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_held (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (held_d != held_q),
        .d    (held_d),
        .q    (held_q)
    );

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_base (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (groups_base[g] != base_q),
        .d    (groups_base[g]),
        .q    (base_q)
    );

    // A group that has just become active waits a cycle, until the copies
    // hold its new base.
    sal_reg u_active (
        .clk  (clk),
        .rst_n(rst_n),
        .en   ((groups_mode[g] == MODE_ACTIVE) != active_q),
        .d    (groups_mode[g] == MODE_ACTIVE),
        .q    (active_q)
    );

    assign own_value[g] = held_valid_q ? held_q : base_q;
    assign own_first[g] = (groups_mode[g] == MODE_ACTIVE) && !sent_valid_q;
    // No own ACK leaves between the disable and the tracker's close, which
    // would send a value of the old run into the next one.
    assign own_pending[g] = (groups_mode[g] == MODE_ACTIVE) && active_q && !groups_closing[g]
                            && (!sent_valid_q || (sent_q != own_value[g]));

    sal_reg u_sent_valid (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (own_send[g] || (sent_valid_q && (groups_mode[g] != MODE_ACTIVE))),
        .d    (own_send[g]),
        .q    (sent_valid_q)
    );

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_sent (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (own_send[g]),
        .d    (own_value[g]),
        .q    (sent_q)
    );
  end

  // ONE CHANGE PER CYCLE
  // A group's first own ACK goes ahead of the others, because the count of
  // frames taken waits for it.
  always_comb begin
    logic first_any;
    first_any  = (own_pending & own_first) != '0;
    send_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (own_pending[g] && (own_first[g] || !first_any)) begin
        send_group = group_t'(g);
      end
    end
  end

  assign send_any = own_pending != '0;

  // A group that has just joined or opened has no own ACK at the aggregator
  // yet, which a child ACK behind the joining frame needs. It waits at most
  // two cycles and one more for each other group in the same state.
  assign ack_first_pending = own_first != '0;

  for (genvar g = 0; g < GROUPS; g++) begin : g_send
    assign own_send[g] = send_any && (send_group == group_t'(g));
  end

  sal_reg u_ack_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (send_any || track_aggr_ack_valid),
      .d    (send_any),
      .q    (track_aggr_ack_valid)
  );

  sal_reg #(
      .WIDTH($bits(group_psn_t))
  ) u_ack (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (send_any),
      .d    ({send_group, own_value[send_group]}),
      .q    (track_aggr_ack)
  );

endmodule
