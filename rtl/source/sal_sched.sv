// Slot scheduler that hands the host DMA one job per free transmit slot.
module sal_sched
  import sal_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Only the park limit is read from the global configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gcfg_t                  regs_sched_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  grp_ctl_t  [GROUPS-1:0] regs_sched_grp_ctl,
    input  logic      [GROUPS-1:0] regs_sched_grp_open,
    input  logic      [GROUPS-1:0] regs_sched_grp_close,
    output logic                   sched_dma_job_valid,
    output tx_job_t                sched_dma_job,
    input  logic                   dma_sched_job_ready,
    input  inflight_t [GROUPS-1:0] dma_sched_inflight,
    input  logic      [GROUPS-1:0] dma_sched_release_busy,
    input  logic                   dma_sched_done_valid,
    input  group_t                 dma_sched_done_group,
    input  logic                   dma_sched_error_valid,
    input  group_t                 dma_sched_error_group,
    output epoch_t    [GROUPS-1:0] sched_dma_epoch,
    output logic      [GROUPS-1:0] sched_dma_active,
    output logic      [GROUPS-1:0] sched_dma_owed,
    input  logic      [GROUPS-1:0] dma_sched_room,
    output logic                   sched_repair_req_valid,
    output group_t                 sched_repair_req_group,
    input  logic                   repair_sched_rsp_valid,
    input  logic                   repair_sched_rsp_found,
    input  psn_t                   repair_sched_rsp_psn,
    input  logic      [GROUPS-1:0] repair_sched_pending,
    input  psn_t      [GROUPS-1:0] repair_sched_cumack,
    output psn_t      [GROUPS-1:0] sched_repair_next,
    output logic      [GROUPS-1:0] sched_repair_blocked,
    output logic                   sched_repair_data_valid,
    output group_t                 sched_repair_data_group,
    output psn_hold_t              sched_repair_hold,
    output logic      [GROUPS-1:0] sched_regs_disable_done,
    output logic      [GROUPS-1:0] sched_regs_error
);

  localparam int unsigned CREDIT_W = 12;
  localparam int unsigned TOTAL_W = 8;
  localparam int unsigned WAIT_W = $clog2(TX_SLOTS + 1);  // jobs of a group in the DMA
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned SHARE_W = 4;
  localparam int unsigned KEY_W = 2 + CREDIT_W + INFLIGHT_W;
  localparam int unsigned BLOCK_NUM_W = PSN_W - BLOCK_SHIFT;
  localparam int unsigned HIGH_PAD_W = BLOCK_SHIFT + BLOCK_IDX_W;
  localparam int unsigned NEXT_SPLIT = 12;

  typedef logic [CREDIT_W-1:0] credit_t;  // two's complement
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [BLOCK_NUM_W-1:0] block_num_t;

  localparam credit_t CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam credit_t CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};

  typedef enum logic [2:0] {
    PICK_IDLE,
    PICK_QUARTER,
    PICK_FINAL,
    PICK_DECIDE,
    PICK_POP,
    PICK_OFFER
  } pick_state_e;

  // Tournament entry. The key orders eligible first, then repair pending,
  // then credit, then fewest reads in flight; equal keys keep the lower group.
  typedef struct packed {
    key_t    key;
    group_t  group;
    credit_t credit;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned JOB_W = $bits(tx_job_t);
  localparam int unsigned STATE_W = $bits(pick_state_e);

  typedef entry_t [GROUPS-1:0] snap_array_t;
  typedef entry_t [QUARTERS-1:0] quarter_array_t;
  typedef logic [GROUPS*ENTRY_W-1:0] snap_bits_t;
  typedef logic [QUARTERS*ENTRY_W-1:0] quarter_bits_t;
  typedef logic [GROUPS-1:0][SHARE_W-1:0] weight_array_t;

  // CONTEXT STATE
  psn_t          [  GROUPS-1:0]              next_q;
  credit_t       [  GROUPS-1:0]              credit_q;
  logic          [  GROUPS-1:0][ WAIT_W-1:0] waiting_q;
  epoch_t        [  GROUPS-1:0]              epoch_q;
  logic          [  GROUPS-1:0]              error_q;

  // CONTEXT STATUS
  logic          [  GROUPS-1:0]              group_enabled;
  logic          [  GROUPS-1:0]              group_error;
  logic          [  GROUPS-1:0]              group_reset;
  logic          [  GROUPS-1:0]              group_event;
  logic          [  GROUPS-1:0]              data_ready;
  logic          [  GROUPS-1:0]              parked;
  logic          [  GROUPS-1:0]              group_active;
  logic          [  GROUPS-1:0]              eligible;
  logic          [  GROUPS-1:0]              no_room;
  logic          [  GROUPS-1:0]              credited;
  logic          [  GROUPS-1:0]              owed;
  logic          [  GROUPS-1:0]              active_q;
  logic          [  GROUPS-1:0]              last_ready;
  logic          [  GROUPS-1:0][SHARE_W-1:0] weight;
  logic                                      any_group_event;

  // PICK PIPELINE
  pick_state_e                               state_q;
  logic          [ STATE_W-1:0]              state_bits_q;
  pick_state_e                               state_d;
  logic                                      pick_start;
  logic                                      pick_abort_q;
  logic          [  GROUPS-1:0]              snap_credited_q;
  entry_t        [  GROUPS-1:0]              snap_entry_d;
  entry_t        [  GROUPS-1:0]              snap_entry_q;
  snap_bits_t                                snap_entry_d_bits;
  snap_bits_t                                snap_entry_q_bits;
  weight_array_t                             snap_weight_q;
  logic          [ TOTAL_W-1:0]              snap_total_d;
  logic          [ TOTAL_W-1:0]              snap_total_q;
  logic          [ TOTAL_W-1:0]              last_total_q;
  entry_t        [QUARTERS-1:0]              quarter_d;
  entry_t        [QUARTERS-1:0]              quarter_q;
  quarter_bits_t                             quarter_d_bits;
  quarter_bits_t                             quarter_q_bits;
  entry_t                                    final_d;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                                    winner_q;  // the key is spent once the winner is known
  /* verilator lint_on UNUSEDSIGNAL */
  group_t                                    winner_group;
  logic                                      winner_valid;
  logic                                      winner_event;
  logic                                      winner_repair;
  logic                                      pick_commit;
  logic                                      pick_pop;
  logic                                      pick_data;
  credit_t                                   winner_credit;
  logic                                      pop_cancel_q;
  logic                                      pop_accept;
  logic                                      pop_drop;

  // JOB OUTPUT
  tx_job_t                                   job_d;
  tx_job_t                                   job_q;
  logic                                      job_load;
  logic                                      job_accept;
  logic                                      job_withdraw;
  logic                                      data_accept;
  logic                                      data_valid_q;
  group_t                                    data_group_q;
  logic                                      req_valid_q;

  // SATURATING CREDIT ARITHMETIC
  function automatic credit_t credit_add(input credit_t credit, input logic [TOTAL_W-1:0] amount,
                                         input logic subtract);
    logic signed [CREDIT_W+1:0] wide;
    logic signed [CREDIT_W+1:0] amount_wide;
    amount_wide = $signed({{(CREDIT_W + 2 - TOTAL_W) {1'b0}}, amount});
    wide = $signed({{2{credit[CREDIT_W-1]}}, credit});
    wide = subtract ? wide - amount_wide : wide + amount_wide;
    if (wide > $signed((CREDIT_W + 2)'(CREDIT_MAX))) begin
      return CREDIT_MAX;
    end
    if (wide < $signed({2'b11, CREDIT_MIN})) begin
      return CREDIT_MIN;
    end
    return wide[CREDIT_W-1:0];
  endfunction

  // True when value + 1 equals target. The bits that differ must be a run of
  // ones from bit 0, with the target's 1 at the top of the run and zeros
  // below it. Every test is local to a bit and its neighbour, so no carry
  // runs along the PSN. The wrap from all ones to zero is taken apart.
  function automatic logic follows(input psn_t value, input psn_t target);
    psn_t differ;
    logic [PSN_W:0] above;
    logic run;
    differ = value ^ target;
    above = {1'b0, differ};
    run = differ[0];
    for (int unsigned index = 0; index < PSN_W; index++) begin
      if (index > 0) begin
        run = run && (!differ[index] || differ[index-1]);
      end
      run = run && (!differ[index] || (target[index] == !above[index+1]));
    end
    return run || ((value == '1) && (target == '0));
  endfunction

  // Same result as in_window on the PSNs' block numbers. The block distance
  // is split at the window size, and the high part is compared with the
  // base's high part or its increment, so no subtract runs the width of the
  // PSN. The increment is tested by follows on the high parts moved to the
  // top of a PSN, the base's filled with ones below, to keep a carry chain
  // off the path from the cumulative ACK into the snapshot.
  function automatic logic window_holds(input block_num_t base, input block_num_t block);
    logic [BLOCK_IDX_W:0] low;
    psn_t base_high;
    psn_t block_high;
    low = {1'b0, block[BLOCK_IDX_W-1:0]} - {1'b0, base[BLOCK_IDX_W-1:0]};
    base_high = {base[BLOCK_NUM_W-1:BLOCK_IDX_W], {HIGH_PAD_W{1'b1}}};
    block_high = {block[BLOCK_NUM_W-1:BLOCK_IDX_W], {HIGH_PAD_W{1'b0}}};
    if (low[BLOCK_IDX_W]) begin
      return follows(base_high, block_high);
    end
    return block[BLOCK_NUM_W-1:BLOCK_IDX_W] == base[BLOCK_NUM_W-1:BLOCK_IDX_W];
  endfunction

  // Highest key of four, the lowest place among equal keys. The six compares
  // run side by side and drive a one-hot select, because a two-level
  // tournament of compares and selects does not fit in a cycle.
  function automatic entry_t entry_max4(input entry_t [3:0] entries);
    logic [3:0] wins;
    entry_t best;
    wins = '1;
    for (int unsigned low = 0; low < 4; low++) begin
      for (int unsigned high = low + 1; high < 4; high++) begin
        if (entries[high].key > entries[low].key) begin
          wins[low] = 1'b0;
        end else begin
          wins[high] = 1'b0;
        end
      end
    end
    best = '0;
    for (int unsigned place = 0; place < 4; place++) begin
      best = best | (entries[place] & {ENTRY_W{wins[place]}});
    end
    return best;
  endfunction

  // CONTEXT STATUS
  assign any_group_event = (|regs_sched_grp_open) || (|regs_sched_grp_close) || dma_sched_error_valid;

  for (genvar g = 0; g < GROUPS; g++) begin : g_status
    logic next_at_producer;
    logic below_cap;

    assign group_enabled[g] = regs_sched_grp_ctl[g].enable;
    assign group_error[g] = dma_sched_error_valid && (dma_sched_error_group == group_t'(g));
    assign group_reset[g] = regs_sched_grp_open[g] || regs_sched_grp_close[g];
    assign group_event[g] = group_reset[g] || group_error[g];
    assign weight[g] = (regs_sched_grp_ctl[g].share == '0) ? SHARE_W'(1) : regs_sched_grp_ctl[g].share;
    assign next_at_producer = next_q[g] == regs_sched_grp_ctl[g].doorbell_psn;
    assign last_ready[g] = follows(next_q[g], regs_sched_grp_ctl[g].doorbell_psn);
    assign data_ready[g] = !next_at_producer && window_holds(
        repair_sched_cumack[g][PSN_W-1:BLOCK_SHIFT], next_q[g][PSN_W-1:BLOCK_SHIFT]
    );
    assign parked[g] = (regs_sched_gcfg.park_limit != '0)
        && (waiting_q[g] >= WAIT_W'(regs_sched_gcfg.park_limit));
    assign group_active[g] = group_enabled[g] && !error_q[g]
        && (repair_sched_pending[g] || data_ready[g]);
    assign eligible[g] = group_active[g] && !parked[g] && dma_sched_room[g];
    assign sched_repair_blocked[g] = group_enabled[g] && !error_q[g] && !data_ready[g];

    // A group passed over for want of room is still credited its weight, and
    // the winner pays for it, until its credit reaches twice the total of the
    // last pick. It wins once it fits and makes up about two slots at most,
    // so a long wait on host memory never buys it a long run of slots.
    assign below_cap = credit_q[g][CREDIT_W-1]
        || (credit_q[g][CREDIT_W-2:0] < (CREDIT_W - 1)'({last_total_q, 1'b0}));
    assign no_room[g] = group_active[g] && !parked[g] && !dma_sched_room[g];
    assign credited[g] = eligible[g] || (no_room[g] && below_cap);

    // A positive credit at the cap is owed slots, which the DMA claims for
    // the group while it has no room.
    assign owed[g] = group_active[g] && !parked[g] && !below_cap && (credit_q[g] != '0);
  end

  // ACTIVE GROUPS
  sal_reg #(
      .WIDTH(GROUPS)
  ) u_active (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (group_active != active_q),
      .d    (group_active),
      .q    (active_q)
  );

  assign sched_dma_active = active_q;

  sal_reg #(
      .WIDTH(GROUPS)
  ) u_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (owed != sched_dma_owed),
      .d    (owed),
      .q    (sched_dma_owed)
  );

  // PICK CONTROL
  assign pick_start = (state_q == PICK_IDLE) && dma_sched_job_ready && (|eligible);
  assign winner_group = winner_q.group;
  assign winner_event = group_event[winner_group];
  assign winner_valid = eligible[winner_group] && !pick_abort_q && !any_group_event;
  assign winner_repair = repair_sched_pending[winner_group];
  assign pick_commit = (state_q == PICK_DECIDE) && winner_valid;
  assign pick_pop = pick_commit && winner_repair;
  assign pick_data = pick_commit && !winner_repair;
  assign pop_accept = (state_q == PICK_POP) && repair_sched_rsp_valid && repair_sched_rsp_found
      && !pop_cancel_q && !winner_event;
  assign pop_drop = (state_q == PICK_POP) && repair_sched_rsp_valid && !pop_accept;
  assign job_accept = (state_q == PICK_OFFER) && dma_sched_job_ready;
  assign job_withdraw = (state_q == PICK_OFFER) && !dma_sched_job_ready && winner_event;

  always_comb begin
    state_d = state_q;
    case (state_q)
      PICK_IDLE:    if (pick_start) state_d = PICK_QUARTER;
      PICK_QUARTER: state_d = PICK_FINAL;
      PICK_FINAL:   state_d = PICK_DECIDE;
      PICK_DECIDE: begin
        if (pick_pop) state_d = PICK_POP;
        else if (pick_data) state_d = PICK_OFFER;
        else state_d = PICK_IDLE;
      end
      PICK_POP: begin
        if (pop_accept) state_d = PICK_OFFER;
        else if (pop_drop) state_d = PICK_IDLE;
      end
      PICK_OFFER:   if (job_accept || job_withdraw) state_d = PICK_IDLE;
      default:      state_d = PICK_IDLE;
    endcase
  end

  sal_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_d != state_q),
      .d    (state_d),
      .q    (state_bits_q)
  );

  assign state_q = pick_state_e'(state_bits_q);

  // A group event between the snapshot and the decision may have reset a
  // credit that the snapshot still holds, so the pick is thrown away.
  sal_reg u_pick_abort (
      .clk(clk),
      .rst_n(rst_n),
      .en   (pick_start || (((state_q == PICK_QUARTER) || (state_q == PICK_FINAL)) && any_group_event)),
      .d(any_group_event),
      .q(pick_abort_q)
  );

  // SNAPSHOT
  // Every context's credit is taken with its weight added. Only credited
  // contexts write it back, and an ineligible key loses on its top bit, so
  // eligibility steers no credit bit here.
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      snap_entry_d[g].group = group_t'(g);
      snap_entry_d[g].credit = credit_add(credit_q[g], TOTAL_W'(weight[g]), 1'b0);
      snap_entry_d[g].key = {
        eligible[g],
        eligible[g] && repair_sched_pending[g],
        ~snap_entry_d[g].credit[CREDIT_W-1],
        snap_entry_d[g].credit[CREDIT_W-2:0],
        ~dma_sched_inflight[g]
      };
    end
  end

  sal_reg_nr #(
      .WIDTH(GROUPS * ENTRY_W)
  ) u_snap_entry (
      .clk(clk),
      .en (pick_start),
      .d  (snap_entry_d_bits),
      .q  (snap_entry_q_bits)
  );

  assign snap_entry_d_bits = snap_bits_t'(snap_entry_d);
  assign snap_entry_q = snap_array_t'(snap_entry_q_bits);

  sal_reg_nr #(
      .WIDTH(GROUPS)
  ) u_snap_credited (
      .clk(clk),
      .en (pick_start),
      .d  (credited),
      .q  (snap_credited_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUPS * SHARE_W)
  ) u_snap_weight (
      .clk(clk),
      .en (pick_start),
      .d  (weight),
      .q  (snap_weight_q)
  );

  // The credited total is summed from the snapshot while the tournament
  // runs, because it is first needed at the decision.
  always_comb begin
    logic [GROUPS-1:0][TOTAL_W-1:0] partial;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      partial[g] = snap_credited_q[g] ? TOTAL_W'(snap_weight_q[g]) : '0;
    end
    for (int unsigned span = 1; span < GROUPS; span = span * 2) begin
      for (int unsigned g = 0; g + span < GROUPS; g = g + 2 * span) begin
        partial[g] = partial[g] + partial[g+span];
      end
    end
    snap_total_d = partial[0];
  end

  sal_reg_nr #(
      .WIDTH(TOTAL_W)
  ) u_snap_total (
      .clk(clk),
      .en (state_q == PICK_QUARTER),
      .d  (snap_total_d),
      .q  (snap_total_q)
  );

  sal_reg #(
      .WIDTH(TOTAL_W)
  ) u_last_total (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pick_commit),
      .d    (snap_total_q),
      .q    (last_total_q)
  );

  // TOURNAMENT
  always_comb begin
    for (int unsigned quarter = 0; quarter < QUARTERS; quarter++) begin
      quarter_d[quarter] = entry_max4(snap_entry_q[4*quarter+:4]);
    end
    final_d = entry_max4(quarter_q);
  end

  sal_reg_nr #(
      .WIDTH(QUARTERS * ENTRY_W)
  ) u_quarter (
      .clk(clk),
      .en (state_q == PICK_QUARTER),
      .d  (quarter_d_bits),
      .q  (quarter_q_bits)
  );

  assign quarter_d_bits = quarter_bits_t'(quarter_d);
  assign quarter_q = quarter_array_t'(quarter_q_bits);

  sal_reg_nr #(
      .WIDTH(ENTRY_W)
  ) u_winner (
      .clk(clk),
      .en (state_q == PICK_FINAL),
      .d  (final_d),
      .q  (winner_q)
  );

  // CREDITS
  // Every credited context gains its weight and the winner pays the credited
  // total, so a repair pick that jumps share order is still charged.
  assign winner_credit = credit_add(winner_q.credit, snap_total_q, 1'b1);

  for (genvar g = 0; g < GROUPS; g++) begin : g_credit
    sal_reg #(
        .WIDTH(CREDIT_W)
    ) u_credit (
        .clk(clk),
        .rst_n(rst_n),
        .en(group_reset[g] || (pick_commit && snap_credited_q[g])),
        .d    (group_reset[g] ? '0
               : (winner_group == group_t'(g)) ? winner_credit : snap_entry_q[g].credit),
        .q(credit_q[g])
    );
  end

  // REPAIR POP
  sal_reg u_req_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pick_pop || req_valid_q),
      .d    (pick_pop),
      .q    (req_valid_q)
  );

  // A close or stop of the group while its pop is out drops the answer. A
  // flag is kept rather than the epoch, which may have wrapped by then.
  sal_reg u_pop_cancel (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pick_pop || ((state_q == PICK_POP) && winner_event)),
      .d    (!pick_pop),
      .q    (pop_cancel_q)
  );

  assign sched_repair_req_valid = req_valid_q;
  assign sched_repair_req_group = winner_group;

  // JOB
  always_comb begin
    job_d.group = winner_group;
    job_d.epoch = epoch_q[winner_group];
    if (state_q == PICK_POP) begin
      job_d.psn    = repair_sched_rsp_psn;
      job_d.repair = 1'b1;
      job_d.last   = 1'b0;
    end else begin
      job_d.psn    = next_q[winner_group];
      job_d.repair = 1'b0;
      job_d.last   = last_ready[winner_group];
    end
  end

  assign job_load = pick_data || pop_accept;

  sal_reg_nr #(
      .WIDTH(JOB_W)
  ) u_job (
      .clk(clk),
      .en (job_load),
      .d  (job_d),
      .q  (job_q)
  );

  // A close or stop of the job's group withdraws the offer at the next edge,
  // the edge that steps the epoch, so an offered job is always of the
  // current epoch. A handshake in the event cycle still hands the job over,
  // and the DMA drops it as stale.
  assign sched_dma_job_valid = state_q == PICK_OFFER;
  assign sched_dma_job = job_q;
  assign data_accept = job_accept && !job_q.repair;

  // The release hold covers the pop response cycle from the repair engine
  // side, then this job until the cycle it is accepted or withdrawn. A
  // withdrawn REPAIR is not put back as pending, because its group is reset
  // or stays stopped until it is opened again, which clears its repairs.
  assign sched_repair_hold.valid = (state_q == PICK_OFFER) && job_q.repair;
  assign sched_repair_hold.group = job_q.group;
  assign sched_repair_hold.psn = job_q.psn;

  // DATA NOTICE
  sal_reg u_data_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (data_accept || data_valid_q),
      .d    (data_accept),
      .q    (data_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W)
  ) u_data_group (
      .clk(clk),
      .en (data_accept),
      .d  (job_q.group),
      .q  (data_group_q)
  );

  assign sched_repair_data_valid = data_valid_q;
  assign sched_repair_data_group = data_group_q;

  // PER-GROUP COUNTERS
  for (genvar g = 0; g < GROUPS; g++) begin : g_context
    logic job_for_group;
    logic data_for_group;
    logic done_for_group;
    logic [WAIT_W-1:0] waiting_d;
    psn_t next_d;
    logic next_low_full_q;
    logic owned;

    assign job_for_group  = job_accept && (job_q.group == group_t'(g));
    assign data_for_group = data_accept && (job_q.group == group_t'(g));
    assign done_for_group = dma_sched_done_valid && (dma_sched_done_group == group_t'(g));

    // The DMA reports every job it took as done, old epochs included, so the
    // count is never cleared and a disable waits for it to drain.
    always_comb begin
      waiting_d = waiting_q[g];
      if (job_for_group && !done_for_group) begin
        waiting_d = waiting_q[g] + 1'b1;
      end else if (!job_for_group && done_for_group && (waiting_q[g] != '0)) begin
        waiting_d = waiting_q[g] - 1'b1;
      end
    end

    // The increment is split at bit 12 with the carry of the low half kept
    // in a flop, because a 24-bit carry chain alone fills most of a cycle
    // in the slow corner.
    always_comb begin
      next_d = regs_sched_grp_ctl[g].start_psn;
      if (!regs_sched_grp_open[g]) begin
        next_d[NEXT_SPLIT-1:0] = next_q[g][NEXT_SPLIT-1:0] + 1'b1;
        next_d[PSN_W-1:NEXT_SPLIT] = next_q[g][PSN_W-1:NEXT_SPLIT] + next_low_full_q;
      end
    end

    sal_reg u_next_low_full (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_sched_grp_open[g] || data_for_group),
        .d    (next_d[NEXT_SPLIT-1:0] == '1),
        .q    (next_low_full_q)
    );

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_next (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_sched_grp_open[g] || data_for_group),
        .d    (next_d),
        .q    (next_q[g])
    );

    sal_reg #(
        .WIDTH(WAIT_W)
    ) u_waiting (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (waiting_d != waiting_q[g]),
        .d    (waiting_d),
        .q    (waiting_q[g])
    );

    sal_reg #(
        .WIDTH(EPOCH_W)
    ) u_epoch (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_sched_grp_close[g] || group_error[g]),
        .d    (epoch_q[g] + 1'b1),
        .q    (epoch_q[g])
    );

    sal_reg u_error (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_sched_grp_open[g] || group_error[g]),
        .d    (group_error[g]),
        .q    (error_q[g])
    );

    // A pop in flight or a job on offer counts as a job waiting.
    assign owned = ((state_q == PICK_POP) || (state_q == PICK_OFFER)) && (winner_group == group_t'(g));

    assign sched_regs_disable_done[g] = !group_enabled[g] && (dma_sched_inflight[g] == '0)
        && (waiting_q[g] == '0) && !owned && !dma_sched_release_busy[g];
  end

  assign sched_dma_epoch   = epoch_q;
  assign sched_repair_next = next_q;
  assign sched_regs_error  = error_q;

endmodule
