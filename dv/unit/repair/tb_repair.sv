// Unit test of the repair engine against a transaction model of the source.
module tb_repair #(
    parameter int unsigned SEED = 1
);
  import sal_pkg::*;

  localparam int TICK_CYCLES = 16;
  localparam int QUIET_CYCLES = 60;
  localparam int FAR = 32;  // margin kept from the moving next PSN
  localparam int ERRORS_SHOWN = 50;
  localparam int ERRORS_FATAL = 500;  // the run stops at this many failed checks
  localparam int RELEASE_QUEUE = 4;
  localparam int WATCHDOG_CYCLES = 200_000;  // over twice the longest passing run

  typedef bit [PSN_W-1:0] seq_t;

  typedef struct {
    bit      ack;
    int      group;
    seq_t    psn;
    bit      partial;
    bitmap_t bitmap;
    bit      stale;  // marked by the frame receiver
  } rx_item_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic tick_us;
  gcfg_t gcfg;
  grp_ctl_t [GROUPS-1:0] grp_ctl;
  logic [GROUPS-1:0] grp_open;
  logic [GROUPS-1:0] grp_close;
  logic error_valid;
  group_t error_group;
  logic init_done;
  logic rx_valid;
  ctl_evt_t rx_ctl;
  logic rx_ready;
  psn_t [GROUPS-1:0] next;
  logic [GROUPS-1:0] blocked;
  logic data_valid;
  group_t data_group;
  logic tx_data_valid;
  group_t tx_data_group;
  logic tx_data_last;
  logic [GROUPS-1:0] last_ok;
  logic req_valid;
  group_t req_group;
  logic rsp_valid;
  logic rsp_found;
  psn_t rsp_psn;
  logic [GROUPS-1:0] pending;
  psn_t [GROUPS-1:0] cumack;
  psn_hold_t hold;
  psn_hold_t [TX_SLOTS-1:0] busy;
  psn_t [GROUPS-1:0] released;
  logic tx_valid;
  tx_ctl_t tx_ctl;
  logic tx_ready;
  logic release_valid;
  group_psn_t release_record;
  logic release_ready;
  logic [STATS-1:0] stat;
  logic [IRQ_CAUSES-1:0] irq;

  // MODEL STATE
  seq_t m_cumack[GROUPS];
  bit m_pending[GROUPS][seq_t];
  int m_held_epoch[GROUPS][seq_t];  // epoch a PSN was put up for repair
  seq_t m_cumack_seen[GROUPS][$];  // advances the DUT must show, in order
  int m_stat[STATS];
  int m_irq_error;
  int m_epoch;
  int m_ticks;
  int m_epoch_ticks;
  int m_quiet_epochs;  // the holdoff epoch stops two epochs after the last lookup
  int m_contrib[string][64];  // CONFIRM bits owed, by group, base and flag
  int m_emitted[string][64];
  bit m_required[string];
  // tail timers
  int m_tail_elapsed[GROUPS];
  int m_tail_scale[GROUPS];
  int m_tail_expired[GROUPS];
  int m_sync_sent[GROUPS];
  int m_sync_merged[GROUPS];
  bit m_sync_waiting[GROUPS];
  bit m_sync_expired_edge[GROUPS];
  bit m_partial[GROUPS];
  int m_spacing[GROUPS];  // ticks left in which no LAST may be sent
  bit m_last_data[GROUPS];  // the group's last DATA carried LAST
  int sync_ticks[GROUPS][$];  // tick count at every SYNC sent
  int last_ticks[GROUPS][$];  // tick count at every DATA sent with LAST

  // OBSERVED
  int seen_stat[STATS];
  int seen_irq[IRQ_CAUSES];
  psn_t cumack_prev[GROUPS];
  psn_t released_prev[GROUPS];
  psn_t next_prev[GROUPS];
  int released_moves;
  seq_t last_record[GROUPS];
  bit record_seen[GROUPS];

  // STIMULUS STATE
  rx_item_t rx_queue[$];
  int pop_queue[$];
  bit pop_waiting;
  bit pop_expect_found;
  seq_t pop_expect_psn;
  int pop_group;
  int hold_cycles;  // -1 when no hold, else cycles left on offer
  int busy_cycles[TX_SLOTS];
  int tx_ready_percent;
  int release_ready_percent;
  // The host DMA's release queue of four, whose ready follows its own count
  bit release_queue_on;
  int release_queued;
  int release_pop_percent;
  bit release_pop;
  int release_full_pops;
  int release_refills;
  int release_pairs;
  int release_empty_takes;
  int rx_gap_percent;
  int cycle;
  bit tx_valid_prev;
  bit tx_ready_prev;
  tx_ctl_t tx_ctl_prev;
  bit release_valid_prev;
  bit release_ready_prev;
  group_psn_t release_record_prev;
  bit open_pulse[GROUPS];
  bit open_pulse_seen[GROUPS];
  bit rx_accepted;
  int hold_delay;
  bit close_pulse[GROUPS];
  int error_pulse_group;  // -1 when no AXI error stop is asked
  bit event_sampled[GROUPS];  // opened, closed or stopped at the last edge
  int syncs_withdrawn[GROUPS];
  int syncs_withdrawn_total;
  int records_withdrawn;
  bit data_pulse;
  int data_pulse_group;
  bit frame_pulse;
  int frame_pulse_group;
  bit frame_pulse_last;
  int unsigned passed;
  int unsigned failed;
  int unsigned pops_found;
  int unsigned pops_empty;
  int unsigned confirms_seen;
  int unsigned syncs_seen;
  int unsigned records_seen;
  tx_ctl_t ctl_frames[$];
  bit last_pop_found;
  seq_t last_pop_psn;
  seq_t last_sync_psn;
  int busy_min;
  int busy_max;
  int next_cycle[GROUPS];
  bit busy_stale[TX_SLOTS];
  bit open_pulse_sampled[GROUPS];
  seq_t producer[GROUPS];
  int tick_owed;
  int nack_hold;
  psn_t next_sampled[GROUPS];
  psn_t sync_next[GROUPS];
  bit old_run[GROUPS];  // events taken now are closed out before they issue

  sal_repair u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tick_us                 (tick_us),
      .regs_repair_gcfg        (gcfg),
      .regs_repair_grp_ctl     (grp_ctl),
      .regs_repair_grp_open    (grp_open),
      .regs_repair_grp_close   (grp_close),
      .dma_repair_error_valid  (error_valid),
      .dma_repair_error_group  (error_group),
      .repair_init_done        (init_done),
      .rx_repair_ctl_valid     (rx_valid),
      .rx_repair_ctl           (rx_ctl),
      .repair_rx_ctl_ready     (rx_ready),
      .sched_repair_next       (next),
      .sched_repair_blocked    (blocked),
      .sched_repair_data_valid (data_valid),
      .sched_repair_data_group (data_group),
      .tx_repair_data_valid    (tx_data_valid),
      .tx_repair_data_group    (tx_data_group),
      .tx_repair_data_last     (tx_data_last),
      .repair_tx_last_ok       (last_ok),
      .sched_repair_req_valid  (req_valid),
      .sched_repair_req_group  (req_group),
      .repair_sched_rsp_valid  (rsp_valid),
      .repair_sched_rsp_found  (rsp_found),
      .repair_sched_rsp_psn    (rsp_psn),
      .repair_sched_pending    (pending),
      .repair_sched_cumack     (cumack),
      .sched_repair_hold       (hold),
      .dma_repair_busy         (busy),
      .repair_regs_released    (released),
      .repair_tx_ctl_valid     (tx_valid),
      .repair_tx_ctl           (tx_ctl),
      .tx_repair_ctl_ready     (tx_ready),
      .repair_dma_release_valid(release_valid),
      .repair_dma_release      (release_record),
      .dma_repair_release_ready(release_ready),
      .repair_regs_stat        (stat),
      .repair_regs_irq         (irq)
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
    if (failed <= ERRORS_SHOWN) begin
      $error("%s at %0t", what, $time);
    end else if (failed == ERRORS_SHOWN + 1) begin
      $display("further failed checks are counted but not shown");
    end
    if (failed >= ERRORS_FATAL) begin
      $display("ERROR stopped after %0d failed checks (%0d passed)", failed, passed);
      $fatal(1, "TEST FAILED");
    end
  endfunction

  // WATCHDOG
  // The limit counts clock cycles, so a run that hangs fails here instead of
  // at the wall-clock limit. +WATCHDOG=<cycles> sets another limit.
  initial begin
    int limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = WATCHDOG_CYCLES;
    repeat (limit) @(posedge clk);
    $display("ERROR watchdog: the test did not end within %0d cycles (%0d passed, %0d failed)",
             limit, passed, failed);
    $fatal(1, "TEST FAILED");
  end

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // PSN ARITHMETIC
  function automatic bit earlier(input seq_t a, input seq_t b);
    seq_t diff;
    diff = b - a;
    return diff != 0 && diff < seq_t'(24'h80_0000);
  endfunction

  function automatic seq_t floor64(input seq_t psn);
    return psn & ~seq_t'(63);
  endfunction

  function automatic string key(input int g, input seq_t base, input bit flag);
    return $sformatf("%0d/%06h/%0d", g, base, flag);
  endfunction

  function automatic int block_of(input seq_t psn, input seq_t start);
    seq_t offset;
    offset = psn - start;
    return int'(offset[PSN_W-1:6]);
  endfunction

  function automatic int holdoff();
    return (gcfg.holdoff_us == 0) ? 1 : int'(gcfg.holdoff_us);
  endfunction

  function automatic bit model_held(input int g, input seq_t psn);
    return m_held_epoch[g].exists(psn) && (m_epoch - m_held_epoch[g][psn] <= 1);
  endfunction

  // MODEL: ACK
  function automatic void model_ack(input int g, input seq_t value, input bit partial);
    seq_t offset;
    seq_t span;
    seq_t passed_base;
    bit   pending_copy[seq_t];
    offset = value - m_cumack[g];
    span   = seq_t'(next[g]) - m_cumack[g];
    // Any ACK in [c, n] carries the PARTIAL flag.
    if (offset <= span) m_partial[g] = partial;
    if (offset != 0 && offset <= span) begin
      passed_base  = floor64(value);
      pending_copy = m_pending[g];
      foreach (pending_copy[psn]) begin
        if (earlier(floor64(psn), passed_base)) m_pending[g].delete(psn);
      end
      m_cumack[g] = value;
      m_cumack_seen[g].push_back(value);
    end else if (earlier(seq_t'(next[g]), value)) begin
      m_stat[ST_ACK_ERROR]++;
      m_irq_error++;
    end else begin
      m_stat[ST_ACK_OLD]++;
    end
  endfunction

  // MODEL: NACK
  function automatic void model_nack(input int g, input seq_t base, input bitmap_t bitmap);
    bitmap_t released_bits;
    bitmap_t live_bits;
    bitmap_t beyond_bits;
    bitmap_t held_bits;
    seq_t    psn;
    if (base[5:0] != 0) begin
      m_stat[ST_UNALIGNED]++;
      return;
    end
    released_bits = '0;
    live_bits = '0;
    beyond_bits = '0;
    for (int i = 0; i < 64; i++) begin
      if (!bitmap[i]) continue;
      psn = base + seq_t'(i);
      if (earlier(psn, m_cumack[g])) released_bits[i] = 1'b1;
      else if (!earlier(psn, seq_t'(next[g]))) beyond_bits[i] = 1'b1;
      else live_bits[i] = 1'b1;
    end
    if (released_bits != 0) begin
      m_stat[ST_RELEASED_ERROR]++;
      m_irq_error++;
      owe_confirm(g, base, 1'b1, released_bits);
    end
    if (beyond_bits != 0) m_stat[ST_BEYOND_NEXT_ERROR]++;
    if (live_bits != 0) begin
      m_quiet_epochs = 0;
      owe_confirm(g, base, 1'b0, live_bits);
      held_bits = '0;
      for (int i = 0; i < 64; i++) begin
        if (!live_bits[i]) continue;
        psn = base + seq_t'(i);
        if (model_held(g, psn)) begin
          held_bits[i] = 1'b1;
        end else begin
          m_held_epoch[g][psn] = m_epoch;
          m_pending[g][psn] = 1'b1;
        end
      end
      if (held_bits != 0) m_stat[ST_REPAIR_HELD]++;
    end
  endfunction

  function automatic void owe_confirm(input int g, input seq_t base, input bit flag,
                                      input bitmap_t bits);
    string name;
    name = key(g, base, flag);
    m_required[name] = 1'b1;
    if (!m_contrib.exists(name)) begin
      for (int i = 0; i < 64; i++) begin
        m_contrib[name][i] = 0;
        m_emitted[name][i] = 0;
      end
    end
    for (int i = 0; i < 64; i++) begin
      if (bits[i]) m_contrib[name][i]++;
    end
  endfunction

  // MODEL: POP
  // The oldest pending block in window order gives its lowest PSN at or
  // after the cumulative ACK. Bits behind it in that block are dropped.
  function automatic void model_pop(input int g, output bit found, output seq_t psn);
    int   best_block;
    seq_t start;
    bit   pending_copy[seq_t];
    start = floor64(m_cumack[g]);
    found = 1'b0;
    psn = '0;
    best_block = 99;
    pending_copy = m_pending[g];
    foreach (pending_copy[candidate]) begin
      if (block_of(candidate, start) < best_block) best_block = block_of(candidate, start);
    end
    if (best_block == 99) return;
    foreach (pending_copy[candidate]) begin
      if (block_of(candidate, start) != best_block) continue;
      if (earlier(candidate, m_cumack[g])) begin
        m_pending[g].delete(candidate);
      end else if (!found || earlier(candidate, psn)) begin
        found = 1'b1;
        psn   = candidate;
      end
    end
    if (found) m_pending[g].delete(psn);
  endfunction

  // Open and close both start a new PSN space, so the holdoff forgets the
  // group as well.
  function automatic void model_close(input int g);
    m_pending[g].delete();
    m_held_epoch[g].delete();
    foreach (m_required[name]) begin
      if (name.atoi() == g) m_required[name] = 1'b0;
    end
  endfunction

  // MODEL: TAIL TIMERS
  // A timer counts the ticks that pass while it runs: while no DATA can be
  // sent and either c differs from n or PARTIAL is set. It fires after the
  // interval times a power of two, up to 8 while c differs from n and up to
  // 256 while only PARTIAL keeps it running, and starts again from zero.
  // Unless the last DATA carried LAST, a due timer waits until no LAST DATA
  // or SYNC was sent within the last ACK_INTERVAL.
  function automatic void model_tail_step();
    int interval;
    int limit;
    bit running;
    bit acked;
    bit partial;
    bit spaced;
    bit framed;
    interval = (gcfg.tail_interval_us == 0) ? 1 : int'(gcfg.tail_interval_us);
    for (int g = 0; g < GROUPS; g++) begin
      acked   = cumack[g] == next[g];
      // The flag is taken when the engine applies the ACK, a few cycles after
      // it is accepted. Its value is compared with the model at rest.
      partial = u_dut.partial_q[g];
      running = grp_ctl[g].enable && blocked[g] && (!acked || partial);
      spaced  = m_spacing[g] == 0;
      framed  = frame_pulse && frame_pulse_group == g;
      limit   = acked ? 8 : 3;
      if (open_pulse[g] || close_pulse[g] || (data_pulse && data_pulse_group == g) || framed) begin
        m_tail_elapsed[g] = 0;
        m_tail_scale[g]   = 0;
      end else if (!running) begin
        m_tail_elapsed[g] = 0;
        if (acked && !partial) m_tail_scale[g] = 0;
      end else if (tick_us) begin
        m_tail_elapsed[g]++;
        if (m_tail_elapsed[g] >= (interval << m_tail_scale[g])) begin
          if (spaced || m_last_data[g]) begin
            m_tail_expired[g]++;
            m_sync_expired_edge[g] = 1'b1;
            m_tail_elapsed[g] = 0;
            if (m_tail_scale[g] < limit) m_tail_scale[g]++;
          end else begin
            m_tail_elapsed[g] = (interval << m_tail_scale[g]) - 1;
          end
        end
      end

      // LAST and SYNC spacing
      if (open_pulse[g] || close_pulse[g]) begin
        m_spacing[g]   = 0;
        m_last_data[g] = 1'b0;
        m_partial[g]   = 1'b0;
      end else if (framed) begin
        m_last_data[g] = tx_data_last;
        if (tx_data_last) begin
          m_spacing[g] = int'(gcfg.ack_interval_us) + 1;
          last_ticks[g].push_back(m_ticks);
        end else if (tick_us && m_spacing[g] > 0) begin
          m_spacing[g]--;
        end
      end else if (tick_us && m_spacing[g] > 0) begin
        m_spacing[g]--;
      end
    end
  endfunction

  // RESET
  task automatic model_reset();
    for (int g = 0; g < GROUPS; g++) begin
      m_cumack[g] = '0;
      m_pending[g].delete();
      m_held_epoch[g].delete();
      m_cumack_seen[g].delete();
      m_tail_elapsed[g] = 0;
      m_tail_scale[g] = 0;
      m_tail_expired[g] = 0;
      m_sync_sent[g] = 0;
      m_sync_merged[g] = 0;
      m_sync_waiting[g] = 1'b0;
      m_sync_expired_edge[g] = 1'b0;
      m_partial[g] = 1'b0;
      m_spacing[g] = 0;
      m_last_data[g] = 1'b0;
      sync_ticks[g].delete();
      last_ticks[g].delete();
      cumack_prev[g] = '0;
      released_prev[g] = '0;
      record_seen[g] = 1'b0;
      open_pulse[g] = 1'b0;
      close_pulse[g] = 1'b0;
      event_sampled[g] = 1'b0;
      old_run[g] = 1'b0;
      syncs_withdrawn[g] = 0;
    end
    syncs_withdrawn_total = 0;
    error_pulse_group = -1;
    for (int index = 0; index < STATS; index++) begin
      m_stat[index] = 0;
      seen_stat[index] = 0;
    end
    for (int index = 0; index < IRQ_CAUSES; index++) seen_irq[index] = 0;
    syncs_seen = 0;
    m_irq_error = 0;
    m_epoch = 0;
    m_ticks = 0;
    m_epoch_ticks = 0;
    m_quiet_epochs = 2;
    m_contrib.delete();
    m_emitted.delete();
    m_required.delete();
    tick_owed = 0;
    nack_hold = 0;
    released_moves = 0;
    rx_queue.delete();
    pop_queue.delete();
    pop_waiting = 1'b0;
    hold_cycles = -1;
    hold_delay  = 0;
    rx_accepted = 1'b0;
    for (int slot = 0; slot < TX_SLOTS; slot++) busy_cycles[slot] = 0;
    tx_valid_prev = 1'b0;
    release_valid_prev = 1'b0;
  endtask

  // ONE CYCLE
  // The cycle process drives the inputs shortly after a falling edge, once
  // the test routine, which runs at the falling edge, has made its changes.
  // The model takes the rising edge that follows, and outputs are read at the
  // next falling edge.
  event cycle_done;

  initial begin
    @(negedge clk);
    forever begin
      #2;
      drive();
      #1;
      count_pulses();
      commit();
      @(negedge clk);
      cycle++;
      monitor();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  function automatic void monitor();
    if (!rst_n) return;

    // Completed handshakes of the rising edge just passed.
    if (tx_valid_prev && tx_ready_prev) take_ctl(tx_ctl_prev);
    if (release_valid_prev && release_ready_prev) take_record(release_record_prev);
    // A CONFIRM, SYNC or release record leaves its output without being
    // taken only at an event of its group.
    if (release_valid_prev && !release_ready_prev) begin
      if (!release_valid && event_sampled[release_record_prev.group]) begin
        records_withdrawn++;
      end else begin
        `CHECK(release_valid && release_record == release_record_prev,
               "release record held until taken")
      end
    end
    if (tx_valid_prev && !tx_ready_prev && !tx_valid) begin
      `CHECK(event_sampled[tx_ctl_prev.group],
             $sformatf("control frame of group %0d withdrawn with no event", tx_ctl_prev.group))
      if (tx_ctl_prev.opcode == OP_SYNC) begin
        syncs_withdrawn[tx_ctl_prev.group]++;
        syncs_withdrawn_total++;
      end
    end
    if (tx_valid && (!tx_valid_prev || tx_ready_prev) && tx_ctl.opcode == OP_SYNC) begin
      sync_next[tx_ctl.group] = next_sampled[tx_ctl.group];
      m_spacing[tx_ctl.group] = int'(gcfg.ack_interval_us) + 1;
      sync_ticks[tx_ctl.group].push_back(m_ticks);
    end
    for (int g = 0; g < GROUPS; g++) begin
      `CHECK(
          last_ok[g] == (m_spacing[g] == 0), $sformatf(
          "LAST allowed %0d for group %0d with %0d us of spacing left", last_ok[g], g, m_spacing[g]
          ))
    end
    if (rx_queue.size() == 0 && !rx_valid && !u_dut.valid_s1_q && !u_dut.valid_s2_q) begin
      for (int g = 0; g < GROUPS; g++) begin
        `CHECK(u_dut.partial_q[g] == m_partial[g], $sformatf(
               "PARTIAL %0d of group %0d expected %0d", u_dut.partial_q[g], g, m_partial[g]))
      end
    end

    // A probe that expires while the last one still waits for the output
    // is merged into it.
    for (int g = 0; g < GROUPS; g++) begin
      if (tx_valid && (!tx_valid_prev || tx_ready_prev) && tx_ctl.opcode == OP_SYNC
          && tx_ctl.group == group_t'(g)) begin
        m_sync_waiting[g] = m_sync_expired_edge[g];
      end else begin
        if (m_sync_expired_edge[g] && m_sync_waiting[g]) m_sync_merged[g]++;
        m_sync_waiting[g] = m_sync_waiting[g] || m_sync_expired_edge[g];
      end
      m_sync_expired_edge[g] = 1'b0;
    end

    // A NACK is past its holdoff lookup a few cycles after it leaves the
    // event register, which shows as ready again.
    if (nack_hold > 0) begin
      if (nack_hold > 4) begin
        if (rx_ready) nack_hold = 4;
      end else begin
        nack_hold--;
      end
    end


    // Pop answers.
    if (rsp_valid) begin
      `CHECK(pop_waiting, "an answer only to a pop")
      `CHECK(rsp_found == pop_expect_found, $sformatf("pop of group %0d found %0d expected %0d",
                                                      pop_group, rsp_found, pop_expect_found))
      if (pop_expect_found) begin
        `CHECK(rsp_psn == psn_t'(pop_expect_psn), $sformatf(
                                                      "pop of group %0d gave %06h expected %06h",
                                                      pop_group, rsp_psn, pop_expect_psn))
      end
      if (rsp_found) begin
        pops_found++;
        hold_delay = 2;
        hold.psn   = rsp_psn;
      end else begin
        pops_empty++;
      end
      pop_waiting = 1'b0;
      last_pop_found = rsp_found;
      last_pop_psn = seq_t'(rsp_psn);
    end

    // Cumulative ACK changes follow the model's advances in order.
    for (int g = 0; g < GROUPS; g++) begin
      if (cumack[g] != cumack_prev[g]) begin
        if (m_cumack_seen[g].size() == 0) begin
          `CHECK(1'b0, $sformatf("unexpected cumulative ACK %06h of group %0d", cumack[g], g))
        end else begin
          `CHECK(cumack[g] == psn_t'(m_cumack_seen[g].pop_front()), $sformatf(
                 "cumulative ACK %06h of group %0d", cumack[g], g))
        end
      end
      cumack_prev[g] = cumack[g];
    end

    // The released PSN never passes the cumulative ACK or a repair in flight.
    for (int g = 0; g < GROUPS; g++) begin
      `CHECK(!earlier(seq_t'(cumack[g]), seq_t'(released[g])), $sformatf(
             "released %06h of group %0d ahead of the ACK", released[g], g))
      if (released[g] != released_prev[g] && !open_pulse_seen[g]) released_moves++;
      released_prev[g]   = released[g];
      open_pulse_seen[g] = 1'b0;
    end
    if (hold.valid) begin
      `CHECK(!earlier(seq_t'(hold.psn), seq_t'(released[hold.group])),
                 "released passed an offered repair")
    end
    // A fetch that outlives a reopen of its group belongs to the old epoch.
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (!busy[slot].valid) busy_stale[slot] = 1'b0;
      else if (open_pulse_sampled[busy[slot].group]) busy_stale[slot] = 1'b1;
      if (busy[slot].valid && !busy_stale[slot]) begin
        `CHECK(!earlier(seq_t'(busy[slot].psn), seq_t'(released[busy[slot].group])),
                   "released passed a repair being fetched")
      end
    end
  endfunction

  function automatic void take_ctl(input tx_ctl_t frame);
    string name;
    int g;
    g = int'(frame.group);
    ctl_frames.push_back(frame);
    if (frame.opcode == OP_SYNC) begin
      syncs_seen++;
      last_sync_psn = seq_t'(frame.psn);
      `CHECK(frame.psn == sync_next[g], $sformatf("SYNC of group %0d carries next %06h", g,
                                                  frame.psn))
      m_sync_sent[g]++;
      `CHECK(frame.bitmap == '0 && frame.flags == '0, "SYNC carries no bitmap or flags")
      return;
    end
    confirms_seen++;
    `CHECK(frame.opcode == OP_CONFIRM, "control frame opcode")
    `CHECK(frame.psn[5:0] == 0, "CONFIRM base aligned")
    `CHECK(frame.flags.last == 1'b0 && frame.flags.reserved == '0, "CONFIRM flags")
    name = key(g, seq_t'(frame.psn), frame.flags.released);
    if (!m_contrib.exists(name)) begin
      `CHECK(1'b0, $sformatf("CONFIRM %s answers no NACK", name))
      return;
    end
    for (int i = 0; i < 64; i++) begin
      if (!frame.bitmap[i]) continue;
      m_emitted[name][i]++;
      `CHECK(m_emitted[name][i] <= m_contrib[name][i], $sformatf(
             "CONFIRM %s bit %0d sent more often than asked", name, i))
    end
  endfunction

  function automatic void take_record(input group_psn_t record);
    int g;
    g = int'(record.group);
    records_seen++;
    `CHECK(!earlier(seq_t'(released[g]), seq_t'(record.psn)), "release record ahead of released")
    if (record_seen[g]) begin
      `CHECK(earlier(last_record[g], seq_t'(record.psn)), "release records move forward")
    end
    record_seen[g] = 1'b1;
    last_record[g] = seq_t'(record.psn);
  endfunction

  // Pulses can depend on the inputs of their cycle, so they are read once
  // the inputs are driven.
  function automatic void count_pulses();
    if (!rst_n) return;
    for (int index = 0; index < STATS; index++) begin
      if (stat[index]) seen_stat[index]++;
    end
    for (int index = 0; index < IRQ_CAUSES; index++) begin
      if (irq[index]) seen_irq[index]++;
    end
  endfunction

  // Test routines set the pulse requests; they are driven for one cycle.
  function automatic void drive();
    // One-cycle pulses.
    grp_open  = '0;
    grp_close = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (open_pulse[g]) begin
        grp_open[g] = 1'b1;
        open_pulse_seen[g] = 1'b1;
      end
      if (close_pulse[g]) grp_close[g] = 1'b1;
    end
    error_valid = error_pulse_group >= 0;
    error_group = group_t'((error_pulse_group >= 0) ? error_pulse_group : 0);
    data_valid = data_pulse;
    data_group = group_t'(data_pulse_group);
    // The frame transmitter sets LAST only while the engine allows it.
    tx_data_valid = frame_pulse;
    tx_data_group = group_t'(frame_pulse_group);
    tx_data_last = frame_pulse && frame_pulse_last && last_ok[frame_pulse_group];
    req_valid = 1'b0;

    // Time base. A tick waits while a NACK may sit between its acceptance
    // and its holdoff lookup, so that the model sees the same epoch, and no
    // new NACK is offered while a tick is overdue.
    if ((cycle % TICK_CYCLES) == 0) tick_owed++;
    tick_us = (tick_owed > 0) && (nack_hold == 0) && !(rx_valid && rx_ctl.opcode == OP_NACK);
    if (tick_us) tick_owed--;

    // Receive events.
    if (rx_accepted) rx_valid = 1'b0;
    if (!rx_valid && rx_queue.size() != 0 && !chance(
            rx_gap_percent
        ) && (rx_queue[0].ack || (tick_owed == 0 && !tick_us))) begin
      rx_valid = 1'b1;
      rx_ctl = '0;
      rx_ctl.opcode = rx_queue[0].ack ? OP_ACK : OP_NACK;
      rx_ctl.group = group_t'(rx_queue[0].group);
      rx_ctl.psn = psn_t'(rx_queue[0].psn);
      rx_ctl.flags.partial = rx_queue[0].ack && rx_queue[0].partial;
      rx_ctl.bitmap = rx_queue[0].bitmap;
      rx_ctl.stale = rx_queue[0].stale;
      rx_ctl.child = child_t'($urandom);
      rx_ctl.src_ip = ip_t'($urandom);
      void'(rx_queue.pop_front());
    end

    // Repair pops, one outstanding.
    if (!pop_waiting && pop_queue.size() != 0 && hold_cycles < 0 && hold_delay == 0) begin
      req_valid = 1'b1;
      req_group = group_t'(pop_queue.pop_front());
    end

    // A found repair is offered for a while, then fetched in a buffer slot.
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (busy_cycles[slot] > 0) begin
        busy_cycles[slot]--;
        if (busy_cycles[slot] == 0) busy[slot].valid = 1'b0;
      end
    end
    if (hold_delay == 1) begin
      hold_delay  = 0;
      hold.valid  = 1'b1;
      hold.group  = group_t'(pop_group);
      hold_cycles = $urandom_range(6, 0);
    end else if (hold_delay > 1) begin
      hold_delay--;
    end else if (hold_cycles == 0) begin
      for (int slot = 0; slot < TX_SLOTS; slot++) begin
        if (!busy[slot].valid && busy_cycles[slot] == 0 && hold_cycles == 0) begin
          busy[slot] = hold;
          busy_cycles[slot] = $urandom_range(busy_max, busy_min);
          hold.valid = 1'b0;
          hold_cycles = -1;
        end
      end
    end else if (hold_cycles > 0) begin
      hold_cycles--;
    end

    tx_ready = chance(tx_ready_percent);
    if (release_queue_on) begin
      release_pop = release_queued != 0 && chance(release_pop_percent);
      release_ready = release_queued < RELEASE_QUEUE;
    end else begin
      release_ready = chance(release_ready_percent);
    end
  endfunction

  // Model updates for the rising edge that follows.
  function automatic void commit();
    rx_accepted = rx_valid && rx_ready;
    if (!rst_n) return;
    if (rx_accepted) begin
      if (rx_ctl.opcode == OP_NACK) nack_hold = 5;
      if (!grp_ctl[rx_ctl.group].enable || rx_ctl.stale || old_run[rx_ctl.group]) begin
      end else if (rx_ctl.opcode == OP_ACK) begin
        model_ack(int'(rx_ctl.group), seq_t'(rx_ctl.psn), rx_ctl.flags.partial);
      end else begin
        model_nack(int'(rx_ctl.group), seq_t'(rx_ctl.psn), rx_ctl.bitmap);
      end
    end
    if (req_valid) begin
      pop_waiting = 1'b1;
      pop_group   = int'(req_group);
      model_pop(pop_group, pop_expect_found, pop_expect_psn);
      if (!grp_ctl[pop_group].enable) pop_expect_found = 1'b0;
    end
    model_tail_step();
    for (int g = 0; g < GROUPS; g++) begin
      if (open_pulse[g]) begin
        record_seen[g] = 1'b0;
        m_cumack[g] = seq_t'(grp_ctl[g].start_psn);
        if (cumack[g] != grp_ctl[g].start_psn) m_cumack_seen[g].push_back(m_cumack[g]);
        m_pending[g].delete();
        model_close(g);
      end
      if (close_pulse[g]) model_close(g);
      open_pulse[g]  = 1'b0;
      close_pulse[g] = 1'b0;
    end
    data_pulse  = 1'b0;
    frame_pulse = 1'b0;
    if (tick_us) begin
      m_ticks++;
      if (m_quiet_epochs != 2) begin
        m_epoch_ticks++;
        if (m_epoch_ticks >= holdoff()) begin
          m_epoch_ticks = 0;
          m_epoch++;
          m_quiet_epochs++;
        end
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      next_sampled[g] = next[g];
      open_pulse_sampled[g] = grp_open[g];
      event_sampled[g] = grp_open[g] || grp_close[g] || (error_valid && (error_group == group_t'(g)));
    end
    error_pulse_group = -1;
    tx_valid_prev = tx_valid;
    tx_ready_prev = tx_ready;
    tx_ctl_prev = tx_ctl;
    if (release_queue_on) begin
      if (release_valid && release_ready) begin
        if (release_queued == 0) release_empty_takes++;
        if (release_valid_prev && release_ready_prev) release_pairs++;
        if (release_queued == RELEASE_QUEUE - 1 && !release_ready_prev) begin
          release_refills++;
        end
      end
      if (release_pop && release_queued == RELEASE_QUEUE) release_full_pops++;
      release_queued += int'(release_valid && release_ready) - int'(release_pop);
    end
    release_valid_prev = release_valid;
    release_ready_prev = release_ready;
    release_record_prev = release_record;
  endfunction

  // SCHEDULER SIDE
  // Group enable pulses follow the register block: the pulse comes in the
  // last cycle of the old enable value.
  task automatic open_group(input int g, input seq_t start);
    grp_ctl[g].start_psn = psn_t'(start);
    next[g] = psn_t'(start);
    open_pulse[g] = 1'b1;
    step();
    grp_ctl[g].enable = 1'b1;
  endtask

  task automatic close_group(input int g);
    close_pulse[g] = 1'b1;
    step();
    grp_ctl[g].enable = 1'b0;
  endtask

  // An AXI error stops the group, which stays enabled. Its CONFIRMs are no
  // longer owed.
  task automatic stop_group(input int g);
    error_pulse_group = g;
    foreach (m_required[name]) begin
      if (name.atoi() == g) m_required[name] = 1'b0;
    end
    step();
  endtask

  // DATA goes out for a group: next moves and the tail timer restarts.
  task automatic send_data(input int g, input int count);
    repeat (count) begin
      next[g] = next[g] + 1'b1;
      data_pulse = 1'b1;
      data_pulse_group = g;
      step();
    end
  endtask

  // The frame transmitter takes a DATA of the group, asking for LAST.
  task automatic send_frame(input int g, input bit want_last);
    frame_pulse = 1'b1;
    frame_pulse_group = g;
    frame_pulse_last = want_last;
    step();
  endtask

  task automatic send_ack(input int g, input seq_t value, input bit partial = 1'b0);
    rx_item_t item;
    item.ack = 1'b1;
    item.group = g;
    item.psn = value;
    item.partial = partial;
    item.bitmap = '0;
    item.stale = 1'b0;
    rx_queue.push_back(item);
  endtask

  task automatic send_nack(input int g, input seq_t base, input bitmap_t bitmap);
    rx_item_t item;
    item.ack = 1'b0;
    item.group = g;
    item.psn = base;
    item.partial = 1'b0;
    item.bitmap = bitmap;
    item.stale = 1'b0;
    rx_queue.push_back(item);
  endtask

  // An ACK or NACK that waited in the frame receiver while its group was
  // disabled
  task automatic send_stale(input bit ack, input int g, input seq_t psn, input bitmap_t bitmap);
    rx_item_t item;
    item.ack = ack;
    item.group = g;
    item.psn = psn;
    item.partial = 1'b0;
    item.bitmap = bitmap;
    item.stale = 1'b1;
    rx_queue.push_back(item);
  endtask

  // Runs until every event is taken, every answer is back and the outputs
  // have drained, with both sinks ready.
  task automatic drain();
    int saved_tx;
    int saved_release;
    saved_tx = tx_ready_percent;
    saved_release = release_ready_percent;
    tx_ready_percent = 100;
    release_ready_percent = 100;
    while (rx_queue.size() != 0 || rx_valid || pop_queue.size() != 0 || pop_waiting) step();
    run(QUIET_CYCLES);
    tx_ready_percent = saved_tx;
    release_ready_percent = saved_release;
  endtask

  // At rest the outputs must agree with the model exactly.
  task automatic check_rest(input string where);
    seq_t floor_psn;
    bit   model_pending;
    // Tail timers stop so that no probe is on its way, and fetches end so
    // that the released PSN settles.
    blocked = '0;
    while (hold.valid || busy[0].valid || busy[1].valid || busy[2].valid || busy[3].valid) step();
    drain();
    for (int g = 0; g < GROUPS; g++) begin
      `CHECK(m_cumack_seen[g].size() == 0, $sformatf("%s: ACK of group %0d not applied", where, g))
      if (grp_ctl[g].enable) begin
        `CHECK(cumack[g] == psn_t'(m_cumack[g]), $sformatf("%s: cumulative ACK of group %0d",
                                                           where, g))
      end
      model_pending = m_pending[g].size() != 0;
      `CHECK(pending[g] == model_pending, $sformatf(
             "%s: repair pending %0d of group %0d expected %0d", where, pending[g], g, model_pending
             ))
      floor_psn = seq_t'(cumack[g]);
      if (hold.valid && int'(hold.group) == g && earlier(seq_t'(hold.psn), floor_psn))
        floor_psn = hold.psn;
      for (int slot = 0; slot < TX_SLOTS; slot++) begin
        if (busy[slot].valid && int'(busy[slot].group) == g && earlier(
                seq_t'(busy[slot].psn), floor_psn
            )) begin
          floor_psn = busy[slot].psn;
        end
      end
      `CHECK(released[g] == psn_t'(floor_psn), $sformatf(
             "%s: released %06h of group %0d expected %06h", where, released[g], g, floor_psn))
      if (record_seen[g]) begin
        `CHECK(last_record[g] == seq_t'(released[g]),
               $sformatf("%s: last release record of group %0d", where, g))
      end
      `CHECK(m_sync_sent[g] == m_tail_expired[g] - m_sync_merged[g] - syncs_withdrawn[g], $sformatf(
             "%s: %0d SYNC sent for group %0d, %0d expiries, %0d withdrawn",
             where,
             m_sync_sent[g],
             g,
             m_tail_expired[g],
             syncs_withdrawn[g]
             ))
    end
    `CHECK(!tx_valid && !release_valid, $sformatf("%s: outputs drained", where))
    foreach (m_contrib[name]) begin
      if (!m_required[name]) continue;
      for (int i = 0; i < 64; i++) begin
        if (m_contrib[name][i] > 0) begin
          `CHECK(m_emitted[name][i] > 0, $sformatf("%s: CONFIRM %s bit %0d never sent", where,
                                                   name, i))
        end
      end
    end
    m_contrib.delete();
    m_emitted.delete();
    m_required.delete();
    foreach (m_stat[index]) begin
      if (index == int'(ST_TAIL_PROBE)) continue;
      `CHECK(seen_stat[index] == m_stat[index], $sformatf(
             "%s: statistic %0d counted %0d expected %0d",
             where,
             index,
             seen_stat[index],
             m_stat[index]
             ))
    end
    `CHECK(seen_stat[ST_TAIL_PROBE] == syncs_seen + syncs_withdrawn_total,
           $sformatf("%s: TAIL_PROBE counted %0d, %0d SYNC sent, %0d withdrawn", where,
                     seen_stat[ST_TAIL_PROBE], syncs_seen, syncs_withdrawn_total))
    `CHECK(seen_irq[IRQ_ERROR] == m_irq_error, $sformatf("%s: error interrupts %0d expected %0d",
                                                         where, seen_irq[IRQ_ERROR], m_irq_error))
    `CHECK(seen_irq[IRQ_COMPLETION] == released_moves,
           $sformatf("%s: completion interrupts %0d, released advanced %0d times", where,
                     seen_irq[IRQ_COMPLETION], released_moves))
  endtask


  // DIRECTED CASES
  function automatic int count_frames(input int g, input seq_t base, input bit flag,
                                      output bitmap_t union_bits);
    int count;
    count = 0;
    union_bits = '0;
    foreach (ctl_frames[index]) begin
      if (ctl_frames[index].opcode == OP_CONFIRM && ctl_frames[index].group == group_t'(g)
          && ctl_frames[index].psn == psn_t'(base) && ctl_frames[index].flags.released == flag) begin
        count++;
        union_bits |= ctl_frames[index].bitmap;
      end
    end
    return count;
  endfunction

  function automatic bitmap_t bit_range(input int low, input int high);
    bitmap_t bits;
    bits = '0;
    for (int i = low; i <= high; i++) bits[i] = 1'b1;
    return bits;
  endfunction

  task automatic expect_pop(input int g, input bit found, input seq_t psn, input string what);
    pop_queue.push_back(g);
    while (pop_queue.size() != 0 || pop_waiting) step();
    `CHECK(last_pop_found == found && (!found || last_pop_psn == psn),
           $sformatf("%s: pop of group %0d gave %0d/%06h", what, g, last_pop_found, last_pop_psn))
  endtask

  task automatic test_directed();
    bitmap_t bits;
    int      frames;
    seq_t    base;
    int      held_before;

    // First cycle after init: an ACK waits through init and a pop is asked
    // in the first cycle that init is done.
    busy_min = 4;
    busy_max = 40;
    open_group(0, 100);
    next[0] = psn_t'(300);
    send_ack(0, 110);
    step();
    `CHECK(rx_valid && !rx_ready && !init_done, "an event waits while init runs")
    while (!init_done) step();
    `CHECK(rx_valid && rx_ready, "the event is taken in the first cycle after init")
    pop_queue.push_back(0);
    drain();
    `CHECK(cumack[0] == 110 && last_pop_found == 1'b0, "first ACK and pop after init")
    check_rest("after init");

    // ACK rules.
    send_ack(0, 150);
    send_ack(0, 150);
    send_ack(0, 140);
    send_ack(0, 301);
    send_ack(0, 24'h80_0000);
    send_ack(0, 300);
    drain();
    `CHECK(cumack[0] == 300, "ACKs in (cumack, next] advance")
    `CHECK(seen_stat[ST_ACK_OLD] == 2 && seen_stat[ST_ACK_ERROR] == 2,
           "old and beyond ACKs counted")
    `CHECK(seen_irq[IRQ_ERROR] == 2, "an ACK beyond next raises the error interrupt")
    check_rest("ACK rules");

    // A NACK over released and live PSNs of one block gives two CONFIRMs
    // that never merge, even while both wait in the queue.
    send_data(0, 100);
    send_ack(0, 330);
    drain();
    ctl_frames.delete();
    tx_ready_percent = 0;
    send_nack(0, 320, bit_range(0, 20) | bit_range(63, 63));
    send_nack(0, 384, bit_range(10, 20));
    send_nack(0, 321, bit_range(0, 3));
    send_nack(0, 320, bit_range(5, 12));
    run(30);
    tx_ready_percent = 100;
    drain();
    frames = count_frames(0, 320, 1'b1, bits);
    `CHECK(frames == 2 && bits == bit_range(0, 9),
               "RELEASED CONFIRMs for PSNs 320 to 329, the first on offer and never merged")
    frames = count_frames(0, 320, 1'b0, bits);
    `CHECK(frames == 1 && bits == (bit_range(10, 20) | bit_range(63, 63)),
               "one live CONFIRM for PSNs 330 to 340 and 383, merged with the repeat")
    frames = count_frames(0, 384, 1'b0, bits);
    `CHECK(frames == 1 && bits == bit_range(10, 15), "PSNs at or beyond next are not confirmed")
    `CHECK(seen_stat[ST_UNALIGNED] == 1, "an unaligned base is counted")
    `CHECK(seen_stat[ST_BEYOND_NEXT_ERROR] == 1, "bits beyond next counted once per NACK")
    `CHECK(seen_stat[ST_RELEASED_ERROR] == 2, "released bits counted per NACK")
    `CHECK(seen_stat[ST_REPAIR_HELD] == 1, "the repeated NACK found its PSNs held")
    check_rest("classification");
    `CHECK(tx_ready_percent == 100, "sink ready again")

    // Pop order and holdoff.
    expect_pop(0, 1'b1, 330, "lowest pending PSN first");
    expect_pop(0, 1'b1, 331, "then the next");
    send_nack(0, 320, bit_range(10, 11));
    drain();
    `CHECK(seen_stat[ST_REPAIR_HELD] == 2, "a repaired PSN is held off")
    for (int psn = 332; psn <= 340; psn++) expect_pop(0, 1'b1, seq_t'(psn), "block 320 in order");
    expect_pop(0, 1'b1, 383, "block 320 last PSN");
    expect_pop(0, 1'b1, 394, "then block 384");
    run(2 * int'(gcfg.holdoff_us) * TICK_CYCLES + 2 * TICK_CYCLES);
    send_nack(0, 320, bit_range(10, 11));
    drain();
    `CHECK(seen_stat[ST_REPAIR_HELD] == 2, "after two holdoff times the PSNs are fresh")
    expect_pop(0, 1'b1, 330, "a fresh PSN is pending again");
    check_rest("holdoff");

    // Window order across PSN wrap from an unaligned cumulative ACK, and
    // pending bits dropped as the window passes.
    base = 24'hFF_FF80;
    open_group(1, base + 16);
    next[1] = psn_t'(base + seq_t'(300));
    step();
    send_nack(1, base + 64, bit_range(1, 2));
    send_nack(1, base + 128, bit_range(3, 3));
    send_nack(1, base, bit_range(16, 20));
    send_nack(1, base + 192, bit_range(0, 0));
    send_nack(1, base + 256, bit_range(5, 5));
    drain();
    send_ack(1, base + 21);
    drain();
    expect_pop(1, 1'b0, 0, "bits behind the cumulative ACK are dropped");
    expect_pop(1, 1'b1, base + 65, "the next block in window order");
    send_ack(1, base + 200);
    drain();
    expect_pop(1, 1'b0, 0, "a PSN behind the ACK in its block is dropped");
    expect_pop(1, 1'b1, base + 256 + 5, "passed blocks lose their repairs");
    expect_pop(1, 1'b0, 0, "nothing left");
    `CHECK(!pending[1], "no repair pending")
    check_rest("window order");

    // A full CONFIRM queue stalls NACKs rather than losing a CONFIRM.
    ctl_frames.delete();
    send_data(0, 400);
    drain();
    tx_ready_percent = 0;
    for (int block = 0; block < 7; block++) begin
      send_nack(0, seq_t'(384 + 64 * block), bit_range(block, block + 2));
    end
    run(80);
    `CHECK(rx_queue.size() != 0 || rx_valid, "NACKs wait while the CONFIRM queue is full")
    tx_ready_percent = 100;
    drain();
    frames = 0;
    foreach (ctl_frames[index]) if (ctl_frames[index].opcode == OP_CONFIRM) frames++;
    `CHECK(frames == 7, $sformatf("every NACK confirmed after the stall, %0d CONFIRM", frames))
    check_rest("full queue");

    // A block that the window passed with repairs still pending, and a block
    // of a closed group, leave stale RAM words that a later NACK overwrites.
    send_nack(0, 448, bit_range(40, 41));
    drain();
    send_ack(0, 512);
    drain();
    send_data(0, 200);
    send_ack(0, 960);
    drain();
    send_nack(0, 960, bit_range(1, 1));
    drain();
    expect_pop(0, 1'b1, 961, "only the new bit of the reused slot");
    expect_pop(0, 1'b0, 0, "no stale bit in the reused slot");
    open_group(3, 2000);
    next[3] = psn_t'(2100);
    step();
    send_nack(3, 2048, bit_range(10, 12));
    drain();
    close_group(3);
    run(4);
    open_group(3, 2000);
    next[3] = psn_t'(2100);
    step();
    send_nack(3, 2048, bit_range(30, 30));
    drain();
    expect_pop(3, 1'b1, 2048 + 30, "a reopened group starts with no repairs");
    expect_pop(3, 1'b0, 0, "nothing left of the closed group");
    close_group(3);
    check_rest("stale words");

    // A group closed and reopened within the holdoff repairs a PSN that its
    // old epoch still held, and holds the new repair off as usual.
    gcfg.holdoff_us = 8'd40;
    held_before = seen_stat[ST_REPAIR_HELD];
    open_group(6, 3000);
    next[6] = psn_t'(3100);
    step();
    send_nack(6, 3008, bit_range(5, 6));
    drain();
    expect_pop(6, 1'b1, 3013, "repair in the old epoch");
    close_group(6);
    run(4);
    open_group(6, 3000);
    next[6] = psn_t'(3100);
    step();
    send_nack(6, 3008, bit_range(5, 5));
    drain();
    `CHECK(seen_stat[ST_REPAIR_HELD] == held_before,
           "the old epoch's holdoff held a PSN of the reopened group")
    expect_pop(6, 1'b1, 3013, "a reopened group repairs a PSN its old epoch held");
    expect_pop(6, 1'b0, 0, "nothing of the old epoch left");
    send_nack(6, 3008, bit_range(5, 5));
    drain();
    `CHECK(seen_stat[ST_REPAIR_HELD] == held_before + 1, "the new repair is held off")
    expect_pop(6, 1'b0, 0, "a held PSN is not pending");
    check_rest("reopen within the holdoff");
    close_group(6);
    gcfg.holdoff_us = 8'd8;

    // An ACK past a REPAIR that comes in as the scheduler pops it, at every
    // offset up to the pop's answer. In the pop's own cycle the ACK is taken
    // first and the pop finds nothing. Otherwise the released PSN stops at the
    // repair until its fetch ends, then moves to the cumulative ACK.
    busy_min = 40;
    busy_max = 40;
    open_group(7, 4000);
    next[7] = psn_t'(4100);
    step();
    for (int offset = 0; offset < 8; offset++) begin
      base = seq_t'(4000 + 8 * offset);
      send_nack(7, floor64(base + seq_t'(1)), bit_range(int'(base[5:0]) + 1, int'(base[5:0]) + 1));
      drain();
      pop_queue.push_back(7);
      run(offset);
      send_ack(7, base + seq_t'(4));
      while (rx_queue.size() != 0 || rx_valid || pop_waiting) step();
      run(16);
      if (last_pop_found) begin
        `CHECK(released[7] == psn_t'(base + seq_t'(1)),
               $sformatf("released %06h, expected the repair %06h in flight", released[7],
                         base + seq_t'(1)))
      end else begin
        `CHECK(offset == 0, $sformatf("the ACK went ahead of a pop at offset %0d", offset))
      end
      while (busy[0].valid || busy[1].valid || busy[2].valid || busy[3].valid || hold.valid) step();
      drain();
      `CHECK(released[7] == psn_t'(base + seq_t'(4)),
             "released reaches the ACK once the fetch ends")
    end
    check_rest("ACK beside a pop");
    close_group(7);
    busy_min = 4;
    busy_max = 40;

    // Release waits for a repair in flight and records coalesce.
    busy_min = 300;
    busy_max = 300;
    open_group(2, 1000);
    next[2] = psn_t'(1100);
    step();
    send_nack(2, 1024, bit_range(6, 6));
    drain();
    expect_pop(2, 1'b1, 1030, "repair of 1030");
    release_ready_percent = 0;
    send_ack(2, 1010);
    send_ack(2, 1020);
    send_ack(2, 1090);
    while (rx_queue.size() != 0 || rx_valid) step();
    run(40);
    `CHECK(released[2] == 1030, "released stops at the repair being fetched")
    `CHECK(release_valid && release_record.psn != 1030, "release record waits")
    while (busy[0].valid || busy[1].valid || busy[2].valid || busy[3].valid || hold.valid) step();
    run(20);
    `CHECK(released[2] == 1090, "released reaches the cumulative ACK once the fetch ends")
    records_seen = 0;
    release_ready_percent = 100;
    run(10);
    `CHECK(records_seen == 2 && last_record[2] == 1090,
           "one waiting record, then one record with the newest released PSN")
    check_rest("release");
    busy_min = 4;
    busy_max = 40;

    // Tail timer doubles to eight times and restarts on DATA.
    gcfg.tail_interval_us = 12'd10;
    open_group(4, 5000);
    send_data(4, 10);
    blocked[4] = 1'b1;
    run((10 + 20 + 40 + 80 + 80) * TICK_CYCLES + 3 * TICK_CYCLES);
    `CHECK(m_sync_sent[4] == 5, $sformatf("five SYNC in 230 us, %0d sent", m_sync_sent[4]))
    `CHECK(last_sync_psn == 5010, "SYNC carries the next PSN")
    blocked[4] = 1'b0;
    send_data(4, 1);
    blocked[4] = 1'b1;
    run(12 * TICK_CYCLES);
    `CHECK(m_sync_sent[4] == 6, "DATA restarts the timer at one interval")
    send_ack(4, 5011);
    drain();
    run(100 * TICK_CYCLES);
    `CHECK(m_sync_sent[4] == 6, "no probe once fully acknowledged")
    check_rest("tail");

    // A waiting SYNC takes turns with queued CONFIRMs.
    gcfg.tail_interval_us = 12'd2;
    open_group(5, 7000);
    send_data(5, 20);
    ctl_frames.delete();
    tx_ready_percent = 0;
    for (int block = 0; block < 4; block++) begin
      send_nack(0, seq_t'(64 * block), bit_range(3, 4));
    end
    blocked[5] = 1'b1;
    run(6 * TICK_CYCLES);
    tx_ready_percent = 100;
    drain();
    blocked[5] = 1'b0;
    frames = -1;
    foreach (ctl_frames[index]) begin
      if (frames < 0 && ctl_frames[index].opcode == OP_SYNC) frames = index;
    end
    `CHECK(frames == 1, $sformatf("the SYNC leaves second, after the CONFIRM on offer, not %0d",
                                  frames))
    check_rest("turns");
    close_group(5);

    // Close discards repairs and queued CONFIRMs of the group.
    tx_ready_percent = 0;
    send_nack(2, 1088, bit_range(0, 5));
    send_nack(2, 1088, bit_range(6, 7));
    send_nack(0, 384, bit_range(1, 2));
    while (rx_queue.size() != 0 || rx_valid) step();
    run(20);
    `CHECK(pending[2], "group 2 has repairs")
    close_group(2);
    run(2);
    `CHECK(!pending[2], "close drops the group's repairs")
    tx_ready_percent = 100;
    drain();
    check_rest("close");

    test_old_run();
    test_release_queue();
    test_partial();
    test_spacing();
    test_withdraw();
  endtask

  // An event of a closed run never acts. A NACK that waits for CONFIRM room
  // while its group is closed and opened again at the same START_PSN, and an
  // ACK and a NACK marked stale, are taken with no effect. The new run's
  // events behind them act as usual.
  task automatic test_old_run();
    seq_t base;
    int   blocks;
    open_group(9, 6000);
    next[9] = psn_t'(6200);
    step();
    base = floor64(m_cumack[0]);
    if (earlier(seq_t'(next[0]), base + seq_t'(448))) begin
      send_data(0, int'(seq_t'(base + seq_t'(448) - seq_t'(next[0]))));
    end
    drain();
    ctl_frames.delete();
    tx_ready_percent = 0;
    blocks = 0;
    while (u_dut.confirm_free >= 3'd2 && blocks < 6) begin
      blocks++;
      send_nack(0, base + seq_t'(64 * blocks), bit_range(0, 0));
      while (rx_queue.size() != 0 || rx_valid) step();
      run(20);
    end
    `CHECK(u_dut.confirm_free < 3'd2, "NACKs of group 0 fill the CONFIRM queue")
    old_run[9] = 1'b1;
    send_nack(9, 6016, bit_range(2, 5));
    while (rx_queue.size() != 0 || rx_valid) step();
    old_run[9] = 1'b0;
    run(4);
    `CHECK(u_dut.valid_s1_q && u_dut.evt_s1_q.group == group_t'(9),
           "the NACK of group 9 waits for CONFIRM room")
    close_group(9);
    run(3);
    open_group(9, 6000);
    next[9] = psn_t'(6200);
    run(10);
    `CHECK(!u_dut.valid_s1_q, "the closed run's NACK still waits for CONFIRM room")
    tx_ready_percent = 100;
    drain();
    `CHECK(!pending[9] && frames_of(9, OP_CONFIRM) == 0,
           $sformatf("the old run's NACK left pending %0d and %0d CONFIRM", pending[9],
                     frames_of(9, OP_CONFIRM)))
    expect_pop(9, 1'b0, 0, "no repair of the old run");
    check_rest("NACK across a reopen");

    send_stale(1'b1, 9, 6100, '0);
    send_stale(1'b0, 9, 6016, bit_range(2, 5));
    send_ack(9, 6050);
    drain();
    `CHECK(cumack[9] == psn_t'(6050) && !pending[9],
           $sformatf("stale ACK and NACK acted, cumulative ACK %06h", cumack[9]))
    check_rest("stale events");
    close_group(9);
  endtask

  function automatic int frames_of(input int g, input opcode_e opcode);
    int count;
    count = 0;
    foreach (ctl_frames[index]) begin
      if (ctl_frames[index].group == group_t'(g) && ctl_frames[index].opcode == opcode) count++;
    end
    return count;
  endfunction

  task automatic wait_offer(input int g, input opcode_e opcode, input string what);
    int cycles;
    cycles = 0;
    while (!(tx_valid && tx_ctl.group == group_t'(g) && tx_ctl.opcode == opcode) && cycles < 2000)
    begin
      step();
      cycles++;
    end
    `CHECK(tx_valid && tx_ctl.group == group_t'(g) && tx_ctl.opcode == opcode, what)
  endtask

  // WITHDRAWAL AT CLOSE AND STOP
  // Nothing of a closed or stopped group's run leaves: not the CONFIRM or
  // SYNC on offer, not a queued CONFIRM, and not a release record that the
  // DMA has not taken, even when the group is opened again at once.
  task automatic test_withdraw();
    // A RELEASED CONFIRM on offer while the sink stalls, and a live one
    // queued behind it, across a close and a reopen at the same START_PSN.
    open_group(14, 2048);
    next[14] = psn_t'(2048 + 40);
    send_ack(14, 2048 + 20);
    drain();
    ctl_frames.delete();
    tx_ready_percent = 0;
    send_nack(14, 2048, bit_range(5, 5));
    send_nack(14, 2048, bit_range(30, 30));
    while (rx_queue.size() != 0 || rx_valid) step();
    run(20);
    `CHECK(tx_valid && tx_ctl.group == 14 && tx_ctl.flags.released,
           "the RELEASED CONFIRM of group 14 is on offer")
    close_group(14);
    `CHECK(!tx_valid, "close withdraws the CONFIRM on offer")
    run(3);
    open_group(14, 2048);
    next[14] = psn_t'(2048 + 40);
    tx_ready_percent = 100;
    drain();
    `CHECK(frames_of(14, OP_CONFIRM) == 0,
           $sformatf("%0d CONFIRM of the old run sent in the new run", frames_of(14, OP_CONFIRM)))
    check_rest("close and reopen");

    // An AXI error stop withdraws the CONFIRM on offer and the queued ones of
    // its group. Another group's CONFIRM behind them still leaves.
    open_group(15, 3072);
    next[15] = psn_t'(3072 + 100);
    step();
    ctl_frames.delete();
    tx_ready_percent = 0;
    send_nack(15, 3072, bit_range(7, 7));
    send_nack(15, 3136, bit_range(2, 3));
    send_nack(14, 2048, bit_range(12, 12));
    while (rx_queue.size() != 0 || rx_valid) step();
    run(20);
    `CHECK(tx_valid && tx_ctl.group == 15, "a CONFIRM of group 15 is on offer")
    stop_group(15);
    `CHECK(!tx_valid, "the stop withdraws the CONFIRM on offer")
    send_nack(15, 3072, bit_range(9, 9));
    tx_ready_percent = 100;
    drain();
    `CHECK(frames_of(15, OP_CONFIRM) == 0, $sformatf("%0d CONFIRM of the stopped group 15 sent",
                                                     frames_of(15, OP_CONFIRM)))
    `CHECK(frames_of(14, OP_CONFIRM) == 1, "the CONFIRM of group 14 leaves")
    close_group(15);
    drain();
    check_rest("stop");

    // A SYNC on offer at the close, with the group reopened from another
    // START_PSN, and a SYNC of a stopped group.
    gcfg.tail_interval_us = 12'd2;
    gcfg.ack_interval_us  = 12'd0;
    open_group(15, 24'hFF_FF20);
    send_data(15, 15);
    ctl_frames.delete();
    tx_ready_percent = 0;
    blocked[15] = 1'b1;
    wait_offer(15, OP_SYNC, "a SYNC of group 15 is on offer");
    close_group(15);
    `CHECK(!tx_valid, "close withdraws the SYNC on offer")
    blocked[15] = 1'b0;
    open_group(15, 24'hFE_3941);
    tx_ready_percent = 100;
    run(10 * TICK_CYCLES);
    `CHECK(frames_of(15, OP_SYNC) == 0, "no SYNC of the old run in the new run")
    send_data(15, 3);
    tx_ready_percent = 0;
    blocked[15] = 1'b1;
    wait_offer(15, OP_SYNC, "a SYNC of group 15 is on offer again");
    stop_group(15);
    `CHECK(!tx_valid, "the stop withdraws the SYNC on offer")
    // The scheduler no longer reports a stopped group as blocked, so its
    // timer stops. A request that expires at the stop is not sent.
    blocked[15] = 1'b0;
    tx_ready_percent = 100;
    run(40 * TICK_CYCLES);
    `CHECK(frames_of(15, OP_SYNC) == 0, "a stopped group sends no SYNC")
    close_group(15);
    send_ack(14, 2048 + 40);
    drain();
    check_rest("withdraw");

    // A release record that the DMA has not taken is withdrawn at the close,
    // and the reopened group writes its own records only.
    release_ready_percent = 0;
    next[14] = psn_t'(2048 + 60);
    send_ack(14, 2048 + 50);
    while (rx_queue.size() != 0 || rx_valid) step();
    open_group(13, 6000);
    next[13] = psn_t'(6100);
    send_ack(13, 6010);
    while (rx_queue.size() != 0 || rx_valid) step();
    run(20);
    `CHECK(release_valid && release_record.group == 14, "the record of group 14 waits")
    records_withdrawn = 0;
    records_seen = 0;
    close_group(14);
    `CHECK(!release_valid, "close withdraws the waiting record")
    `CHECK(records_withdrawn == 1, "one record withdrawn")
    run(4);
    open_group(14, 2048);
    release_ready_percent = 100;
    run(20);
    `CHECK(records_seen == 1 && last_record[13] == 6010 && !record_seen[14],
           "only the record of group 13 is written")
    check_rest("record withdraw");
    close_group(13);
    close_group(14);
  endtask

  // RELEASE QUEUE
  // Six groups move their released PSN while the host DMA's queue of four
  // holds its write responses. Four records are taken from empty and the
  // others wait. The queue then pops at full, and each pop lets the waiting
  // record in the cycle after it. At the end it drains every cycle, and the
  // records of the waiting groups follow back to back.
  task automatic test_release_queue();
    int   groups[6] = '{8, 9, 10, 11, 12, 13};
    seq_t starts[6];
    foreach (groups[index]) begin
      starts[index] = seq_t'(3000 + 64 * index);
      open_group(groups[index], starts[index]);
      send_data(groups[index], 40);
    end
    drain();
    release_queued = 0;
    release_pop_percent = 0;
    release_full_pops = 0;
    release_refills = 0;
    release_pairs = 0;
    release_empty_takes = 0;
    release_queue_on = 1'b1;
    records_seen = 0;
    foreach (groups[index]) send_ack(groups[index], starts[index] + 5);
    while (rx_queue.size() != 0 || rx_valid) step();
    run(40);
    `CHECK(records_seen == RELEASE_QUEUE && release_queued == RELEASE_QUEUE && release_valid,
           $sformatf("release queue: %0d records taken, %0d queued, the next waits %0d",
                     records_seen, release_queued, release_valid))
    `CHECK(release_empty_takes == 1, $sformatf(
           "release queue: %0d records taken at empty", release_empty_takes))

    release_pop_percent = 15;
    for (int round = 1; round <= 30; round++) begin
      foreach (groups[index]) send_ack(groups[index], starts[index] + seq_t'(5 + round));
      run(12);
    end
    release_pop_percent = 100;
    run(40);
    `CHECK(release_full_pops >= 10 && release_refills >= 10, $sformatf(
           "release queue: %0d pops at full, %0d records taken in the cycle after",
           release_full_pops, release_refills))
    `CHECK(release_pairs >= 2, $sformatf("release queue: %0d records back to back", release_pairs))
    $display("release queue: %0d records, %0d pops at full, %0d refills, %0d back to back",
             records_seen, release_full_pops, release_refills, release_pairs);
    release_queue_on = 1'b0;
    check_rest("release queue");
    foreach (groups[index]) close_group(groups[index]);
    drain();
  endtask

  // Tick gaps between the SYNC probes of a group
  function automatic void sync_gaps(input int g, output int gaps[$]);
    gaps.delete();
    for (int index = 1; index < sync_ticks[g].size(); index++) begin
      gaps.push_back(sync_ticks[g][index] - sync_ticks[g][index-1]);
    end
  endfunction

  // PARTIAL: the flag comes from every ACK in [c, n], keeps the timer
  // running once c equals n, and backs the probes off to 256 intervals.
  task automatic test_partial();
    int gaps[$];
    gcfg.tail_interval_us = 12'd2;
    gcfg.ack_interval_us  = 12'd0;
    open_group(6, 6000);
    send_data(6, 5);
    blocked[6] = 1'b1;
    send_ack(6, 6005, 1'b1);
    while (rx_queue.size() != 0 || rx_valid) step();
    run(8);
    `CHECK(u_dut.partial_q[6] && cumack[6] == 6005,
           "the ACK that completes the group carries PARTIAL")
    sync_ticks[6].delete();
    run((2 + 4 + 8 + 16 + 32 + 64 + 128 + 256 + 512 * 3) * TICK_CYCLES + 4 * TICK_CYCLES);
    sync_gaps(6, gaps);
    `CHECK(gaps.size() >= 10, $sformatf("PARTIAL alone keeps probing: %0d SYNC",
                                        sync_ticks[6].size()))
    for (int index = 1; index < gaps.size(); index++) begin
      `CHECK(gaps[index] == 2 * gaps[index-1] || (gaps[index] == 512 && gaps[index-1] == 512),
             $sformatf("probe gap %0d us after %0d us", gaps[index], gaps[index-1]))
    end
    if (gaps.size() != 0) begin
      `CHECK(gaps[gaps.size()-1] == 512,
             $sformatf("probes back off to 256 intervals, last gap %0d us", gaps[gaps.size()-1]))
    end

    // An ACK equal to c clears the flag and stops the probes.
    send_ack(6, 6005, 1'b0);
    while (rx_queue.size() != 0 || rx_valid) step();
    run(8);
    `CHECK(!u_dut.partial_q[6], "an ACK equal to the cumulative ACK clears PARTIAL")
    sync_ticks[6].delete();
    run(600 * TICK_CYCLES);
    `CHECK(sync_ticks[6].size() == 0, $sformatf("%0d SYNC once PARTIAL is clear",
                                                sync_ticks[6].size()))

    // No probe while DATA can be sent, then probes at one interval.
    blocked[6] = 1'b0;
    send_data(6, 3);
    send_ack(6, 6005, 1'b1);
    while (rx_queue.size() != 0 || rx_valid) step();
    run(100 * TICK_CYCLES);
    `CHECK(sync_ticks[6].size() == 0, $sformatf("%0d SYNC while DATA can be sent",
                                                sync_ticks[6].size()))
    blocked[6] = 1'b1;
    run(3 * TICK_CYCLES);
    `CHECK(sync_ticks[6].size() == 1, $sformatf("%0d SYNC one interval after the window blocks",
                                                sync_ticks[6].size()))
    send_ack(6, 6008, 1'b0);
    drain();
    blocked[6] = 1'b0;
    check_rest("partial");
    close_group(6);
  endtask

  // LAST AND PROBE SPACING
  task automatic test_spacing();
    int events[$];
    int lasts;
    gcfg.tail_interval_us = 12'd50;
    gcfg.ack_interval_us  = 12'd256;

    // One segment every 60 us, each acknowledged 10 us later: LAST DATA at
    // most once per ACK_INTERVAL, and no probe.
    open_group(7, 8000);
    for (int segment = 0; segment < 25; segment++) begin
      blocked[7] = 1'b0;
      send_data(7, 1);
      blocked[7] = 1'b1;
      run(3);
      send_frame(7, 1'b1);
      run(10 * TICK_CYCLES);
      send_ack(7, seq_t'(next[7]));
      run(50 * TICK_CYCLES - 4);
    end
    drain();
    events = last_ticks[7];
    for (int index = 0; index < sync_ticks[7].size(); index++)
      events.push_back(sync_ticks[7][index]);
    events.sort();
    lasts = last_ticks[7].size();
    `CHECK(sync_ticks[7].size() == 0, $sformatf("%0d SYNC for a group that is acknowledged",
                                                sync_ticks[7].size()))
    `CHECK(lasts >= 5 && lasts <= 6, $sformatf("%0d LAST DATA in 1,500 us", lasts))
    for (int index = 1; index < events.size(); index++) begin
      `CHECK(events[index] - events[index-1] > 256, $sformatf(
             "LAST DATA or SYNC %0d us after the one before", events[index] - events[index-1]))
    end
    check_rest("LAST spacing");
    close_group(7);

    // The probe after a LAST DATA fires at TAIL_INTERVAL. After a DATA
    // without LAST it waits for ACK_INTERVAL since that probe.
    open_group(8, 9000);
    send_data(8, 1);
    blocked[8] = 1'b1;
    send_frame(8, 1'b1);
    run(60 * TICK_CYCLES);
    `CHECK(last_ticks[8].size() == 1 && sync_ticks[8].size() == 1,
           $sformatf("%0d LAST DATA and %0d SYNC", last_ticks[8].size(), sync_ticks[8].size()))
    if (last_ticks[8].size() == 1 && sync_ticks[8].size() == 1) begin
      `CHECK(sync_ticks[8][0] - last_ticks[8][0] >= 50 && sync_ticks[8][0] - last_ticks[8][0] <= 51,
             $sformatf("probe %0d us after a LAST DATA", sync_ticks[8][0] - last_ticks[8][0]))
    end
    blocked[8] = 1'b0;
    send_data(8, 1);
    blocked[8] = 1'b1;
    send_frame(8, 1'b1);
    `CHECK(last_ticks[8].size() == 1, "no LAST within ACK_INTERVAL of a SYNC")
    run(300 * TICK_CYCLES);
    `CHECK(sync_ticks[8].size() == 2, $sformatf("%0d SYNC", sync_ticks[8].size()))
    if (sync_ticks[8].size() == 2) begin
      `CHECK(
          sync_ticks[8][1] - sync_ticks[8][0] >= 257 && sync_ticks[8][1] - sync_ticks[8][0] <= 258,
          $sformatf("probe after a DATA without LAST %0d us after the last SYNC",
                    sync_ticks[8][1] - sync_ticks[8][0]))
    end
    send_ack(8, 9002);
    drain();
    blocked[8] = 1'b0;
    check_rest("probe spacing");
    close_group(8);
    gcfg.ack_interval_us = 12'd0;
  endtask

  // RANDOM TRAFFIC
  task automatic random_action(input int active[$]);
    int      g;
    int      with_pending[$];
    seq_t    start;
    seq_t    span;
    seq_t    base;
    bitmap_t bits;
    g = active[$urandom_range(active.size()-1, 0)];
    start = floor64(m_cumack[g]);
    randcase
      3: producer[g] = producer[g] + seq_t'($urandom_range(16, 1));
      30: begin
        if (seq_t'(next[g]) != producer[g] && int'(seq_t'(seq_t'(next[g]) + 1'b1 - start)) <= 512
            && cycle - next_cycle[g] > 4) begin
          next[g] = next[g] + 1'b1;
          next_cycle[g] = cycle;
          data_pulse = 1'b1;
          data_pulse_group = g;
          frame_pulse = chance(70);
          frame_pulse_group = g;
          frame_pulse_last = seq_t'(next[g]) == producer[g];
        end
      end
      12: begin
        span = seq_t'(next[g]) - m_cumack[g];
        randcase
          6:
          if (span != 0)
            send_ack(g, m_cumack[g] + seq_t'($urandom_range(32'(span), 1)), chance(20));
          2: send_ack(g, m_cumack[g] - seq_t'($urandom_range(600, 0)), chance(20));
          1: send_ack(g, m_cumack[g], chance(50));
          1: send_ack(g, seq_t'(next[g]) + seq_t'($urandom_range(32'h7F_0000, FAR)));
        endcase
      end
      25: begin
        base = start + seq_t'(64 * ($urandom_range(11, 0) - 2));
        bits = {$urandom, $urandom} & {$urandom, $urandom};
        for (int i = 0; i < 64; i++) begin
          span = base + seq_t'(i) - seq_t'(next[g]);
          if (span < seq_t'(FAR)) bits[i] = 1'b0;
        end
        if (chance(5)) base = base + seq_t'($urandom_range(63, 1));
        send_nack(g, base, bits);
      end
      15: begin
        foreach (active[index]) begin
          if (m_pending[active[index]].size() != 0) with_pending.push_back(active[index]);
        end
        if (with_pending.size() != 0 && chance(85)) begin
          pop_queue.push_back(with_pending[$urandom_range(with_pending.size()-1, 0)]);
        end else begin
          pop_queue.push_back($urandom_range(GROUPS - 1, 0));
        end
      end
      4: tx_ready_percent = chance(20) ? 0 : $urandom_range(100, 30);
      4: release_ready_percent = $urandom_range(100, 0);
    endcase
  endtask

  // The scheduler's view: no DATA can go when next is at the producer PSN or
  // the window is closed.
  function automatic void update_blocked();
    seq_t offset;
    for (int g = 0; g < GROUPS; g++) begin
      offset = seq_t'(next[g]) - floor64(seq_t'(cumack[g]));
      blocked[g] = grp_ctl[g].enable && ((seq_t'(next[g]) == producer[g]) || (offset >= 512));
    end
  endfunction

  task automatic reset_mid_traffic();
    repeat ($urandom_range(20, 1)) step();
    #1;
    rst_n = 1'b0;
    rx_valid = 1'b0;
    grp_ctl = '0;
    next = '0;
    blocked = '0;
    hold = '0;
    busy = '0;
    model_reset();
    repeat (3) step();
    rst_n = 1'b1;
    send_ack(0, 5);
    pop_queue.push_back(3);
  endtask

  task automatic test_random();
    int active[$];
    int g;
    busy_min = 2;
    busy_max = 300;
    gcfg.holdoff_us = 8'($urandom_range(20, 8));
    gcfg.tail_interval_us = 12'($urandom_range(10, 2));
    gcfg.ack_interval_us = 12'($urandom_range(30, 0));
    rx_gap_percent = 20;
    for (int round = 0; round < 24; round++) begin
      if (round % 8 == 7) reset_mid_traffic();
      while (!init_done) step();
      active.delete();
      for (int group = 0; group < GROUPS; group++) begin
        if (grp_ctl[group].enable) begin
          if (chance(25)) close_group(group);
          else active.push_back(group);
        end
      end
      drain();
      repeat ($urandom_range(
          4, 1
      )) begin
        g = $urandom_range(GROUPS - 1, 0);
        if (grp_ctl[g].enable) continue;
        open_group(g, chance(30) ? seq_t'(24'hFF_FF00) + seq_t'($urandom_range(255, 0
                   )) : seq_t'($urandom));
        producer[g] = seq_t'(next[g]) + seq_t'($urandom_range(40, 0));
        active.push_back(g);
      end
      for (int action = 0; action < 2500; action++) begin
        if (chance(60)) random_action(active);
        update_blocked();
        if (rx_queue.size() > 4) begin
          while (rx_queue.size() > 1) begin
            if (tx_ready_percent == 0 && chance(5)) tx_ready_percent = 60;
            step();
          end
        end
        step();
      end
      drain();
      update_blocked();
      run(2);
      drain();
      check_rest($sformatf("round %0d", round));
      $display("round %0d done at cycle %0d: %0d checks passed, %0d SYNC", round, cycle, passed,
               syncs_seen);
    end
  endtask

  // MAIN
  // The test is chosen by +TEST=directed or +TEST=random.
  initial begin
    string test_name;
    int    test_index;
    test_name = "";
    void'($value$plusargs("TEST=%s", test_name));
    case (test_name)
      "directed": test_index = 0;
      "random":   test_index = 1;
      default: begin
        $error("unknown test '%s', run with +TEST=directed or +TEST=random", test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase
    void'($urandom(SEED + test_index));
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    tick_us = 1'b0;
    gcfg = '0;
    gcfg.holdoff_us = 8'd8;
    gcfg.tail_interval_us = 12'd20;
    grp_ctl = '0;
    grp_open = '0;
    grp_close = '0;
    error_valid = 1'b0;
    error_group = '0;
    records_withdrawn = 0;
    rx_valid = 1'b0;
    rx_ctl = '0;
    next = '0;
    blocked = '0;
    data_valid = 1'b0;
    data_group = '0;
    data_pulse = 1'b0;
    data_pulse_group = 0;
    frame_pulse = 1'b0;
    frame_pulse_group = 0;
    frame_pulse_last = 1'b0;
    tx_data_valid = 1'b0;
    tx_data_group = '0;
    tx_data_last = 1'b0;
    req_valid = 1'b0;
    req_group = '0;
    hold = '0;
    busy = '0;
    tx_ready = 1'b1;
    release_ready = 1'b1;
    tx_ready_percent = 100;
    release_ready_percent = 100;
    release_queue_on = 1'b0;
    release_queued = 0;
    release_pop_percent = 0;
    release_pop = 1'b0;
    rx_gap_percent = 0;
    busy_min = 4;
    busy_max = 40;
    pops_found = 0;
    pops_empty = 0;
    confirms_seen = 0;
    syncs_seen = 0;
    records_seen = 0;
    model_reset();
    repeat (3) step();
    rst_n = 1'b1;

    if (test_index == 0) begin
      test_directed();
    end else begin
      test_random();
    end

    $display("pops %0d found, %0d empty; %0d CONFIRM, %0d SYNC, %0d release records", pops_found,
             pops_empty, confirms_seen, syncs_seen, records_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
