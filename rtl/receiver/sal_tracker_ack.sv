// Own ACK value of every group, sent to the aggregator whenever it changes.
module sal_tracker_ack
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  grp_cfg_t   [GROUPS-1:0] regs_ack_grp_cfg,
    input  grp_ctl_t   [GROUPS-1:0] regs_ack_grp_ctl,
    input  mode_e      [GROUPS-1:0] groups_mode,
    input  psn_t       [GROUPS-1:0] groups_base,
    output logic                    track_aggr_ack_valid,
    output group_psn_t              track_aggr_ack
);

  localparam int unsigned LIMIT_W = PSN_W + 1;

  psn_t   [GROUPS-1:0] own_value;
  logic   [GROUPS-1:0] own_pending;
  logic   [GROUPS-1:0] own_send;
  group_t              send_group;
  logic                send_any;

  // OWN VALUE
  // The ring limit is taken as an offset from the consumer PSN, so a ring of
  // 2^24 entries never limits the ACK.
  for (genvar g = 0; g < GROUPS; g++) begin : g_own
    psn_t               consumer;
    psn_t               ahead;
    logic [LIMIT_W-1:0] ring_entries;
    logic               limited;
    logic               sent_valid_q;
    psn_t               sent_q;

    assign consumer = regs_ack_grp_ctl[g].doorbell_psn;
    assign ahead = groups_base[g] - consumer;
    assign ring_entries = (regs_ack_grp_cfg[g].ring_log2 >= RING_LOG2_W'(RING_LOG2_MAX))
                          ? LIMIT_W'(1) << RING_LOG2_MAX
                          : LIMIT_W'(1) << regs_ack_grp_cfg[g].ring_log2;
    // A consumer ahead of the base, which software reaches when it reads a
    // record before the tracker sees its B response, never limits.
    assign limited = !ahead[PSN_W-1] && ((LIMIT_W'(ahead) + LIMIT_W'(WINDOW_PSNS)) > ring_entries);
    assign own_value[g] = limited ? consumer + psn_t'(ring_entries - LIMIT_W'(WINDOW_PSNS)) : groups_base[g];
    assign own_pending[g] = (groups_mode[g] == MODE_ACTIVE) && (!sent_valid_q || (sent_q != own_value[g]));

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
  always_comb begin
    send_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (own_pending[g]) begin
        send_group = group_t'(g);
      end
    end
  end

  assign send_any = own_pending != '0;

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
