// Released PSN of the repair engine against the cumulative ACK and every REPAIR in flight.
module sal_release_formal
  import sal_pkg::*;
#(
    parameter bit CHECK_CUMACK = 1'b1,
    parameter bit CHECK_HOLDS  = 1'b1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    idle,             // held during the init sweeps
    input logic                    tick_us_in,
    input gcfg_t                   gcfg_in,
    input grp_ctl_t [  GROUPS-1:0] grp_ctl_in,
    input logic                    enable_write_in,  // a GROUP_ENABLE write
    input logic     [  GROUPS-1:0] enable_value_in,
    input logic                    error_valid_in,   // an AXI error stops a group
    input group_t                  error_group_in,
    input logic                    root_valid_in,
    input ctl_evt_t                root_in,
    input logic     [  GROUPS-1:0] data_step_in,     // the scheduler sends new data
    input logic     [  GROUPS-1:0] blocked_in,
    input logic                    pop_valid_in,
    input group_t                  pop_group_in,
    input logic                    offer_take_in,    // the host DMA takes the offered job
    input tx_slot_t                offer_slot_in,    // into the hold entry of this slot
    input logic     [TX_SLOTS-1:0] slot_free_in,     // a job is sent or dropped
    input logic                    tx_ready_in,
    input logic                    record_ready_in
);


  localparam int unsigned ACTIVE = 2;
  localparam int unsigned SPAN_MAX = 1 << (PSN_W - 2);

  // STIMULUS
  // Frames and jobs name groups 0 and 1 only, so the state of the other
  // groups folds to constants and the model stays small.
  logic                    tick_us;
  gcfg_t                   gcfg;
  grp_ctl_t [  GROUPS-1:0] grp_ctl;
  logic                    enable_write;
  logic     [  GROUPS-1:0] enable_value;
  logic                    error_valid;
  group_t                  error_group;
  logic                    root_valid;
  ctl_evt_t                root;
  logic     [  GROUPS-1:0] data_step;
  logic     [  GROUPS-1:0] blocked;
  logic                    pop_valid;
  group_t                  pop_group;
  logic                    offer_take;
  tx_slot_t                offer_slot;
  logic     [TX_SLOTS-1:0] slot_free;
  logic                    tx_ready;
  logic                    record_ready;

  function automatic group_t active_group(input group_t group);
    return group_t'(group[0]);
  endfunction

  always_comb begin
    tick_us               = tick_us_in;
    gcfg                  = gcfg_in;
    // PARTIAL and the LAST spacing change only when probes leave, never a
    // released PSN, so both are held at zero to keep the model small. With a
    // tail interval of 1 us the free blocked and DATA inputs still start or
    // withhold a probe at nearly any tick, and the output is free to stall.
    gcfg.ack_interval_us  = '0;
    gcfg.tail_interval_us = long_timer_t'(1);
    grp_ctl               = grp_ctl_in;
    enable_write          = enable_write_in;
    enable_value          = enable_value_in & GROUPS'((1 << ACTIVE) - 1);
    error_valid           = error_valid_in;
    error_group           = active_group(error_group_in);
    root_valid            = root_valid_in;
    root                  = root_in;
    root.group            = active_group(root_in.group);
    root.flags            = '0;
    data_step             = data_step_in & GROUPS'((1 << ACTIVE) - 1);
    blocked               = blocked_in & GROUPS'((1 << ACTIVE) - 1);
    pop_valid             = pop_valid_in;
    pop_group             = active_group(pop_group_in);
    offer_take            = offer_take_in;
    offer_slot            = offer_slot_in;
    slot_free             = slot_free_in;
    tx_ready              = tx_ready_in;
    record_ready          = record_ready_in;
    for (int g = ACTIVE; g < GROUPS; g++) begin
      grp_ctl[g] = '0;
    end
    if (idle) begin
      tick_us      = '0;
      gcfg         = '0;
      grp_ctl      = '0;
      enable_write = '0;
      enable_value = '0;
      error_valid  = '0;
      error_group  = '0;
      root_valid   = '0;
      root         = '0;
      data_step    = '0;
      blocked      = '0;
      pop_valid    = '0;
      pop_group    = '0;
      offer_take   = '0;
      offer_slot   = '0;
      slot_free    = '0;
      tx_ready     = '0;
      record_ready = '0;
    end
  end

  // GROUP ENABLE
  // Enables change through register writes, at most one every two cycles.
  // A write pulses open or close and the new enable shows in the next cycle.
  logic     [GROUPS-1:0] enable_q;
  logic     [GROUPS-1:0] grp_open;
  logic     [GROUPS-1:0] grp_close;
  logic     [GROUPS-1:0] group_event;
  logic                  write_q;
  grp_ctl_t [GROUPS-1:0] grp_ctl_live;

  assign grp_open    = enable_write ? (enable_value & ~enable_q) : '0;
  assign grp_close   = enable_write ? (enable_q & ~enable_value) : '0;
  assign group_event = grp_open | grp_close;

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

  // REPAIR ENGINE
  logic                        init_done;
  logic                        root_ready;
  psn_t       [    GROUPS-1:0] next_q;
  logic                        pop_rsp_valid;
  logic                        pop_rsp_found;
  psn_t                        pop_rsp_psn;
  logic       [    GROUPS-1:0] pending;
  psn_t       [    GROUPS-1:0] cumack;
  psn_hold_t                   sched_hold;
  psn_hold_t  [  TX_SLOTS-1:0] busy;
  psn_t       [    GROUPS-1:0] released;
  logic                        tx_valid;
  tx_ctl_t                     tx;
  logic                        record_valid;
  group_psn_t                  record;
  logic       [     STATS-1:0] stat;
  logic       [IRQ_CAUSES-1:0] irq;
  logic                        data_valid_q;
  group_t                      data_group_q;
  // LAST spacing touches no released PSN, so the transmitter's notices are tied off.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    GROUPS-1:0] last_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  sal_repair u_repair (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tick_us                 (tick_us),
      .regs_repair_gcfg        (gcfg),
      .regs_repair_grp_ctl     (grp_ctl_live),
      .regs_repair_grp_open    (grp_open),
      .regs_repair_grp_close   (grp_close),
      .dma_repair_error_valid  (error_valid),
      .dma_repair_error_group  (error_group),
      .repair_init_done        (init_done),
      .rx_repair_ctl_valid     (root_valid),
      .rx_repair_ctl           (root),
      .repair_rx_ctl_ready     (root_ready),
      .sched_repair_next       (next_q),
      .sched_repair_blocked    (blocked),
      .sched_repair_data_valid (data_valid_q),
      .sched_repair_data_group (data_group_q),
      .tx_repair_data_valid    (1'b0),
      .tx_repair_data_group    ('0),
      .tx_repair_data_last     (1'b0),
      .repair_tx_last_ok       (last_ok),
      .sched_repair_req_valid  (pop_valid),
      .sched_repair_req_group  (pop_group),
      .repair_sched_rsp_valid  (pop_rsp_valid),
      .repair_sched_rsp_found  (pop_rsp_found),
      .repair_sched_rsp_psn    (pop_rsp_psn),
      .repair_sched_pending    (pending),
      .repair_sched_cumack     (cumack),
      .sched_repair_hold       (sched_hold),
      .dma_repair_busy         (busy),
      .repair_regs_released    (released),
      .repair_tx_ctl_valid     (tx_valid),
      .repair_tx_ctl           (tx),
      .tx_repair_ctl_ready     (tx_ready),
      .repair_dma_release_valid(record_valid),
      .repair_dma_release      (record),
      .dma_repair_release_ready(record_ready),
      .repair_regs_stat        (stat),
      .repair_regs_irq         (irq)
  );

  // SCHEDULER AND DMA MODEL
  // The next PSN starts at START_PSN and steps by one while the window
  // allows. One pop is outstanding at a time, its answer is offered to the
  // host DMA, and the offer stops showing once the group has an event. The
  // DMA takes the offer into the hold entry of any free slot the stimulus
  // names. A real job of two or four slots leaves the entries of its other
  // slots empty, which is one of the cases the free choice covers.
  logic                  pop_owed_q;
  group_t                pop_group_q;
  logic                  offer_valid_q;
  logic                  offer_current_q;
  group_t                offer_group_q;
  psn_t                  offer_psn_q;
  logic                  offer_load;
  logic                  offer_accept;
  logic   [TX_SLOTS-1:0] slot_busy_q;
  logic   [TX_SLOTS-1:0] slot_stale_q;
  group_t [TX_SLOTS-1:0] slot_group_q;
  psn_t   [TX_SLOTS-1:0] slot_psn_q;
  logic   [TX_SLOTS-1:0] slot_take;
  logic   [TX_SLOTS-1:0] slot_release;

  for (genvar g = 0; g < GROUPS; g++) begin : g_next
    logic step;

    assign step = data_step[g] && enable_q[g] && in_window(cumack[g], next_q[g]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_q[g] <= '0;
      end else if (grp_open[g]) begin
        next_q[g] <= grp_ctl[g].start_psn;
      end else if (step) begin
        next_q[g] <= next_q[g] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      data_group_q <= '0;
    end else begin
      data_valid_q <= data_step[0] || data_step[1];
      data_group_q <= data_step[0] ? group_t'(0) : group_t'(1);
    end
  end

  assign offer_load   = pop_rsp_valid && pop_rsp_found;
  assign offer_accept = offer_valid_q && offer_take && !slot_busy_q[offer_slot];
  assign slot_take    = offer_accept ? (TX_SLOTS'(1) << offer_slot) : '0;
  assign slot_release = slot_free & slot_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_owed_q      <= 1'b0;
      offer_valid_q   <= 1'b0;
      offer_current_q <= 1'b0;
      slot_busy_q     <= '0;
      slot_stale_q    <= '0;
    end else begin
      if (pop_valid) begin
        pop_owed_q <= 1'b1;
      end else if (pop_rsp_valid) begin
        pop_owed_q <= 1'b0;
      end
      if (offer_load) begin
        offer_valid_q   <= 1'b1;
        offer_current_q <= !group_event[pop_group_q];
      end else begin
        if (offer_accept) begin
          offer_valid_q <= 1'b0;
        end
        if (group_event[offer_group_q]) begin
          offer_current_q <= 1'b0;
        end
      end
      for (int slot = 0; slot < TX_SLOTS; slot++) begin
        if (slot_take[slot]) begin
          slot_busy_q[slot]  <= 1'b1;
          slot_stale_q[slot] <= !offer_current_q || group_event[offer_group_q];
        end else if (slot_release[slot]) begin
          slot_busy_q[slot] <= 1'b0;
        end else if (grp_open[slot_group_q[slot]]) begin
          slot_stale_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      pop_group_q <= pop_group;
    end
    if (offer_load) begin
      offer_group_q <= pop_group_q;
      offer_psn_q   <= pop_rsp_psn;
    end
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (slot_take[slot]) begin
        slot_group_q[slot] <= offer_group_q;
        slot_psn_q[slot]   <= offer_psn_q;
      end
    end
  end

  always_comb begin
    sched_hold.valid = offer_valid_q && offer_current_q;
    sched_hold.group = offer_group_q;
    sched_hold.psn   = offer_psn_q;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      busy[slot].valid = slot_busy_q[slot];
      busy[slot].group = slot_group_q[slot];
      busy[slot].psn   = slot_psn_q[slot];
    end
  end

  // INPUT HISTORY
  logic                  idle_q;
  logic                  root_valid_q;
  logic                  root_ready_q;
  ctl_evt_t              root_q;
  gcfg_t                 gcfg_q;
  grp_ctl_t [GROUPS-1:0] grp_ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q       <= 1'b1;
      root_valid_q <= 1'b0;
      root_ready_q <= 1'b0;
    end else begin
      idle_q       <= idle;
      root_valid_q <= root_valid;
      root_ready_q <= root_ready;
    end
  end

  always_ff @(posedge clk) begin
    root_q    <= root;
    gcfg_q    <= gcfg;
    grp_ctl_q <= grp_ctl;
  end

  // ENVIRONMENT
  always_comb begin
    assume (rst_n);
    assume (!idle);
    assume (!(enable_write && write_q));
    assume (!pop_valid || (!pop_owed_q && !offer_valid_q));
    // No REPAIR waits while 2^22 PSNs are acknowledged, so every distance
    // below stays inside half the PSN space.
    for (int g = 0; g < ACTIVE; g++) begin
      assume (psn_t'(cumack[g] - released[g]) < psn_t'(SPAN_MAX));
    end
  end

  // Frames wait unchanged until taken, and settings hold still.
  always_ff @(posedge clk) begin
    if (!idle_q) begin
      assume (!(root_valid_q && !root_ready_q) || (root_valid && (root == root_q)));
      assume (gcfg == gcfg_q);
      assume (grp_ctl == grp_ctl_q);
    end
  end

  // PROPERTY
  // The released PSN of a group is never beyond its cumulative ACK, nor
  // beyond a REPAIR of its current epoch that is answered, offered or fetched.
  for (genvar g = 0; g < ACTIVE; g++) begin : g_release
    always_ff @(posedge clk) begin
      if (CHECK_CUMACK) begin
        assert (!psn_before(cumack[g], released[g]));
      end
      if (CHECK_HOLDS) begin
        if (offer_load && (pop_group_q == group_t'(g))) begin
          assert (!psn_before(pop_rsp_psn, released[g]));
        end
        if (sched_hold.valid && (sched_hold.group == group_t'(g))) begin
          assert (!psn_before(sched_hold.psn, released[g]));
        end
        for (int slot = 0; slot < TX_SLOTS; slot++) begin
          if (slot_busy_q[slot] && !slot_stale_q[slot] && (slot_group_q[slot] == group_t'(g))) begin
            assert (!psn_before(slot_psn_q[slot], released[g]));
          end
        end
      end
    end
  end

  // INDUCTION
  // Facts that make the cumulative ACK check inductive.
  logic   [2:0] eval_valid;
  group_t [2:0] eval_group;

  assign eval_valid = {
    u_repair.u_release.eval_valid_s3_q,
    u_repair.u_release.eval_valid_s2_q,
    u_repair.u_release.eval_valid_s1_q
  };
  assign eval_group = {
    u_repair.u_release.eval_group_s3_q,
    u_repair.u_release.eval_group_s2_q,
    u_repair.u_release.eval_group_s1_q
  };

  for (genvar g = 0; g < ACTIVE; g++) begin : g_cumack
    psn_t span;

    assign span = cumack[g] - released[g];

    always_ff @(posedge clk) begin
      if (CHECK_CUMACK) begin
        assert (psn_t'(next_q[g] - block_base(cumack[g])) <= psn_t'(WINDOW_PSNS));
        assert (psn_t'(next_q[g] - cumack[g]) <= psn_t'(WINDOW_PSNS));
        if (u_repair.valid_s2_q && u_repair.live_s2_q && (u_repair.evt_s2_q.group == group_t'(g))) begin
          assert (u_repair.cumack_s2_q == cumack[g]);
          assert (psn_t'(u_repair.next_s2_q - cumack[g]) <= psn_t'(next_q[g] - cumack[g]));
        end
        if (eval_valid[0] && (eval_group[0] == group_t'(g))) begin
          assert (u_repair.u_release.base_s1_q == released[g]);
          assert (psn_t'(u_repair.u_release.cumack_s1_q - released[g]) <= span);
        end
        if (eval_valid[1] && (eval_group[1] == group_t'(g))) begin
          assert (psn_t'(u_repair.u_release.offset_s2_q[0]) <= span);
          assert (u_repair.u_release.base_s2_q == released[g]);
        end
        if (eval_valid[2] && (eval_group[2] == group_t'(g))) begin
          assert (u_repair.u_release.base_s3_q == released[g]);
          assert (u_repair.u_release.base_high_next_s3_q
              == u_repair.u_release.base_s3_q[PSN_W-1:11] + 1'b1);
        end
        if (eval_valid[2] && (eval_group[2] == group_t'(g))) begin
          assert (psn_t'(u_repair.u_release.min_s3_q) <= span);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (CHECK_CUMACK) begin
      for (int a = 0; a < 3; a++) begin
        for (int b = a + 1; b < 3; b++) begin
          assert (!(eval_valid[a] && eval_valid[b] && (eval_group[a] == eval_group[b])));
        end
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (!idle_q) begin
      cover (offer_load);
      cover (u_repair.u_release.advance_s3 && (busy != '0));
      cover (slot_busy_q[TX_SLOTS-1]
          && (released[slot_group_q[TX_SLOTS-1]] == slot_psn_q[TX_SLOTS-1]));
    end
  end

endmodule
