// Unit test of the slot scheduler against a pick-by-pick model.
module tb_sched #(
    parameter int unsigned SEED = 1
);
  import sal_pkg::*;

  localparam int CREDIT_HIGH = 2047;
  localparam int CREDIT_LOW = -2048;
  localparam int TIMEOUT = 200;

  typedef bit [PSN_W-1:0] seq_t;

  // DUT PORTS
  logic                     clk;
  logic                     rst_n;
  gcfg_t                    gcfg;
  grp_ctl_t    [GROUPS-1:0] grp_ctl;
  logic        [GROUPS-1:0] grp_open;
  logic        [GROUPS-1:0] grp_close;
  logic                     job_valid;
  tx_job_t                  job;
  logic                     job_ready;
  inflight_t   [GROUPS-1:0] inflight;
  logic                     done_valid;
  group_t                   done_group;
  logic                     error_valid;
  group_t                   error_group;
  epoch_t      [GROUPS-1:0] epoch;
  logic                     req_valid;
  group_t                   req_group;
  logic                     rsp_valid;
  logic                     rsp_found;
  psn_t                     rsp_psn;
  logic        [GROUPS-1:0] pending;
  psn_t        [GROUPS-1:0] cumack;
  psn_t        [GROUPS-1:0] next;
  logic        [GROUPS-1:0] blocked;
  logic                     data_valid;
  group_t                   data_group;
  psn_hold_t                hold;
  logic        [GROUPS-1:0] disable_done;
  logic        [GROUPS-1:0] group_error;
  logic        [GROUPS-1:0] active;
  logic        [GROUPS-1:0] room;
  logic        [GROUPS-1:0] owed;

  // MODEL
  int                       m_credit                                                  [GROUPS];
  int                       m_waiting                                                 [GROUPS];
  int                       m_epoch                                                   [GROUPS];
  bit                       m_error                                                   [GROUPS];
  seq_t                     m_next                                                    [GROUPS];
  seq_t                     m_repairs                                                 [GROUPS] [$];
  int                       m_picks                                                   [GROUPS];
  int                       m_total_picks;
  int                       m_last_total;
  int                       m_data_notice;
  group_t                   m_data_group;
  int unsigned              passed;
  int unsigned              failed;
  int unsigned              data_jobs;
  int unsigned              repair_jobs;
  int unsigned              empty_pops;
  int unsigned              events_in_pick;
  int unsigned              withdrawn;

  // TEST STATE
  int                       owner;  // group of the pick on offer or waiting for a pop
  int                       dma_jobs                                                  [     $];
  bit                       req_waiting;
  bit                       cycle_group_event;
  int unsigned              empty_pops_percent;  // pops the repair engine answers empty
  logic        [GROUPS-1:0] active_expect;
  bit                       active_known;

  sal_sched u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_sched_gcfg        (gcfg),
      .regs_sched_grp_ctl     (grp_ctl),
      .regs_sched_grp_open    (grp_open),
      .regs_sched_grp_close   (grp_close),
      .sched_dma_job_valid    (job_valid),
      .sched_dma_job          (job),
      .dma_sched_job_ready    (job_ready),
      .dma_sched_inflight     (inflight),
      .dma_sched_release_busy ('0),
      .dma_sched_done_valid   (done_valid),
      .dma_sched_done_group   (done_group),
      .dma_sched_error_valid  (error_valid),
      .dma_sched_error_group  (error_group),
      .sched_dma_epoch        (epoch),
      .sched_dma_active       (active),
      .dma_sched_room         (room),
      .sched_dma_owed         (owed),
      .sched_repair_req_valid (req_valid),
      .sched_repair_req_group (req_group),
      .repair_sched_rsp_valid (rsp_valid),
      .repair_sched_rsp_found (rsp_found),
      .repair_sched_rsp_psn   (rsp_psn),
      .repair_sched_pending   (pending),
      .repair_sched_cumack    (cumack),
      .sched_repair_next      (next),
      .sched_repair_blocked   (blocked),
      .sched_repair_data_valid(data_valid),
      .sched_repair_data_group(data_group),
      .sched_repair_hold      (hold),
      .sched_regs_disable_done(disable_done),
      .sched_regs_error       (group_error)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CHECKS
  // The message is formatted only when the check fails.
  `define CHECK(condition, what) \
    if (condition) passed++; \
    else fail(what);

  function automatic void fail(input string what);
    failed++;
    $error("%s at %0t", what, $time);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // MODEL FUNCTIONS
  function automatic int model_weight(input int g);
    return (grp_ctl[g].share == 0) ? 1 : int'(grp_ctl[g].share);
  endfunction

  function automatic bit model_data_ready(input int g);
    seq_t window_start;
    seq_t offset;
    window_start = seq_t'(cumack[g]) & ~seq_t'(63);
    offset = m_next[g] - window_start;
    return (m_next[g] != seq_t'(grp_ctl[g].doorbell_psn)) && (offset < 512);
  endfunction

  function automatic bit model_parked(input int g);
    return (gcfg.park_limit != 0) && (m_waiting[g] >= int'(gcfg.park_limit));
  endfunction

  function automatic bit model_active(input int g);
    return grp_ctl[g].enable && !m_error[g] && ((m_repairs[g].size() != 0) || model_data_ready(g));
  endfunction

  function automatic bit model_eligible(input int g);
    return model_active(g) && !model_parked(g) && room[g];
  endfunction

  // A group passed over for room is credited while its credit is below twice
  // the total of the last pick.
  function automatic bit model_credited(input int g);
    return model_eligible(g) ||
        (model_active(g) && !model_parked(g) && !room[g] && (m_credit[g] < 2 * m_last_total));
  endfunction

  // A group is owed while it is active, not parked, and its credit is
  // positive and has reached twice the total of the last pick.
  function automatic bit model_owed(input int g);
    return model_active(g) && !model_parked(g) && (m_credit[g] >= 2 * m_last_total)
        && (m_credit[g] != 0);
  endfunction

  function automatic bit model_any_eligible();
    for (int g = 0; g < GROUPS; g++) begin
      if (model_eligible(g)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int saturate(input int value);
    if (value > CREDIT_HIGH) return CREDIT_HIGH;
    if (value < CREDIT_LOW) return CREDIT_LOW;
    return value;
  endfunction

  // Smooth weighted round robin with repairs ahead of share order.
  function automatic int model_pick(output bit repair);
    int total;
    int best;
    int candidate[GROUPS];
    bit eligible[GROUPS];
    bit credited[GROUPS];
    bit best_repair;
    bit this_repair;
    total = 0;
    best = -1;
    best_repair = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      eligible[g]  = model_eligible(g);
      credited[g]  = model_credited(g);
      candidate[g] = m_credit[g];
      if (credited[g]) begin
        total += model_weight(g);
        candidate[g] = saturate(m_credit[g] + model_weight(g));
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (!eligible[g]) continue;
      this_repair = m_repairs[g].size() != 0;
      if (best < 0 || (this_repair && !best_repair)
          || (this_repair == best_repair && candidate[g] > candidate[best])
          || (this_repair == best_repair && candidate[g] == candidate[best]
              && inflight[g] < inflight[best])) begin
        best = g;
        best_repair = this_repair;
      end
    end
    if (best >= 0) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (credited[g]) m_credit[g] = candidate[g];
      end
      m_credit[best] = saturate(candidate[best] - total);
      m_last_total = total;
      m_picks[best]++;
      m_total_picks++;
    end
    repair = best_repair;
    return best;
  endfunction

  function automatic void model_reset();
    for (int g = 0; g < GROUPS; g++) begin
      m_credit[g]  = 0;
      m_waiting[g] = 0;
      m_epoch[g]   = 0;
      m_error[g]   = 1'b0;
      m_next[g]    = '0;
      m_repairs[g].delete();
      m_picks[g] = 0;
    end
    m_total_picks = 0;
    m_last_total  = 0;
    m_data_notice = 0;
  endfunction

  // The owed flags are registered, so they are checked against the model
  // with the state held for a cycle and no pick in flight.
  function automatic void check_owed(input string what);
    logic [GROUPS-1:0] expected;
    for (int g = 0; g < GROUPS; g++) expected[g] = model_owed(g);
    `CHECK(owed == expected, $sformatf("%s: owed groups %h expected %h", what, owed, expected))
  endfunction

  // STIMULUS
  // Inputs change just after the falling edge, and one-cycle pulses are
  // cleared at the next one. Model updates are made with the input change
  // that the DUT sees at the following rising edge.
  event cycle_done;

  initial begin
    forever begin
      @(negedge clk);
      grp_open    = '0;
      grp_close   = '0;
      done_valid  = 1'b0;
      error_valid = 1'b0;
      rsp_valid   = 1'b0;
      rsp_found   = 1'b0;
      cycle_group_event = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        pending[g] = m_repairs[g].size() != 0;
      end
      check_quiet_state();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  // Active is registered from the status the DUT shows in the cycle before.
  always @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      active_expect[g] <= grp_ctl[g].enable && !group_error[g] && (pending[g] || !blocked[g]);
    end
    active_known <= rst_n;
  end

  // Status outputs that follow from the model in every cycle.
  function automatic void check_quiet_state();
    bit owned;
    if (!rst_n) return;
    if (m_data_notice == 1) begin
      `CHECK(data_valid && (data_group == m_data_group), "data notice after a DATA job")
    end else begin
      `CHECK(!data_valid, "no data notice without a DATA job")
    end
    if (m_data_notice > 0) m_data_notice--;
    if (active_known) begin
      `CHECK(active == active_expect, $sformatf("active groups %h expected %h", active, active_expect))
    end

    for (int g = 0; g < GROUPS; g++) begin
      owned = (job_valid || req_waiting) && (owner == g);
      `CHECK(next[g] == m_next[g], $sformatf("next PSN of group %0d", g))
      `CHECK(epoch[g] == epoch_t'(m_epoch[g]), $sformatf("epoch of group %0d", g))
      `CHECK(group_error[g] == m_error[g], $sformatf("error flag of group %0d", g))
      `CHECK(blocked[g] == (grp_ctl[g].enable && !m_error[g] && !model_data_ready(g)), $sformatf(
             "blocked flag of group %0d", g))
      if (!owned) begin
        `CHECK(disable_done[g] == (!grp_ctl[g].enable && inflight[g] == 0 && m_waiting[g] == 0),
               $sformatf("disable done %0d of group %0d with %0d jobs waiting", disable_done[g], g,
                         m_waiting[g]))
      end
    end
  endfunction

  task automatic open_group(input int g, input seq_t start, input int share);
    grp_ctl[g].start_psn = start;
    grp_ctl[g].share = 4'(share);
    grp_open[g] = 1'b1;
    m_next[g] = start;
    m_credit[g] = 0;
    m_error[g] = 1'b0;
    m_repairs[g].delete();
    step();
    grp_ctl[g].enable = 1'b1;
  endtask

  task automatic close_group(input int g);
    grp_close[g] = 1'b1;
    m_epoch[g]   = (m_epoch[g] + 1) % 16;
    m_credit[g]  = 0;
    m_repairs[g].delete();
    step();
    grp_ctl[g].enable = 1'b0;
  endtask

  task automatic dma_error(input int g);
    error_valid = 1'b1;
    error_group = group_t'(g);
    m_error[g]  = 1'b1;
    m_epoch[g]  = (m_epoch[g] + 1) % 16;
  endtask

  // The DMA model holds one transmit slot per job and reports each job done
  // once, in any order.
  task automatic dma_done(input int g);
    done_valid = 1'b1;
    done_group = group_t'(g);
    if (m_waiting[g] > 0) m_waiting[g]--;
    foreach (dma_jobs[index]) begin
      if (dma_jobs[index] == g) begin
        dma_jobs.delete(index);
        break;
      end
    end
  endtask

  task automatic dma_done_any();
    if (dma_jobs.size() != 0) begin
      dma_done(dma_jobs[$urandom_range(dma_jobs.size()-1, 0)]);
    end
  endtask

  task automatic do_reset();
    #3;
    rst_n = 1'b0;
    job_ready = 1'b0;
    grp_ctl = '0;
    inflight = '0;
    room = '1;
    model_reset();
    dma_jobs.delete();
    req_waiting = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
  endtask

  // SERVING SLOTS
  // One slot: ready rises with the model state stable, the DUT picks, and a
  // repair pick pops the test's repair queue first. Returns the group served,
  // or -1 when nothing was eligible.
  task automatic serve_slot(output int served, input int hold_cycles, input bit keep_ready);
    int expect_group;
    bit expect_repair;
    int wait_cycles;
    seq_t expect_psn;
    bit expect_last;
    int expect_epoch;
    tx_job_t offered;
    served = -1;
    while (gcfg.park_limit == 0 && dma_jobs.size() >= TX_SLOTS) begin
      dma_done_any();
      step();
    end
    forever begin
      job_ready = 1'b1;
      if (!model_any_eligible()) begin
        job_ready = keep_ready;
        return;
      end
      expect_group = model_pick(expect_repair);
      owner = expect_group;
      wait_cycles = 0;
      while (!job_valid && !req_valid && wait_cycles < TIMEOUT) begin
        step();
        if (hold_cycles > 0 && chance(30)) job_ready = 1'b0;
        wait_cycles++;
      end
      if (expect_repair) begin
        `CHECK(req_valid && !job_valid, $sformatf("repair pop expected for group %0d",
                                                  expect_group))
        `CHECK(req_group == group_t'(expect_group), $sformatf("pop group %0d expected %0d",
                                                              req_group, expect_group))
        req_waiting  = 1'b1;
        expect_epoch = m_epoch[expect_group];
        repeat ($urandom_range(5, 1)) step();
        rsp_valid = 1'b1;
        if (chance(empty_pops_percent) || m_repairs[expect_group].size() == 0) begin
          rsp_found = 1'b0;
          rsp_psn   = psn_t'($urandom);
          if (m_repairs[expect_group].size() != 0 && chance(50)) begin
            void'(m_repairs[expect_group].pop_front());
          end
          req_waiting = 1'b0;
          empty_pops++;
          step();
          continue;
        end
        rsp_found = 1'b1;
        expect_psn = m_repairs[expect_group].pop_front();
        rsp_psn = psn_t'(expect_psn);
        expect_last = 1'b0;
        req_waiting = 1'b0;
        step();
      end else begin
        `CHECK(job_valid && !req_valid, $sformatf("DATA job expected for group %0d", expect_group))
        expect_psn   = m_next[expect_group];
        expect_last  = (expect_psn + 1'b1) == seq_t'(grp_ctl[expect_group].doorbell_psn);
        expect_epoch = m_epoch[expect_group];
      end

      // OFFER
      wait_cycles = 0;
      while (!job_valid && wait_cycles < TIMEOUT) begin
        step();
        wait_cycles++;
      end
      `CHECK(job.group == group_t'(expect_group), $sformatf(
             "job group %0d expected %0d", job.group, expect_group))
      `CHECK(job.psn == psn_t'(expect_psn), $sformatf("job PSN %h expected %h", job.psn, expect_psn
             ))
      `CHECK(job.repair == expect_repair, "job kind")
      `CHECK(job.last == expect_last, $sformatf("LAST flag of PSN %h", job.psn))
      `CHECK(job.epoch == epoch_t'(expect_epoch), "job epoch")
      `CHECK(hold.valid == expect_repair, "release hold while a REPAIR is offered")
      `CHECK(room[job.group], $sformatf("group %0d is offered a job without room", job.group))
      offered = job;
      repeat (hold_cycles) begin
        job_ready = 1'b0;
        step();
        `CHECK(job_valid && (job == offered), "job held under backpressure")
      end
      job_ready = 1'b1;
      m_waiting[expect_group]++;
      if (expect_repair) repair_jobs++;
      else data_jobs++;
      dma_jobs.push_back(expect_group);
      if (!expect_repair) begin
        m_next[expect_group] = m_next[expect_group] + 1'b1;
        m_data_notice = 1;
        m_data_group = group_t'(expect_group);
      end
      served = expect_group;
      step();
      job_ready = keep_ready;
      return;
    end
  endtask

  // TEST: SHARES
  task automatic test_shares();
    int groups;
    int order[$];
    int weights[GROUPS];
    int total;
    int served;
    real ideal;
    real worst;
    bit change_inflight;
    for (int round = 0; round < 6; round++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (grp_ctl[g].enable) close_group(g);
      end
      groups = (round == 0) ? GROUPS : $urandom_range(GROUPS, 2);
      order.delete();
      for (int g = 0; g < GROUPS; g++) order.push_back(g);
      order.shuffle();
      total = 0;
      gcfg.park_limit = '0;
      for (int g = 0; g < GROUPS; g++) weights[g] = 0;
      for (int index = 0; index < groups; index++) begin
        weights[order[index]] = (round == 1) ? 1 : $urandom_range(15, 0);
        total += (weights[order[index]] == 0) ? 1 : weights[order[index]];
        grp_ctl[order[index]].doorbell_psn = psn_t'(24'h80_0000);
        cumack[order[index]] = psn_t'($urandom);
        open_group(order[index], seq_t'(cumack[order[index]]), weights[order[index]]);
      end
      step();
      for (int g = 0; g < GROUPS; g++) m_picks[g] = 0;
      m_total_picks = 0;
      worst = 0.0;
      change_inflight = 1'b0;
      for (int pick = 0; pick < 600; pick++) begin
        if (change_inflight) begin
          for (int g = 0; g < GROUPS; g++) inflight[g] = inflight_t'($urandom_range(16, 0));
          step();
        end
        change_inflight = chance(20) || (pick == 599);
        serve_slot(served, chance(10) ? $urandom_range(3, 1) : 0, !change_inflight);
        `CHECK(served >= 0, "every slot is served while all groups are eligible")
        cumack[served] = job.psn;
        for (int g = 0; g < GROUPS; g++) begin
          if (weights[g] == 0 && !grp_ctl[g].enable) continue;
          ideal = real'(m_total_picks) * real'((weights[g] == 0) ? 1 : weights[g]) / real'(total);
          if ((real'(m_picks[g]) - ideal) > worst) worst = real'(m_picks[g]) - ideal;
          if ((ideal - real'(m_picks[g])) > worst) worst = ideal - real'(m_picks[g]);
          `CHECK((real'(m_picks[g]) - ideal < 1.0) && (ideal - real'(m_picks[g]) < 1.0), $sformatf(
                 "group %0d has %0d of %0d slots at weight %0d of %0d",
                 g,
                 m_picks[g],
                 m_total_picks,
                 weights[g],
                 total
                 ))
        end
      end
      job_ready = 1'b0;
      step();
      $display("share round %0d: %0d groups, largest deviation %0.3f slots", round, groups, worst);
    end
  endtask

  // TEST: DIRECTED CASES
  task automatic test_directed();
    int   served;
    int   count       [GROUPS];
    seq_t base;
    bit   repair;
    int   wait_cycles;

    // Tie-break: equal weights and credits go to the fewest reads in
    // flight, then the lowest group.
    gcfg.park_limit = '0;
    for (int g = 0; g < 3; g++) begin
      grp_ctl[g].doorbell_psn = psn_t'(1000);
      cumack[g] = psn_t'(0);
      open_group(g, 0, 4);
    end
    inflight[0] = 5'd3;
    inflight[1] = 5'd1;
    inflight[2] = 5'd1;
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 1, "tie goes to the fewest reads in flight, then the lowest group")
    inflight[1] = 5'd4;
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 2, "tie goes to the fewest reads in flight")
    for (int g = 0; g < 3; g++) close_group(g);
    inflight = '0;

    // Repair ahead of share order, and charged to the share.
    grp_ctl[0].doorbell_psn = psn_t'(5000);
    grp_ctl[1].doorbell_psn = psn_t'(5000);
    cumack[0] = psn_t'(4000);
    cumack[1] = psn_t'(4000);
    open_group(0, 4000, 15);
    open_group(1, 4000, 1);
    for (int slot = 0; slot < 5; slot++) begin
      serve_slot(served, 0, 1'b0);
    end
    empty_pops_percent = 0;
    m_repairs[1].push_back(seq_t'(4001));
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 1 && job.repair, "a pending repair takes the next slot ahead of share order")
    empty_pops_percent = 12;
    count = '{default: 0};
    for (int slot = 0; slot < 15; slot++) begin
      serve_slot(served, 0, 1'b0);
      count[served]++;
    end
    `CHECK(count[1] == 0, "the repair slot was charged to the light group's share")
    close_group(0);
    close_group(1);

    // Window across PSN wrap from an unaligned cumulative ACK.
    base = 24'hFF_FFC0;
    cumack[2] = psn_t'(base + seq_t'(37));
    grp_ctl[2].doorbell_psn = psn_t'(base + seq_t'(2000));
    open_group(2, base + seq_t'(37), 3);
    for (int slot = 0; slot < 600; slot++) begin
      serve_slot(served, 0, 1'b1);
      if (served < 0) break;
    end
    job_ready = 1'b0;
    step();
    `CHECK(next[2] == psn_t'(base + seq_t'(512)),
           "DATA stops at the end of the block-aligned window")
    `CHECK(blocked[2], "a closed window blocks the group")
    cumack[2] = psn_t'(base + seq_t'(64));
    step();
    `CHECK(!blocked[2], "an ACK past one block opens the window")
    for (int slot = 0; slot < 70; slot++) begin
      serve_slot(served, 0, 1'b1);
      if (served < 0) break;
    end
    job_ready = 1'b0;
    step();
    `CHECK(next[2] == psn_t'(base + seq_t'(576)), "the window moves by whole blocks")
    close_group(2);

    // Parking at the limit of jobs waiting for data.
    gcfg.park_limit = 3'd2;
    for (int g = 4; g < 6; g++) begin
      cumack[g] = psn_t'(100);
      grp_ctl[g].doorbell_psn = psn_t'(300);
      open_group(g, 100, 8);
    end
    for (int slot = 0; slot < 4; slot++) serve_slot(served, 0, 1'b0);
    `CHECK(m_waiting[4] == 2 && m_waiting[5] == 2, "both groups reach the park limit")
    serve_slot(served, 0, 1'b0);
    `CHECK(served < 0 && !job_valid, "parked groups yield every slot")
    dma_done(5);
    step();
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 5, "a done job unparks its group")

    // A close with a job on offer withdraws it, and a DMA error stops the
    // group.
    dma_done(4);
    step();
    step();
    `CHECK(model_pick(repair) == 4 && !repair, "group 4 is the only eligible group")
    job_ready = 1'b1;
    while (!job_valid) step();
    `CHECK(job.group == 4, "group 4 is offered a job")
    job_ready = 1'b0;
    close_group(4);
    `CHECK(!job_valid && !hold.valid, "a close withdraws the offered job")
    job_ready = 1'b1;
    step();
    job_ready = 1'b0;
    `CHECK(next[4] == psn_t'(m_next[4]), "a withdrawn job does not move the next PSN")
    `CHECK(!disable_done[4], "disable waits for jobs to drain")
    repeat (2) begin
      dma_done(4);
      step();
    end
    step();
    `CHECK(disable_done[4], "disable done once the jobs have drained")
    dma_error(5);
    step();
    step();
    `CHECK(group_error[5] && blocked[5] == 1'b0, "a DMA error stops the group")
    serve_slot(served, 0, 1'b0);
    `CHECK(served < 0, "a stopped group is not served")
    close_group(5);
    dma_done(5);
    step();
    dma_done(5);
    step();
    open_group(5, 200, 1);
    step();
    `CHECK(!group_error[5], "enabling the group clears its error")

    // LAST flag on the final queued PSN.
    gcfg.park_limit = '0;
    grp_ctl[5].doorbell_psn = psn_t'(202);
    cumack[5] = psn_t'(200);
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 5 && !job.last, "PSN 200 of 202 is not LAST")
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 5 && job.last, "PSN 201 of 202 is LAST")
    serve_slot(served, 0, 1'b0);
    `CHECK(served < 0, "nothing to send at the producer PSN")
    `CHECK(blocked[5], "blocked at the producer PSN")

    // A group event during a pick throws the pick away, with no credit
    // charged, and the next pick sees the new state.
    grp_ctl[5].doorbell_psn = psn_t'(260);
    cumack[6] = psn_t'(0);
    grp_ctl[6].doorbell_psn = psn_t'(50);
    step();
    job_ready = 1'b1;
    step();
    grp_open[6] = 1'b1;
    grp_ctl[6].start_psn = '0;
    grp_ctl[6].share = 4'd15;
    m_next[6] = '0;
    m_credit[6] = 0;
    step();
    grp_ctl[6].enable = 1'b1;
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 6, "the pick after a group event takes the new group")
    close_group(5);
    close_group(6);
    while (dma_jobs.size() != 0) begin
      dma_done_any();
      step();
    end

    // A group fed one segment at a time: every DATA job carries LAST, and
    // the group is blocked only while nothing is queued. Of two queued
    // segments only the second carries LAST.
    cumack[12] = psn_t'(24'hFF_FFF0);
    grp_ctl[12].doorbell_psn = psn_t'(24'hFF_FFF0);
    open_group(12, 24'hFF_FFF0, 1);
    for (int segment = 0; segment < 8; segment++) begin
      repeat (20) step();
      `CHECK(blocked[12], $sformatf("blocked with nothing queued, segment %0d", segment))
      grp_ctl[12].doorbell_psn = grp_ctl[12].doorbell_psn + psn_t'((segment == 5) ? 2 : 1);
      step();
      `CHECK(!blocked[12], $sformatf("not blocked with segment %0d queued", segment))
      serve_slot(served, 0, 1'b0);
      `CHECK(served == 12 && job.last == (segment != 5), $sformatf(
             "segment %0d LAST %0d", segment, job.last))
      if (segment == 5) begin
        `CHECK(!blocked[12], "not blocked with one more segment queued")
        serve_slot(served, 0, 1'b0);
        `CHECK(served == 12 && job.last, "the second of two queued segments carries LAST")
      end
      dma_done(12);
      step();
    end
    close_group(12);

    // A second DOORBELL four cycles after the first lands in the cycle the
    // first PSN is offered. Its LAST follows the producer PSN of the cycle
    // before the offer, and the next PSN carries LAST as well.
    cumack[13] = psn_t'(24'h00_0100);
    grp_ctl[13].doorbell_psn = psn_t'(24'h00_0100);
    open_group(13, 24'h00_0100, 1);
    repeat (3) step();
    grp_ctl[13].doorbell_psn = psn_t'(24'h00_0101);
    step();
    `CHECK(model_pick(repair) == 13 && !repair, "group 13 is the only eligible group")
    job_ready   = 1'b1;
    wait_cycles = 0;
    while (!job_valid && wait_cycles < TIMEOUT) begin
      step();
      wait_cycles++;
    end
    `CHECK(wait_cycles == 4, $sformatf("first job offered %0d cycles after the DOORBELL",
                                       wait_cycles))
    grp_ctl[13].doorbell_psn = psn_t'(24'h00_0102);
    `CHECK(job_valid && (job.group == 13) && (job.psn == psn_t'(24'h00_0100)) && job.last,
           "PSN 0x100 carries LAST against the producer PSN of its decision")
    m_waiting[13]++;
    dma_jobs.push_back(13);
    m_next[13] = m_next[13] + 1'b1;
    m_data_notice = 1;
    m_data_group = group_t'(13);
    data_jobs++;
    step();
    job_ready = 1'b0;
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 13 && (job.psn == psn_t'(24'h00_0101)) && job.last,
           "PSN 0x101 carries LAST at the new producer PSN")
    close_group(13);
    while (dma_jobs.size() != 0) begin
      dma_done_any();
      step();
    end
  endtask

  // TEST: ROOM
  task automatic test_room();
    int  served;
    int  picks  [GROUPS];
    int  weights[GROUPS];
    int  total;
    int  wait_cycles;
    int  winner;
    int  first;
    real ideal;
    real worst;

    // A group without room is passed over, and wins the first pick once it
    // fits.
    gcfg.park_limit = '0;
    for (int g = 0; g < 3; g++) begin
      grp_ctl[g].doorbell_psn = psn_t'(1000);
      cumack[g] = psn_t'(0);
      open_group(g, 0, 1);
    end
    room[0] = 1'b0;
    step();
    for (int slot = 0; slot < 5; slot++) begin
      serve_slot(served, 0, 1'b0);
      `CHECK(job.group != 0, "a group without room is passed over")
    end
    `CHECK(active[0], "a group without room stays active")
    room[0] = 1'b1;
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(served == 0 && job.group == 0, "a passed-over group wins as soon as it fits")

    // A repair of a group without room waits behind other groups' data, and
    // goes ahead of its own data once the group fits.
    empty_pops_percent = 0;
    m_repairs[1].push_back(seq_t'(2));
    room[1] = 1'b0;
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(job.group != 1 && !job.repair, "a repair without room waits")
    room[1] = 1'b1;
    step();
    serve_slot(served, 0, 1'b0);
    `CHECK(job.group == 1 && job.repair, "the repair goes first once its group fits")
    empty_pops_percent = 12;

    // Room lost between the snapshot and the decision throws the pick away,
    // and the same group wins once it fits again.
    for (int cycle = 0; cycle < 3; cycle++) begin
      winner = model_peek();
      job_ready = 1'b1;
      step();
      job_ready = 1'b0;
      repeat (cycle) step();
      room[winner] = 1'b0;
      repeat (3) step();
      `CHECK(!job_valid && !req_valid, $sformatf("no offer once the winner loses room, cycle %0d",
                                                cycle))
      room[winner] = 1'b1;
      step();
      serve_slot(served, 0, 1'b0);
      `CHECK(job.group == group_t'(winner), "the winner is picked again once it fits")
    end

    // A group passed over for long is credited up to the total of the last
    // pick, so once it fits it leads by about one pick and no more.
    room[2] = 1'b0;
    step();
    for (int slot = 0; slot < 12; slot++) serve_slot(served, 0, 1'b0);
    repeat (2) step();
    check_owed("passed over for room");
    `CHECK(owed == 16'h0004, $sformatf("owed groups %h after a long wait for room, expected group 2",
                                       owed))
    room[2] = 1'b1;
    step();
    count_picks(picks, 6, first);
    repeat (2) step();
    check_owed("after the wait for room");
    $display("after a long wait for room: first pick %0d, %0d %0d %0d of six", first, picks[0],
             picks[1], picks[2]);
    `CHECK(first == 2 && picks[2] <= 4, $sformatf(
           "a group passed over for long takes the first and %0d of six picks", picks[2]))
    for (int g = 0; g < 3; g++) close_group(g);
    while (dma_jobs.size() != 0) begin
      dma_done_any();
      step();
    end

    // Shares over an interval in which room comes and goes.
    weights = '{default: 0};
    weights[4] = 8;
    weights[5] = 4;
    weights[6] = 2;
    weights[7] = 1;
    total = 15;
    for (int g = 4; g < 8; g++) begin
      grp_ctl[g].doorbell_psn = psn_t'(24'h80_0000);
      cumack[g] = psn_t'(0);
      open_group(g, 0, weights[g]);
    end
    // Every group lacks room at one pick in ten, and the interval ends with
    // ten picks at which all of them fit.
    picks = '{default: 0};
    worst = 0.0;
    for (int slot = 1; slot <= 810; slot++) begin
      for (int g = 4; g < 8; g++) room[g] = (slot > 800) || chance(90);
      if (room[7:4] == '0) room[$urandom_range(7, 4)] = 1'b1;
      step();
      serve_slot(served, 0, 1'b0);
      cumack[served] = job.psn;
      dma_done(served);
      picks[job.group]++;
    end
    for (int g = 4; g < 8; g++) begin
      ideal = 810.0 * real'(weights[g]) / real'(total);
      if (real'(picks[g]) - ideal > worst) worst = real'(picks[g]) - ideal;
      if (ideal - real'(picks[g]) > worst) worst = ideal - real'(picks[g]);
    end
    for (int g = 4; g < 8; g++) close_group(g);
    $display("room shares: %0d %0d %0d %0d slots, largest deviation %0.3f slots", picks[4], picks[5],
             picks[6], picks[7], worst);
    `CHECK(worst < 2.0, $sformatf("groups passed over for room keep their shares within %0.3f slots",
                                  worst))
    wait_cycles = 0;
    while (dma_jobs.size() != 0 && wait_cycles < TIMEOUT) begin
      dma_done_any();
      step();
      wait_cycles++;
    end
  endtask

  // Serves picks and counts the groups the DUT offered.
  task automatic count_picks(output int picks[GROUPS], input int slots, output int first);
    int served;
    picks = '{default: 0};
    first = -1;
    for (int slot = 0; slot < slots; slot++) begin
      serve_slot(served, 0, 1'b0);
      picks[job.group]++;
      if (slot == 0) first = int'(job.group);
    end
  endtask

  // The group the next pick goes to, with the model left as it was.
  function automatic int model_peek();
    int credit[GROUPS];
    int picks[GROUPS];
    int total_picks;
    int last_total;
    int winner;
    bit repair;
    credit = m_credit;
    picks = m_picks;
    total_picks = m_total_picks;
    last_total = m_last_total;
    winner = model_pick(repair);
    m_credit = credit;
    m_picks = picks;
    m_total_picks = total_picks;
    m_last_total = last_total;
    return winner;
  endfunction

  // TEST: WITHDRAWN OFFERS
  // One pick whose group is closed, or stopped by a read error, while its pop
  // is out or its job is on offer, with the DMA never ready. The group is
  // then closed and opened until its epoch has stepped wraps times in all,
  // and left open from a new start PSN.
  task automatic withdraw_pick(output int served, input bit stop, input bit in_pop, input int wraps);
    int      g;
    int      steps;
    int      share;
    int      wait_cycles;
    bit      expect_repair;
    tx_job_t offered;
    epoch_t  start_epoch;
    seq_t    restart;
    served = -1;
    while (dma_jobs.size() >= TX_SLOTS) begin
      dma_done_any();
      step();
    end
    if (!model_any_eligible()) return;
    g = model_pick(expect_repair);
    owner = g;
    share = int'(grp_ctl[g].share);
    job_ready = 1'b1;
    step();
    job_ready = 1'b0;
    wait_cycles = 0;
    while (!job_valid && !req_valid && wait_cycles < TIMEOUT) begin
      step();
      wait_cycles++;
    end
    offered = job;
    if (expect_repair) begin
      `CHECK(req_valid && req_group == group_t'(g), $sformatf("repair pop expected for group %0d", g))
      req_waiting = 1'b1;
      step();
      if (!in_pop) begin
        rsp_valid = 1'b1;
        rsp_found = 1'b1;
        rsp_psn   = psn_t'(m_repairs[g].pop_front());
        req_waiting = 1'b0;
        step();
        while (!job_valid && wait_cycles < TIMEOUT) begin
          step();
          wait_cycles++;
        end
        `CHECK(job_valid && job.repair && hold.valid, "REPAIR on offer with its release hold")
        offered = job;
      end
    end else begin
      `CHECK(job_valid && job.group == group_t'(g) && !job.repair, $sformatf(
             "DATA job expected for group %0d", g))
    end
    repeat ($urandom_range(3, 0)) step();

    // EVENT
    start_epoch = epoch[g];
    if (stop) begin
      dma_error(g);
      step();
    end else begin
      close_group(g);
    end
    steps = 1;
    `CHECK(!job_valid && !hold.valid, $sformatf("the offer of group %0d is withdrawn at its %s", g,
                                               stop ? "error" : "close"))
    if (in_pop && expect_repair) begin
      repeat ($urandom_range(3, 0)) step();
    end

    // EPOCH WRAP
    restart = m_next[g] + seq_t'(1000);
    if (wraps > 0) begin
      if (grp_ctl[g].enable) begin
        close_group(g);
        steps++;
      end
      while (steps < wraps) begin
        open_group(g, restart, share);
        close_group(g);
        steps++;
        `CHECK(!job_valid && !req_valid, $sformatf("nothing offered at close %0d", steps))
      end
      cumack[g] = psn_t'(restart);
      grp_ctl[g].doorbell_psn = psn_t'(restart + seq_t'(100));
      open_group(g, restart, share);
      `CHECK(epoch[g] == start_epoch, "the epoch is back where it was at the offer")
    end

    // LATE POP ANSWER
    if (in_pop && expect_repair) begin
      rsp_valid = 1'b1;
      rsp_found = 1'b1;
      rsp_psn   = psn_t'(cumack[g]);
      if (m_repairs[g].size() != 0) begin
        rsp_psn = psn_t'(m_repairs[g].pop_front());
      end
      req_waiting = 1'b0;
      step();
    end
    for (int cycle = 0; cycle < 5; cycle++) begin
      `CHECK(!job_valid && !req_valid, "a withdrawn pick offers nothing")
      step();
    end
    withdrawn++;
    served = g;

    // NEW RUN
    // With the DMA ready again the old job is never handed over.
    if (wraps > 0) begin
      `CHECK(!job_valid, $sformatf("no job of the old run on offer after %0d closes", wraps))
      serve_slot(served, 0, 1'b0);
      `CHECK(served == g && !job.repair && (job.psn == psn_t'(restart)), $sformatf(
             "the job after %0d closes starts the new run", wraps))
    end
  endtask

  task automatic test_withdraw();
    int served;
    bit repair;
    gcfg.park_limit = '0;

    // A DATA offer withdrawn at the close, and DISABLE_DONE set while the DMA
    // was never ready.
    grp_ctl[3].doorbell_psn = psn_t'(500);
    cumack[3] = psn_t'(100);
    open_group(3, 100, 2);
    step();
    withdraw_pick(served, 1'b0, 1'b0, 0);
    `CHECK(served == 3, "group 3 was offered a job")
    step();
    `CHECK(disable_done[3] && !job_valid, "disable done with the withdrawn job never taken")

    // A DATA offer withdrawn at a read error, then the disable.
    grp_ctl[4].doorbell_psn = psn_t'(500);
    cumack[4] = psn_t'(100);
    open_group(4, 100, 2);
    step();
    withdraw_pick(served, 1'b1, 1'b0, 0);
    `CHECK(served == 4 && group_error[4], "group 4 was offered a job and stopped")
    close_group(4);
    step();
    `CHECK(disable_done[4] && !job_valid, "disable done after the stop with the job never taken")

    // REPAIR offers withdrawn at the close and at a read error, and pops
    // answered after either.
    for (int variant = 0; variant < 4; variant++) begin
      grp_ctl[5].doorbell_psn = psn_t'(300);
      cumack[5] = psn_t'(200);
      open_group(5, 200, 1);
      for (int slot = 0; slot < 3; slot++) serve_slot(served, 0, 1'b0);
      m_repairs[5].push_back(seq_t'(201));
      step();
      withdraw_pick(served, variant[0], variant[1], 0);
      `CHECK(served == 5, "group 5 had a repair picked")
      if (grp_ctl[5].enable) close_group(5);
      while (dma_jobs.size() != 0) begin
        dma_done_any();
        step();
      end
      step();
      `CHECK(disable_done[5] && !job_valid, $sformatf("disable done after withdrawn repair %0d",
                                                      variant))
    end

    // Sixteen closes while a DATA job is on offer and while a pop is out.
    grp_ctl[6].doorbell_psn = psn_t'(24'h00_0400);
    cumack[6] = psn_t'(24'h00_0100);
    open_group(6, 24'h00_0100, 3);
    step();
    withdraw_pick(served, 1'b0, 1'b0, 16);
    `CHECK(served == 6, "group 6 was offered a job before sixteen closes")
    m_repairs[6].push_back(m_next[6] - 1'b1);
    step();
    withdraw_pick(served, 1'b0, 1'b1, 16);
    `CHECK(served == 6, "group 6 had a pop out over sixteen closes")
    withdraw_pick(served, 1'b1, 1'b0, 16);
    `CHECK(served == 6, "group 6 was offered a job before a stop and fifteen closes")
    close_group(6);

    // A close in the cycle the DMA is ready still hands the job over, and
    // the DMA reports it done.
    grp_ctl[7].doorbell_psn = psn_t'(50);
    cumack[7] = psn_t'(0);
    open_group(7, 0, 1);
    step();
    `CHECK(model_pick(repair) == 7, "group 7 is the only eligible group")
    job_ready = 1'b1;
    step();
    job_ready = 1'b0;
    while (!job_valid) step();
    job_ready = 1'b1;
    m_waiting[7]++;
    dma_jobs.push_back(7);
    m_next[7] = m_next[7] + 1'b1;
    m_data_notice = 1;
    m_data_group = group_t'(7);
    close_group(7);
    job_ready = 1'b0;
    `CHECK(!job_valid && !disable_done[7], "a job taken in the close cycle is waited for")
    dma_done(7);
    step();
    step();
    `CHECK(disable_done[7], "disable done once the job taken at the close is done")
    while (dma_jobs.size() != 0) begin
      dma_done_any();
      step();
    end
  endtask

  // TEST: RANDOM TRAFFIC
  task automatic random_event();
    int   g;
    seq_t span;
    g = $urandom_range(GROUPS - 1, 0);
    randcase
      20: begin
        if (grp_ctl[g].enable) begin
          grp_ctl[g].doorbell_psn = chance(20) ? psn_t'(m_next[g]) :
              grp_ctl[g].doorbell_psn + psn_t'($urandom_range(40, 0));
        end
      end
      20: begin
        span = m_next[g] - seq_t'(cumack[g]);
        if (grp_ctl[g].enable && span != 0)
          cumack[g] = cumack[g] + psn_t'($urandom_range(32'(span), 0));
      end
      10: begin
        span = m_next[g] - seq_t'(cumack[g]);
        if (grp_ctl[g].enable && !m_error[g] && span != 0 && m_repairs[g].size() < 4) begin
          m_repairs[g].push_back(seq_t'(cumack[g]) + seq_t'($urandom_range(32'(span) - 1, 0)));
        end
      end
      15: if (!done_valid) dma_done_any();
      10: inflight[g] = inflight_t'($urandom_range(16, 0));
      3:
      if (!cycle_group_event) begin
        cycle_group_event = 1'b1;
        if (grp_ctl[g].enable) begin
          close_group(g);
        end else begin
          cumack[g] = psn_t'($urandom);
          grp_ctl[g].doorbell_psn = cumack[g] + psn_t'($urandom_range(900, 0));
          open_group(g, seq_t'(cumack[g]), $urandom_range(15, 0));
        end
      end
      1: begin
        if (grp_ctl[g].enable && !m_error[g] && !cycle_group_event) begin
          cycle_group_event = 1'b1;
          dma_error(g);
        end
      end
      2:  grp_ctl[g].share = 4'($urandom_range(15, 0));
      2:  gcfg.park_limit = 3'($urandom_range(4, 0));
      6:  room[g] = chance(70);
    endcase
  endtask

  // A group opens or closes alone while a pick is in flight, in the snapshot,
  // tournament or decision cycle. The pick is thrown away with nothing offered
  // and no credit charged, and the next pick follows the model.
  task automatic event_in_pick();
    int g;
    int served;
    while (dma_jobs.size() >= TX_SLOTS) begin
      dma_done_any();
      step();
    end
    if (!model_any_eligible()) return;
    g = $urandom_range(GROUPS - 1, 0);
    job_ready = 1'b1;
    step();
    job_ready = 1'b0;
    repeat ($urandom_range(2, 0)) step();
    if (grp_ctl[g].enable) begin
      close_group(g);
    end else begin
      cumack[g] = psn_t'($urandom);
      grp_ctl[g].doorbell_psn = cumack[g] + psn_t'($urandom_range(900, 1));
      open_group(g, seq_t'(cumack[g]), $urandom_range(15, 0));
    end
    repeat (3) step();
    `CHECK(!job_valid && !req_valid,
           $sformatf("a pick in flight when group %0d opens or closes offers nothing", g))
    serve_slot(served, 0, 1'b0);
    events_in_pick++;
  endtask

  task automatic test_random();
    int served;
    int slots;
    gcfg.park_limit = 3'd2;
    for (int iteration = 0; iteration < 4000; iteration++) begin
      if (chance(5)) event_in_pick();
      if (chance(4)) withdraw_pick(served, chance(30), chance(40), 0);
      repeat ($urandom_range(
          3, 0
      )) begin
        repeat ($urandom_range(3, 1)) random_event();
        step();
      end
      slots = $urandom_range(4, 1);
      for (int slot = 0; slot < slots && dma_jobs.size() < TX_SLOTS; slot++) begin
        serve_slot(served, chance(15) ? $urandom_range(4, 1) : 0,
                   (slot < slots - 1) && (dma_jobs.size() + 1 < TX_SLOTS));
        if (served < 0) break;
      end
      job_ready = 1'b0;
      repeat (2) step();
      check_owed("random traffic");

      // Reset in mid-traffic, then a doorbell, an open and a ready in the
      // first cycle after reset.
      if (iteration % 1000 == 700) begin
        job_ready = 1'b1;
        grp_ctl[3].doorbell_psn = psn_t'(40);
        cumack[3] = psn_t'(0);
        m_repairs[3].delete();
        repeat ($urandom_range(4, 1)) @(posedge clk);
        do_reset();
        cumack = '0;
        grp_ctl[3].doorbell_psn = psn_t'(40);
        grp_ctl[3].start_psn = '0;
        grp_ctl[3].share = 4'd2;
        grp_open[3] = 1'b1;
        job_ready = 1'b1;
        step();
        grp_ctl[3].enable = 1'b1;
        `CHECK(!job_valid && !req_valid, "nothing offered before the group is enabled")
        serve_slot(served, 0, 1'b0);
        `CHECK(served == 3 && job.psn == 0, "the first job after reset")
      end
    end
  endtask

  // MAIN
  // The test is chosen by +TEST=shares, directed, room, withdraw or random.
  initial begin
    string test_name;
    int    test_index;
    int    seed;
    test_name = "";
    void'($value$plusargs("TEST=%s", test_name));
    case (test_name)
      "shares":   test_index = 0;
      "directed": test_index = 1;
      "random":   test_index = 2;
      "room":     test_index = 3;
      "withdraw": test_index = 4;
      default: begin
        $error("unknown test '%s', run with +TEST=shares, directed, room, withdraw or random",
               test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase
    seed = SEED;
    if ($value$plusargs("SEED=%d", seed)) $display("seed %0d from the command line", seed);
    void'($urandom(seed + test_index));
    passed = 0;
    failed = 0;
    data_jobs = 0;
    repair_jobs = 0;
    empty_pops = 0;
    events_in_pick = 0;
    withdrawn = 0;
    empty_pops_percent = 12;
    rst_n = 1'b0;
    gcfg = '0;
    grp_ctl = '0;
    grp_open = '0;
    grp_close = '0;
    job_ready = 1'b0;
    inflight = '0;
    room = '1;
    done_valid = 1'b0;
    done_group = '0;
    error_valid = 1'b0;
    error_group = '0;
    rsp_valid = 1'b0;
    rsp_found = 1'b0;
    rsp_psn = '0;
    pending = '0;
    cumack = '0;
    owner = 0;
    req_waiting = 1'b0;
    model_reset();
    repeat (3) step();
    rst_n = 1'b1;
    step();
    `CHECK(disable_done == '1 && group_error == '0, "status after reset")

    case (test_index)
      0:       test_shares();
      1:       test_directed();
      3:       test_room();
      4:       test_withdraw();
      default: test_random();
    endcase
    repeat (5) step();

    $display("%0d DATA jobs, %0d REPAIR jobs, %0d empty pops, %0d group events in a pick, %0d withdrawn",
             data_jobs, repair_jobs, empty_pops, events_in_pick, withdrawn);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
