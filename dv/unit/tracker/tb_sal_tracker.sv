// Unit test of sal_tracker against a PSN-level model of the receiver rules.
// The model does its PSN arithmetic in int and longint and wraps it itself.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_sal_tracker;

  import sal_pkg::*;

  localparam int unsigned SEED = 11;
  localparam int unsigned PSN_SPACE = 1 << PSN_W;
  localparam logic [15:0] LFSR_TAPS = 16'hB400;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;
  localparam int SEG_QUEUED = BUF_SLOTS;  // segments the frame receiver queues

  typedef enum int {
    M_CLOSED,
    M_JOIN,
    M_ACTIVE,
    M_STOPPED
  } model_mode_e;

  typedef enum int {
    R_IDLE,
    R_ARMED,
    R_WAIT
  } model_range_e;

  typedef struct {
    wheel_op_e op;
    int        block;
    int        value;  // slot of a cancel, delay of an arm
  } command_t;

  // DUT PORTS
  logic                         clk;
  logic                         rst_n;
  gcfg_t                        gcfg;
  grp_cfg_t    [    GROUPS-1:0] grp_cfg;
  grp_ctl_t    [    GROUPS-1:0] grp_ctl;
  logic        [    GROUPS-1:0] grp_open;
  logic        [    GROUPS-1:0] grp_close;
  logic                         init_done;
  logic                         seg_valid;
  rx_seg_t                      seg;
  logic                         seg_ready;
  logic                         ctl_valid;
  ctl_evt_t                     ctl;
  logic                         ctl_ready;
  logic                         free_valid;
  buf_slot_t                    free_slot;
  epoch_t      [    GROUPS-1:0] seg_epoch;
  logic                         place_valid;
  place_job_t                   place;
  logic                         place_ready;
  logic                         done_valid;
  place_done_t                  done;
  logic                         error_valid;
  group_t                       error_group;
  logic                         cmd_valid;
  wheel_cmd_t                   cmd;
  logic                         cmd_ready;
  logic        [   WHEEL_W-1:0] slot_now;
  logic                         exp_valid;
  expiry_t                      exp;
  logic                         exp_ready;
  logic                         ack_valid;
  group_psn_t                   ack;
  logic                         nack_valid;
  nack_t                        nack;
  logic                         nack_ready;
  psn_t        [    GROUPS-1:0] highest;
  logic                         data_valid;
  group_t                       data_group;
  logic                         data_last;
  logic                         sync_valid;
  group_t                       sync_group;
  seg_seq_t seg_seq;
  psn_t        [    GROUPS-1:0] regs_base;
  logic        [    GROUPS-1:0] disable_done;
  logic        [    GROUPS-1:0] group_error;
  logic        [     STATS-1:0] stat;
  logic        [IRQ_CAUSES-1:0] irq;

  sal_tracker u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_track_gcfg        (gcfg),
      .regs_track_grp_cfg     (grp_cfg),
      .regs_track_grp_ctl     (grp_ctl),
      .regs_track_grp_open    (grp_open),
      .regs_track_grp_close   (grp_close),
      .track_init_done        (init_done),
      .rx_track_seg_valid     (seg_valid),
      .rx_track_seg           (seg),
      .track_rx_seg_ready     (seg_ready),
      .rx_track_ctl_valid     (ctl_valid),
      .rx_track_ctl           (ctl),
      .track_rx_ctl_ready     (ctl_ready),
      .track_rx_free_valid    (free_valid),
      .track_rx_free_slot     (free_slot),
      .track_rx_epoch         (seg_epoch),
      .track_dma_place_valid  (place_valid),
      .track_dma_place        (place),
      .dma_track_place_ready  (place_ready),
      .dma_track_done_valid   (done_valid),
      .dma_track_done         (done),
      .dma_track_error_valid  (error_valid),
      .dma_track_error_group  (error_group),
      .track_wheel_cmd_valid  (cmd_valid),
      .track_wheel_cmd        (cmd),
      .wheel_track_cmd_ready  (cmd_ready),
      .wheel_track_slot_now   (slot_now),
      .wheel_track_exp_valid  (exp_valid),
      .wheel_track_exp        (exp),
      .track_wheel_exp_ready  (exp_ready),
      .track_aggr_ack_valid   (ack_valid),
      .track_aggr_ack         (ack),
      .track_aggr_nack_valid  (nack_valid),
      .track_aggr_nack        (nack),
      .aggr_track_nack_ready  (nack_ready),
      .track_aggr_highest     (highest),
      .track_aggr_data_valid  (data_valid),
      .track_aggr_data_group  (data_group),
      .track_aggr_data_last   (data_last),
      .track_aggr_sync_valid  (sync_valid),
      .track_aggr_sync_group  (sync_group),
      .track_aggr_seg_seq     (seg_seq),
      .track_regs_base        (regs_base),
      .track_regs_disable_done(disable_done),
      .track_regs_error       (group_error),
      .track_regs_stat        (stat),
      .track_regs_irq         (irq)
  );

  int unsigned passed;
  int unsigned failed;
  string       test_name;
  int unsigned seed;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL: %s at %0t", what, $time);
    end
  endfunction

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // PSN ARITHMETIC
  function automatic int wrap(input longint value);
    return int'(value & (PSN_SPACE - 1));
  endfunction

  function automatic bit earlier(input int a, input int b);
    int diff;
    diff = wrap(longint'(b) - a);
    return diff >= 1 && diff < (1 << (PSN_W - 1));
  endfunction

  function automatic longint key(input int g, input int psn);
    return (longint'(g) << PSN_W) | longint'(psn);
  endfunction

  // MODEL STATE
  model_mode_e         m_mode          [   GROUPS];
  int                  m_base          [   GROUPS];
  int                  m_high          [   GROUPS];
  int                  m_epoch         [   GROUPS];
  int                  m_run           [   GROUPS];  // steps at the disable, as the frame receiver sees it
  int                  run_before      [   GROUPS];  // that of the cycle before
  model_range_e        m_range         [   GROUPS] [WINDOW_BLOCKS];
  bit                  m_timer         [   GROUPS] [WINDOW_BLOCKS];
  int                  m_slot          [   GROUPS] [WINDOW_BLOCKS];
  bit                  m_received      [longint];
  bit                  m_complete      [longint];
  bit                  recorded        [longint];
  bit                  seg_counted_beyond;  // the head segment already counted OUT_OF_WINDOW
  bit                  ctl_swept;  // the head SYNC already swept
  int                  sweeps_seen     [   GROUPS];
  nack_t               nack_log        [        $];
  logic         [15:0] m_lfsr;

  // EXPECTED OUTPUTS
  place_job_t          ok_expected     [longint];
  bit                  ok_optional     [longint];
  bit                  lost_expected   [longint];
  bit                  lost_optional   [longint];
  nack_t               nack_expected   [        $];
  command_t            command_expected[   GROUPS] [            $];
  int                  free_expected   [BUF_SLOTS];
  int                  free_optional;
  int                  stat_expected   [    STATS];
  int                  stat_seen       [    STATS];
  int                  stat_start      [    STATS];
  int                  data_expected   [   GROUPS];
  int                  data_seen       [   GROUPS];
  int                  sync_expected   [   GROUPS];
  int                  sync_seen       [   GROUPS];
  int                  ack_seen        [   GROUPS];
  bit                  ack_seen_valid  [   GROUPS];
  int                  nacks_seen;

  // TB WHEEL
  bit                  wheel_set       [   GROUPS] [WINDOW_BLOCKS];
  int                  wheel_slot      [   GROUPS] [WINDOW_BLOCKS];

  function automatic int window_start(input int g);
    return m_base[g] & ~(BLOCK_PSNS - 1);
  endfunction

  function automatic bit in_window(input int g, input int psn);
    return wrap(longint'(psn) - window_start(g)) < WINDOW_PSNS;
  endfunction

  function automatic longint ring_entries(input int g);
    return (grp_cfg[g].ring_log2 >= 24) ? longint'(PSN_SPACE) : (longint'(1) << grp_cfg[g].ring_log2);
  endfunction

  // At or beyond the ring limit: the offset from the consumer PSN lies in
  // [ring entries, 2^23), so a consumer ahead of the PSN never limits it.
  function automatic bit ring_full(input int g, input int psn);
    longint offset;
    offset = longint'(wrap(longint'(psn) - grp_ctl[g].doorbell_psn));
    return (offset >= ring_entries(g)) && (offset < (longint'(1) << (PSN_W - 1)));
  endfunction

  function automatic int ring_limit(input int g);
    return wrap(longint'(grp_ctl[g].doorbell_psn) + ring_entries(g));
  endfunction

  function automatic bit is_missing(input int g, input int psn);
    return !earlier(psn, m_base[g]) && !earlier(m_high[g], psn) && !m_received.exists(key(g, psn));
  endfunction

  function automatic logic [63:0] block_missing(input int g, input int block_start);
    logic [63:0] bits;
    for (int i = 0; i < BLOCK_PSNS; i++) begin
      bits[i] = is_missing(g, wrap(block_start + i));
    end
    return bits;
  endfunction

  function automatic int own_ack(input int g);
    int ahead;
    ahead = wrap(longint'(m_base[g]) - grp_ctl[g].doorbell_psn);
    if ((ahead < (1 << (PSN_W - 1))) && (longint'(ahead) + WINDOW_PSNS > ring_entries(g))) begin
      return wrap(grp_ctl[g].doorbell_psn + ring_entries(g) - WINDOW_PSNS);
    end
    return m_base[g];
  endfunction

  function automatic int draw_delay(input int g);
    logic   [15:0] value;
    longint        product;
    value   = m_lfsr ^ gcfg.node_ip[15:0] ^ gcfg.node_ip[31:16];
    product = longint'(value) * longint'(gcfg.supp_interval_us) * longint'(grp_cfg[g].level);
    m_lfsr  = {1'b0, m_lfsr[15:1]} ^ (m_lfsr[0] ? LFSR_TAPS : 16'h0);
    return ((product >> 16) > 254) ? 254 : int'(product >> 16);
  endfunction

  // RANGE ACTIONS
  // One event's wheel commands leave in ascending block index, each block
  // canceling its old timer before arming a new one.
  typedef struct {
    bit arm;
    bit retry;
    bit cancel;
  } block_action_t;

  block_action_t pending_action[WINDOW_BLOCKS];

  function automatic void clear_actions();
    for (int k = 0; k < WINDOW_BLOCKS; k++) begin
      pending_action[k] = '{0, 0, 0};
    end
  endfunction

  function automatic void flush_actions(input int g);
    for (int k = 0; k < WINDOW_BLOCKS; k++) begin
      if (pending_action[k].arm || pending_action[k].cancel) begin
        if (m_timer[g][k]) begin
          command_expected[g].push_back('{WHEEL_CANCEL, k, m_slot[g][k]});
          m_timer[g][k] = 1'b0;
        end
        if (pending_action[k].arm) begin
          command_expected[g].push_back(
              '{WHEEL_ARM, k, pending_action[k].retry ? int'(gcfg.retry_us) : draw_delay(g)});
          m_timer[g][k] = 1'b1;
          m_slot[g][k]  = -1;
        end
      end
    end
    clear_actions();
  endfunction

  function automatic void arm_gap_block(input int g, input int block_start);
    int k;
    k = (block_start >> BLOCK_SHIFT) % WINDOW_BLOCKS;
    if (m_range[g][k] != R_ARMED) begin
      m_range[g][k] = R_ARMED;
      pending_action[k].arm = 1'b1;
    end
  endfunction

  function automatic void idle_if_complete(input int g, input int block_start, input bit cancel);
    int k;
    k = (block_start >> BLOCK_SHIFT) % WINDOW_BLOCKS;
    if ((block_missing(g, block_start) == '0) && (m_range[g][k] != R_IDLE)) begin
      m_range[g][k] = R_IDLE;
      pending_action[k].cancel = cancel;
    end
  endfunction

  // Blocks before the new base leave the window and their ranges go idle.
  function automatic void advance_base(input int g);
    int old_start;
    while (m_complete.exists(
        key(g, m_base[g])
    )) begin
      m_base[g] = wrap(m_base[g] + 1);
    end
    if (earlier(m_high[g], wrap(m_base[g] - 1))) begin
      m_high[g] = wrap(m_base[g] - 1);
    end
  endfunction

  function automatic void idle_passed_blocks(input int g, input int old_start);
    for (
        int start = old_start; earlier(start, window_start(g)); start = wrap(start + BLOCK_PSNS)
    ) begin
      m_range[g][(start>>BLOCK_SHIFT)%WINDOW_BLOCKS] = R_IDLE;
    end
  endfunction

  function automatic void complete_lost(input int g, input int psn);
    m_received[key(g, psn)] = 1'b1;
    m_complete[key(g, psn)] = 1'b1;
    lost_expected[key(g, psn)] = 1'b1;
    stat_expected[ST_LOST]++;
  endfunction

  // The base that a PSN beyond the window proves released, held at the
  // ring limit
  function automatic int sweep_bound(input int g, input int target_psn);
    int released;
    released = wrap((target_psn & ~(BLOCK_PSNS - 1)) - (WINDOW_PSNS - BLOCK_PSNS));
    return ring_full(g, released) ? ring_limit(g) : released;
  endfunction

  function automatic void sweep(input int g, input int target_psn);
    int bound;
    int old_start;
    bound = sweep_bound(g, target_psn);
    for (
        int start = window_start(g); earlier(start, bound); start = wrap(start + BLOCK_PSNS)
    ) begin
      int k;
      bit partial;
      k = (start >> BLOCK_SHIFT) % WINDOW_BLOCKS;
      partial = earlier(bound, wrap(start + BLOCK_PSNS));
      for (int i = 0; i < BLOCK_PSNS; i++) begin
        int psn;
        psn = wrap(start + i);
        if (!earlier(psn, m_base[g]) && earlier(psn, bound)) begin
          if (!m_received.exists(key(g, psn))) begin
            complete_lost(g, psn);
          end
          m_complete[key(g, psn)] = 1'b1;
        end
      end
      clear_actions();
      if (partial) begin
        m_base[g] = bound;
        idle_if_complete(g, start, 1'b1);
      end else begin
        if (m_range[g][k] != R_IDLE) begin
          m_range[g][k] = R_IDLE;
          pending_action[k].cancel = 1'b1;
        end
        m_base[g] = wrap(start + BLOCK_PSNS);
      end
      flush_actions(g);
    end
    old_start = window_start(g);
    advance_base(g);
    idle_passed_blocks(g, old_start);
  endfunction

  function automatic void open_gap(input int g, input int last_missing);
    for (
        int start = wrap(m_high[g] + 1) & ~(BLOCK_PSNS - 1);
        !earlier(last_missing, start);
        start = wrap(start + BLOCK_PSNS)
    ) begin
      arm_gap_block(g, start);
    end
  endfunction

  // MODEL EVENTS
  // An event is of an older epoch when its group was closed or stopped since
  // it was stamped, counted in full here, however many times that was.
  function automatic void model_segment(input rx_seg_t s, input int epoch, input bit stale);
    int g;
    int p;
    g = s.group;
    p = s.psn;
    clear_actions();
    if ((epoch != m_epoch[g]) || stale) begin
      // Checked before the group was closed
      free_expected[s.slot]++;
      return;
    end
    if ((m_mode[g] == M_JOIN) && (s.opcode == OP_DATA)) begin
      m_mode[g] = M_ACTIVE;
      m_base[g] = p;
      m_high[g] = wrap(p - 1);
      if (ring_full(g, p)) begin
        free_expected[s.slot]++;
        stat_expected[ST_RING_FULL]++;
        return;
      end
    end else if (m_mode[g] != M_ACTIVE) begin
      free_expected[s.slot]++;
      if (m_mode[g] == M_JOIN) begin
        stat_expected[ST_DUPLICATE]++;
      end
      return;
    end else if (earlier(p, m_base[g]) || (in_window(g, p) && m_received.exists(key(g, p)))) begin
      free_expected[s.slot]++;
      stat_expected[ST_DUPLICATE]++;
      return;
    end else if (ring_full(g, p) || !in_window(g, p)) begin
      // Any sweep this segment called for has been applied at its start.
      check(ring_full(g, p), $sformatf("segment %0d of group %0d beyond the window below the ring limit",
                                       p, g));
      check(in_window(g, p) || seg_counted_beyond || !earlier(m_base[g], sweep_bound(g, p)),
            $sformatf("segment %0d of group %0d beyond the window taken without its sweep", p, g));
      if (!in_window(g, p) && !seg_counted_beyond) begin
        stat_expected[ST_OUT_OF_WINDOW]++;
      end
      free_expected[s.slot]++;
      stat_expected[ST_RING_FULL]++;
      return;
    end

    // ACCEPT
    m_received[key(g, p)] = 1'b1;
    ok_expected[key(
        g, p
    )] =
    '{
        group: group_t'(g),
        psn: psn_t'(p),
        len: s.len,
        slot: s.slot,
        status: CPL_OK,
        opcode: s.opcode,
        epoch: epoch_t'(m_epoch[g])
    };
    if (s.opcode == OP_DATA) begin
      data_expected[g]++;
    end
    if (earlier(wrap(m_high[g] + 1), p)) begin
      open_gap(g, wrap(p - 1));
    end
    if (earlier(m_high[g], p)) begin
      m_high[g] = p;
    end
    idle_if_complete(g, p & ~(BLOCK_PSNS - 1), 1'b1);
    flush_actions(g);
  endfunction

  function automatic void model_control(input ctl_evt_t c, input int epoch, input bit stale);
    int g;
    int k;
    logic [63:0] missing;
    g = c.group;
    clear_actions();
    if ((epoch != m_epoch[g]) || stale) begin
      // Checked before the group was closed
      return;
    end
    if (c.opcode == OP_CONFIRM) begin
      if ((m_mode[g] inside {M_JOIN, M_ACTIVE}) && (c.psn[BLOCK_SHIFT-1:0] != 0)) begin
        stat_expected[ST_UNALIGNED]++;
      end else if ((m_mode[g] == M_ACTIVE) && in_window(g, c.psn)) begin
        k       = block_idx(c.psn);
        missing = block_missing(g, c.psn);
        if (c.flags.released) begin
          for (int i = 0; i < BLOCK_PSNS; i++) begin
            if (missing[i] && c.bitmap[i] && !ring_full(g, wrap(c.psn + i))) begin
              complete_lost(g, wrap(c.psn + i));
            end
          end
          begin
            int old_start;
            old_start = window_start(g);
            advance_base(g);
            idle_if_complete(g, c.psn, 1'b1);
            flush_actions(g);
            idle_passed_blocks(g, old_start);
          end
        end else if ((missing != '0) && ((missing & ~c.bitmap) == '0)) begin
          m_range[g][k] = R_WAIT;
          pending_action[k].arm = 1'b1;
          pending_action[k].retry = 1'b1;
          flush_actions(g);
        end
      end
    end else if (c.opcode == OP_SYNC) begin
      int t;
      t = wrap(c.psn - 1);
      if (m_mode[g] == M_JOIN) begin
        m_mode[g] = M_ACTIVE;
        m_base[g] = c.psn;
        m_high[g] = t;
        sync_expected[g]++;
      end else if (m_mode[g] == M_ACTIVE) begin
        check(in_window(g, t) || ctl_swept || !earlier(m_base[g], sweep_bound(g, t)), $sformatf(
              "SYNC %0d of group %0d beyond the window taken without its sweep", c.psn, g));
        sync_expected[g]++;
        if (earlier(m_high[g], t)) begin
          int bound;
          bound = in_window(g, t) ? t : wrap(window_start(g) + WINDOW_PSNS - 1);
          if (ring_full(g, bound)) begin
            bound = wrap(ring_limit(g) - 1);
          end
          if (earlier(m_high[g], bound)) begin
            open_gap(g, bound);
            m_high[g] = bound;
            flush_actions(g);
          end
        end
      end
    end
  endfunction

  function automatic void model_expiry(input expiry_t e);
    int g;
    int k;
    int start;
    logic [63:0] missing;
    logic [63:0] asked;
    g = e.group;
    k = e.block;
    clear_actions();
    if ((m_mode[g] != M_ACTIVE) || (m_range[g][k] == R_IDLE) || !m_timer[g][k] || (m_slot[g][k] != int'(e.slot))) begin
      return;
    end
    m_timer[g][k] = 1'b0;
    start = wrap(window_start(g) + BLOCK_PSNS * ((k - block_idx(m_base[g])) & (WINDOW_BLOCKS - 1)));
    missing = block_missing(g, start);
    if (missing == '0) begin
      m_range[g][k] = R_IDLE;
      return;
    end
    for (int i = 0; i < BLOCK_PSNS; i++) begin
      asked[i] = missing[i] && !ring_full(g, wrap(start + i));
    end
    if (asked != '0) begin
      nack_expected.push_back('{group: group_t'(g), base: psn_t'(start), bitmap: asked});
    end
    m_range[g][k] = R_WAIT;
    pending_action[k].arm = 1'b1;
    pending_action[k].retry = 1'b1;
    flush_actions(g);
  endfunction

  function automatic void model_done(input int g, input int psn, input int epoch, input bit error,
                                    input bit stale);
    int old_start;
    if ((m_mode[g] != M_ACTIVE) || (epoch != m_epoch[g]) || stale) begin
      return;
    end
    if (error) begin
      model_stop(g);
      return;
    end
    if (earlier(psn, m_base[g]) || !in_window(g, psn)) begin
      return;
    end
    m_complete[key(g, psn)] = 1'b1;
    old_start = window_start(g);
    advance_base(g);
    idle_passed_blocks(g, old_start);
  endfunction

  function automatic void forget_group(input int g);
    for (int k = 0; k < WINDOW_BLOCKS; k++) begin
      m_range[g][k] = R_IDLE;
      m_timer[g][k] = 1'b0;
    end
    withdraw_group(g);
  endfunction

  // Jobs and NACKs of the group's run are withdrawn from the disable on.
  function automatic void withdraw_group(input int g);
    longint ids[$];
    foreach (ok_expected[id]) begin
      if ((id >> PSN_W) == g) begin
        ids.push_back(id);
      end
    end
    foreach (ids[i]) begin
      ok_optional[ids[i]] = 1'b1;
      ok_expected.delete(ids[i]);
      free_optional++;
    end
    ids.delete();
    foreach (lost_expected[id]) begin
      if ((id >> PSN_W) == g) begin
        ids.push_back(id);
      end
    end
    // LOST is counted as a record goes out, so one not yet out may never count.
    foreach (ids[i]) begin
      lost_optional[ids[i]] = 1'b1;
      lost_expected.delete(ids[i]);
      stat_expected[ST_LOST]--;
    end
    // A NACK still queued is withdrawn.
    for (int i = nack_expected.size() - 1; i >= 0; i--) begin
      if (nack_expected[i].group == group_t'(g)) begin
        nack_expected.delete(i);
      end
    end
  endfunction

  function automatic void model_stop(input int g);
    if (m_mode[g] inside {M_JOIN, M_ACTIVE}) begin
      m_mode[g] = M_STOPPED;
      m_epoch[g]++;
      m_run[g]++;
      forget_group(g);
    end
  endfunction

  function automatic void model_open(input int g);
    m_mode[g] = grp_ctl[g].join_mode ? M_JOIN : M_ACTIVE;
    m_base[g] = grp_ctl[g].start_psn;
    m_high[g] = wrap(grp_ctl[g].start_psn - 1);
    for (int k = 0; k < WINDOW_BLOCKS; k++) begin
      m_range[g][k] = R_IDLE;
      m_timer[g][k] = 1'b0;
    end
    drop_group_psns(g);
  endfunction

  function automatic void drop_group_psns(input int g);
    longint ids[$];
    foreach (m_received[id]) begin
      if ((id >> PSN_W) == g) begin
        ids.push_back(id);
      end
    end
    foreach (ids[i]) begin
      m_received.delete(ids[i]);
      if (m_complete.exists(ids[i])) begin
        m_complete.delete(ids[i]);
      end
    end
  endfunction

  function automatic void model_close(input int g);
    m_mode[g] = M_CLOSED;
    m_epoch[g] = m_run[g];
    forget_group(g);
  endfunction

  // DRIVERS
  rx_seg_t     seg_queue           [$];
  ctl_evt_t    ctl_queue           [$];
  int          seg_queue_epoch     [$];  // full epoch of the group when each was sent
  int          ctl_queue_epoch     [$];
  int          seg_epoch_full;  // that of the segment presented
  int          ctl_epoch_full;
  expiry_t     exp_queue           [$];
  place_done_t done_queue          [$];
  int          done_queue_epoch    [$];  // full epoch of each job's group
  int          done_dut_epoch      [$];  // the same, of done events driven and not yet written back
  int          done_issue_epoch    [$];  // the same, of done events driven and not yet issued
  int          done_issue_group    [$];
  bit          done_issue_stale    [$];  // stale mark of done events issued and not yet written back
  bit          seg_issue_stale;
  bit          ctl_issue_stale;
  longint      done_due            [$];
  int          seg_gap;
  int          place_ready_percent;
  int          nack_ready_percent;
  int          done_latency;
  longint      cycle;
  longint      seg_release;  // first cycle a queued segment may be presented
  longint      ctl_release;
  int          ctl_segs_before     [$];  // segments sent before each queued control event
  int          segs_sent;
  int          ctls_sent;
  int          ctls_taken;
  int          segs_presented;
  int          ctl_head_before;  // segments sent before the control event presented
  int          segs_taken;
  int          dones_driven;
  int          dones_taken;
  bit          lost_recorded       [longint];
  int          lost_group_seen     [GROUPS];  // LOST records offered, per group
  int          ok_group_seen       [GROUPS];  // placements offered, per group
  int          slipped;  // reads held back by a write back
  bit          monitor_on;
  longint      open_cycle          [GROUPS];  // cycle of the group's last enable
  int          taken_since_open    [GROUPS];  // jobs and NACKs taken after that cycle
  int          closes_handled      [GROUPS];
  bit          seg_due;
  bit          seg_behind_ctl;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // MONITOR
  // Segments and control events take effect when they leave their queue at
  // write back, expiries when taken, and placement dones, opens and closes
  // when the pipeline writes them back.
  always @(posedge clk) begin
    if (monitor_on) begin
      // The tracker acts on the stale marks a frame or done event had as it
      // issued. A done event is marked from the cycle after the run count
      // leaves its epoch, as in the done queue.
      if (u_dut.u_issue.pick_seg) begin
        seg_issue_stale = seg.stale;
      end
      if (u_dut.u_issue.pick_ctl) begin
        ctl_issue_stale = ctl.stale;
      end
      if (u_dut.u_issue.pick_done) begin
        done_issue_stale.push_back(run_before[done_issue_group.pop_front()] != done_issue_epoch.pop_front());
      end
      run_before = m_run;

      if (u_dut.u_pipe.s4_valid_q) begin
        case (u_dut.u_pipe.s4_q.ev.kind)
          sal_tracker_pkg::EV_DONE: begin
            bit stale;
            dones_taken++;
            stale = done_issue_stale.pop_front();
            check(u_dut.u_pipe.s4_q.ev.stale == stale, $sformatf(
                  "done event of group %0d PSN %0d marked %0d, expected %0d", u_dut.u_pipe.s4_q.ev.group,
                  u_dut.u_pipe.s4_q.ev.psn, u_dut.u_pipe.s4_q.ev.stale, stale));
            model_done(u_dut.u_pipe.s4_q.ev.group, u_dut.u_pipe.s4_q.ev.psn,
                       done_dut_epoch.pop_front(), u_dut.u_pipe.s4_q.ev.error, stale);
          end
          sal_tracker_pkg::EV_OPEN: model_open(u_dut.u_pipe.s4_q.ev.group);
          sal_tracker_pkg::EV_CLOSE: begin
            closes_handled[u_dut.u_pipe.s4_q.ev.group]++;
            model_close(u_dut.u_pipe.s4_q.ev.group);
          end
          sal_tracker_pkg::EV_STOP: model_stop(u_dut.u_pipe.s4_q.ev.group);
          default: ;
        endcase
      end

      // A segment or SYNC beyond the window starts the sweep before it is taken.
      // It sweeps once, with the ring limit of that moment. A second sweep
      // is not applied, so its LOST records show up as unexpected.
      if (u_dut.u_pipe.sweep_start) begin
        sweeps_seen[u_dut.u_pipe.s4_q.ev.group]++;
        if (u_dut.u_pipe.s4_q.ev.kind == sal_tracker_pkg::EV_SEG) begin
          check(!seg_counted_beyond, $sformatf("segment %0d of group %0d swept once",
                                               u_dut.u_pipe.s4_q.ev.psn, u_dut.u_pipe.s4_q.ev.group));
          if (!seg_counted_beyond) begin
            stat_expected[ST_OUT_OF_WINDOW]++;
            seg_counted_beyond = 1'b1;
            sweep(u_dut.u_pipe.s4_q.ev.group, u_dut.u_pipe.s4_q.ev.psn);
          end
        end else begin
          check(!ctl_swept, $sformatf("SYNC %0d of group %0d swept once", u_dut.u_pipe.s4_q.ev.psn,
                                      u_dut.u_pipe.s4_q.ev.group));
          if (!ctl_swept) begin
            ctl_swept = 1'b1;
            sweep(u_dut.u_pipe.s4_q.ev.group, wrap(u_dut.u_pipe.s4_q.ev.psn - 1));
          end
        end
      end

      if (seg_valid && seg_ready) begin
        segs_taken++;
        model_segment(seg, seg_epoch_full, seg_issue_stale);
        seg_counted_beyond = 1'b0;
      end
      if (ctl_valid && ctl_ready) begin
        ctls_taken++;
        model_control(ctl, ctl_epoch_full, ctl_issue_stale);
        ctl_swept = 1'b0;
      end
      if (exp_valid && exp_ready) begin
        model_expiry(exp);
      end
      // So is work decided between the disable and the tracker's close.
      for (int g = 0; g < GROUPS; g++) begin
        if (m_run[g] != m_epoch[g]) begin
          withdraw_group(g);
        end
      end

      // WHEEL COMMANDS
      if (cmd_valid) begin
        check(cmd_ready, "wheel command only while the wheel is ready");
        if (command_expected[cmd.group].size() == 0) begin
          check(
              1'b0, $sformatf(
              "unexpected wheel command %s group %0d block %0d", cmd.op.name(), cmd.group, cmd.block
              ));
        end else begin
          command_t want;
          want = command_expected[cmd.group].pop_front();
          check(cmd.op == want.op && int'(cmd.block) == want.block, $sformatf(
                "wheel command %s group %0d block %0d, expected %s block %0d",
                cmd.op.name(),
                cmd.group,
                cmd.block,
                want.op.name(),
                want.block
                ));
          if (cmd.op == WHEEL_ARM) begin
            check(cmd.slot == slot_now + 1'b1 + WHEEL_W'(want.value), $sformatf(
                  "arm slot %0d, expected now %0d + 1 + %0d", cmd.slot, slot_now, want.value));
            m_slot[cmd.group][cmd.block] = cmd.slot;
            wheel_set[cmd.group][cmd.block] = 1'b1;
            wheel_slot[cmd.group][cmd.block] = cmd.slot;
          end else begin
            check(int'(cmd.slot) == want.value, "cancel names the armed slot");
            wheel_set[cmd.group][cmd.block] = 1'b0;
          end
        end
      end

      // PLACEMENTS
      if (place_valid && place_ready) begin
        longint id;
        id = key(place.group, place.psn);
        if (cycle > open_cycle[place.group]) begin
          taken_since_open[place.group]++;
        end
        check(!ring_full(place.group, place.psn), $sformatf(
              "record of group %0d PSN %0d at or beyond the ring limit", place.group, place.psn));
        recorded[id] = 1'b1;
        if (place.status == CPL_OK) begin
          ok_group_seen[place.group]++;
          if (ok_expected.exists(id)) begin
            check(place == ok_expected[id], $sformatf(
                  "placement of group %0d PSN %0d", place.group, place.psn));
            ok_expected.delete(id);
          end else begin
            check(ok_optional.exists(id), $sformatf(
                  "unexpected placement group %0d PSN %0d", place.group, place.psn));
            ok_optional.delete(id);
            free_optional--;
          end
        end else begin
          check(place.status == CPL_LOST && place.len == '0, "LOST record shape");
          lost_recorded[id] = 1'b1;
          lost_group_seen[place.group]++;
          if (lost_expected.exists(id)) begin
            lost_expected.delete(id);
          end else begin
            check(lost_optional.exists(id), $sformatf(
                  "unexpected LOST record group %0d PSN %0d", place.group, place.psn));
            lost_optional.delete(id);
            stat_expected[ST_LOST]++;
          end
        end
        done_queue.push_back('{group: place.group, psn: place.psn, epoch: place.epoch,
                             stale: 1'b0, error: 1'b0});
        // The job was stamped in the latest epoch with its low bits.
        done_queue_epoch.push_back(m_epoch[place.group]
                                   - ((m_epoch[place.group] - int'(place.epoch)) & ((1 << EPOCH_W) - 1)));
        done_due.push_back(cycle + longint'($urandom_range(1, done_latency)));
      end

      // A frame that could issue but meets the write back of the event ahead
      if ((u_dut.u_issue.ok_seg || u_dut.u_issue.ok_ctl) && u_dut.pipe_ram_write) begin
        slipped++;
      end

      // OTHER OUTPUTS
      if (nack_valid && nack_ready) begin
        nacks_seen++;
        if (cycle > open_cycle[nack.group]) begin
          taken_since_open[nack.group]++;
        end
        nack_log.push_back(nack);
        if (nack_expected.size() == 0) begin
          check(1'b0, $sformatf("unexpected NACK group %0d base %0d", nack.group, nack.base));
        end else begin
          nack_t want;
          want = nack_expected.pop_front();
          check(nack == want, $sformatf(
                "NACK group %0d base %0d bitmap %h, expected base %0d bitmap %h",
                nack.group,
                nack.base,
                nack.bitmap,
                want.base,
                want.bitmap
                ));
        end
      end
      if (free_valid) begin
        if (free_expected[free_slot] > 0) begin
          free_expected[free_slot]--;
        end else begin
          check(free_optional > 0, $sformatf("unexpected free of buffer slot %0d", free_slot));
          free_optional--;
        end
      end
      for (int i = 0; i < STATS; i++) begin
        stat_seen[i] += int'(stat[i]);
      end
      if (data_valid) begin
        data_seen[data_group]++;
      end
      if (sync_valid) begin
        sync_seen[sync_group]++;
      end
      // An ACK of value a states that every PSN before a is complete, so it
      // never passes the base.
      if (done_valid) begin
        dones_driven++;
      end
      if (ack_valid) begin
        check((m_mode[ack.group] != M_ACTIVE) || !earlier(m_base[ack.group], ack.psn), $sformatf(
              "own ACK %0d of group %0d beyond the base %0d", ack.psn, ack.group, m_base[ack.group]));
        ack_seen[ack.group] = ack.psn;
        ack_seen_valid[ack.group] = 1'b1;
      end
    end

    // DRIVE
    if (!rst_n) begin
      seg_valid  <= 1'b0;
      ctl_valid  <= 1'b0;
      exp_valid  <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      // A segment sent before a control event that is due is presented with
      // no gap, as the frame receiver queued it first, and a segment sent
      // after a control event waits until that event is presented.
      seg_due = (ctl_valid && (ctl_head_before > segs_presented))
          || ((ctl_queue.size() != 0) && (cycle >= ctl_release) && (ctl_segs_before[0] > segs_presented));
      seg_behind_ctl = (ctl_queue.size() != 0) && (ctl_segs_before[0] <= segs_presented);
      // A frame that waits while its group's epoch steps turns stale, as in
      // the frame receiver's queues.
      if (!(seg_valid && !seg_ready)) begin
        if ((seg_queue.size() != 0) && !seg_behind_ctl
            && (seg_due || ((cycle >= seg_release) && ($urandom_range(0, 99) >= seg_gap)))) begin
          rx_seg_t next;
          next           = seg_queue.pop_front();
          seg_epoch_full = seg_queue_epoch.pop_front();
          next.stale     = seg_epoch_full != m_run[next.group];
          seg       <= next;
          seg_valid <= 1'b1;
          segs_presented++;
        end else begin
          seg_valid <= 1'b0;
        end
      end else if (seg_epoch_full != m_run[seg.group]) begin
        seg.stale <= 1'b1;
      end
      if (!(ctl_valid && !ctl_ready)) begin
        // The frame receiver queues at most SEG_QUEUED segments, so a
        // control frame reaches the tracker only once every segment sent
        // before it but the last SEG_QUEUED - 1 is presented.
        if ((ctl_queue.size() != 0) && (cycle >= ctl_release) && ($urandom_range(0, 99) >= seg_gap)
            && (ctl_segs_before[0] - segs_presented < SEG_QUEUED)) begin
          ctl_evt_t next;
          next           = ctl_queue.pop_front();
          ctl_epoch_full = ctl_queue_epoch.pop_front();
          next.stale     = ctl_epoch_full != m_run[next.group];
          ctl       <= next;
          ctl_valid <= 1'b1;
          ctl_head_before = ctl_segs_before.pop_front();
        end else begin
          ctl_valid <= 1'b0;
        end
      end else if (ctl_epoch_full != m_run[ctl.group]) begin
        ctl.stale <= 1'b1;
      end
      if (!(exp_valid && !exp_ready)) begin
        if (exp_queue.size() != 0) begin
          exp       <= exp_queue.pop_front();
          exp_valid <= 1'b1;
        end else begin
          exp_valid <= 1'b0;
        end
      end
      if ((done_queue.size() != 0) && (done_due[0] <= cycle)) begin
        done_issue_group.push_back(done_queue[0].group);
        done       <= done_queue.pop_front();
        done_valid <= 1'b1;
        done_dut_epoch.push_back(done_queue_epoch[0]);
        done_issue_epoch.push_back(done_queue_epoch.pop_front());
        void'(done_due.pop_front());
      end else begin
        done_valid <= 1'b0;
      end
    end
    place_ready <= $urandom_range(0, 99) < place_ready_percent;
    nack_ready  <= $urandom_range(0, 99) < nack_ready_percent;
    cmd_ready   <= $urandom_range(0, 99) < 80;
  end

  // STIMULUS HELPERS
  // Inputs change two steps after an edge. A step of zero cycles takes no
  // time, because its delay would otherwise creep onto the next edge, where
  // a register write races the flops that sample it.
  task automatic step(input int cycles);
    if (cycles > 0) begin
      repeat (cycles) @(posedge clk);
      #2;
    end
  endtask

  task automatic send_seg(input int g, input int psn, input opcode_e op = OP_DATA,
                          input bit last = 1'b0);
    rx_seg_t s;
    s            = '0;
    s.opcode     = op;
    s.group      = group_t'(g);
    s.psn        = psn_t'(psn);
    s.len        = len_t'($urandom_range(0, 4096));
    // Entry slot of the segment's block, any slot
    s.slot       = buf_slot_t'($urandom_range(0, BUF_SLOTS - 1));
    s.flags.last = last;
    s.epoch      = seg_epoch[g];
    seg_queue.push_back(s);
    seg_queue_epoch.push_back(m_run[g]);
    segs_sent++;
  endtask

  task automatic send_ctl(input int g, input opcode_e op, input int psn,
                          input logic [63:0] bitmap = '0, input bit released = 1'b0);
    ctl_evt_t c;
    c                = '0;
    c.opcode         = op;
    c.group          = group_t'(g);
    c.psn            = psn_t'(psn);
    c.bitmap         = bitmap;
    c.flags.released = released;
    c.epoch          = seg_epoch[g];
    c.seg_seq        = seg_seq_t'(segs_sent + ctls_sent);
    ctl_queue.push_back(c);
    ctl_queue_epoch.push_back(m_run[g]);
    ctl_segs_before.push_back(segs_sent);
    ctls_sent++;
  endtask

  // Fires the timer of a range at the slot the tracker armed it to
  task automatic fire(input int g, input int k);
    if (wheel_set[g][k]) begin
      exp_queue.push_back('{group: group_t'(g), block: block_idx_t'(k),
                          slot: WHEEL_W'(wheel_slot[g][k])});
      wheel_set[g][k] = 1'b0;
    end
  endtask

  task automatic fire_all(input int g);
    for (int k = 0; k < WINDOW_BLOCKS; k++) begin
      fire(g, k);
    end
  endtask

  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      step(1);
      quiet = (seg_queue.size() || ctl_queue.size() || exp_queue.size() || done_queue.size() || seg_valid || ctl_valid
               || exp_valid || place_valid || nack_valid || cmd_valid) ? 0 : quiet + 1;
    end
  endtask

  task automatic open_group(input int g, input int start, input bit join_mode = 1'b0,
                            input int ring_log2 = 12, input int wait_cycles = 4);
    grp_ctl[g].start_psn    = psn_t'(start);
    grp_ctl[g].join_mode    = join_mode;
    grp_ctl[g].enable       = 1'b1;
    grp_ctl[g].doorbell_psn = psn_t'(start);
    grp_cfg[g].ring_log2    = RING_LOG2_W'(ring_log2);
    grp_cfg[g].level        = level_t'($urandom_range(1, 3));
    grp_open[g]             = 1'b1;
    open_cycle[g]           = cycle;
    taken_since_open[g]     = 0;
    step(1);
    grp_open[g] = 1'b0;
    step(wait_cycles);
  endtask

  task automatic close_pulse(input int g);
    grp_ctl[g].enable = 1'b0;
    grp_close[g] = 1'b1;
    step(1);
    grp_close[g] = 1'b0;
    m_run[g]++;
    withdraw_group(g);
  endtask

  task automatic close_group(input int g);
    close_pulse(g);
    step(4);
  endtask

  // Compares the lasting state of every open group with the model
  // The checks are a function, so the simulator keeps one copy of them.
  function automatic void compare_now(input string phase);
    for (int g = 0; g < GROUPS; g++) begin
      if (m_mode[g] == M_ACTIVE) begin
        check(int'(regs_base[g]) == m_base[g], $sformatf(
              "%s: base of group %0d is %0d, expected %0d", phase, g, regs_base[g], m_base[g]));
        check(int'(highest[g]) == m_high[g], $sformatf(
              "%s: highest of group %0d is %0d, expected %0d", phase, g, highest[g], m_high[g]));
        check(ack_seen_valid[g] && (ack_seen[g] == own_ack(g)), $sformatf(
              "%s: own ACK of group %0d is %0d, expected %0d", phase, g, ack_seen[g], own_ack(g)));
      end
      check(command_expected[g].size() == 0, $sformatf(
            "%s: wheel commands of group %0d all seen", phase, g));
      check(data_seen[g] == data_expected[g], $sformatf("%s: DATA pulses of group %0d", phase, g));
      check(sync_seen[g] == sync_expected[g], $sformatf("%s: SYNC pulses of group %0d", phase, g));
    end
    check(ok_expected.size() == 0, $sformatf("%s: %0d placements missing", phase, ok_expected.size()
          ));
    check(lost_expected.size() == 0, $sformatf(
          "%s: %0d LOST records missing", phase, lost_expected.size()));
    check(nack_expected.size() == 0, $sformatf("%s: %0d NACKs missing", phase, nack_expected.size()
          ));
    for (int i = 0; i < STATS; i++) begin
      check(stat_seen[i] == stat_expected[i], $sformatf(
            "%s: statistic %0d counted %0d, expected %0d", phase, i, stat_seen[i], stat_expected[i]
            ));
    end
    for (int s = 0; s < BUF_SLOTS; s++) begin
      check(free_expected[s] == 0, $sformatf("%s: buffer slot %0d freed too few times", phase, s));
    end
  endfunction

  task automatic compare_state(input string phase);
    settle();
    compare_now(phase);
  endtask

  task automatic reset_all();
    rst_n      = 1'b0;
    monitor_on = 1'b0;
    grp_open   = '0;
    grp_close  = '0;
    seg_queue.delete();
    ctl_queue.delete();
    seg_queue_epoch.delete();
    ctl_queue_epoch.delete();
    exp_queue.delete();
    done_queue.delete();
    done_queue_epoch.delete();
    done_dut_epoch.delete();
    done_issue_epoch.delete();
    done_issue_group.delete();
    done_issue_stale.delete();
    done_due.delete();
    ctl_segs_before.delete();
    segs_sent      = 0;
    ctls_sent      = 0;
    ctls_taken     = 0;
    segs_presented = 0;
    ctl_head_before = 0;
    segs_taken     = 0;
    dones_driven   = 0;
    dones_taken    = 0;
    lost_recorded.delete();
    for (int g = 0; g < GROUPS; g++) begin
      lost_group_seen[g]  = 0;
      ok_group_seen[g]    = 0;
      open_cycle[g]       = 0;
      taken_since_open[g] = 0;
      closes_handled[g]   = 0;
    end
    step(3);
    for (int g = 0; g < GROUPS; g++) begin
      m_mode[g]  = M_CLOSED;
      m_epoch[g] = 0;
      m_run[g] = 0;
      run_before[g] = 0;
      for (int k = 0; k < WINDOW_BLOCKS; k++) begin
        m_range[g][k]   = R_IDLE;
        m_timer[g][k]   = 1'b0;
        wheel_set[g][k] = 1'b0;
      end
      command_expected[g].delete();
      grp_ctl[g].enable = 1'b0;
      ack_seen_valid[g] = 1'b0;
      sweeps_seen[g]    = 0;
    end
    m_received.delete();
    m_complete.delete();
    recorded.delete();
    nack_log.delete();
    stat_start = stat_seen;
    seg_counted_beyond = 1'b0;
    ctl_swept = 1'b0;
    ok_expected.delete();
    ok_optional.delete();
    lost_expected.delete();
    lost_optional.delete();
    nack_expected.delete();
    free_optional = 0;
    for (int s = 0; s < BUF_SLOTS; s++) begin
      free_expected[s] = 0;
    end
    m_lfsr = LFSR_SEED;
    rst_n = 1'b1;
    monitor_on = 1'b1;
    check(!init_done, "init runs after reset");
    while (!init_done) begin
      step(1);
    end
  endtask

  // TESTS
  // Missing PSNs of a group, as the model sees them now
  function automatic void missing_list(input int g, output int list[$]);
    list.delete();
    for (int psn = m_base[g]; !earlier(m_high[g], psn); psn = wrap(psn + 1)) begin
      if (!m_received.exists(key(g, psn))) begin
        list.push_back(psn);
      end
    end
  endfunction

  function automatic bit groups_sweeping(input int g);
    return u_dut.groups_sweep_active && (int'(u_dut.groups_sweep_group) == g);
  endfunction

  task automatic wait_armed(input int g, input int k);
    int limit;
    limit = 0;
    while (!wheel_set[g][k] && (limit < 200)) begin
      step(1);
      limit++;
    end
    check(wheel_set[g][k], $sformatf("range %0d of group %0d armed", k, g));
  endtask

  // DUPLICATES, BASE ADVANCE AND ACK
  task automatic test_duplicates();
    reset_all();
    open_group(0, 100);
    for (int psn = 100; psn < 140; psn++) begin
      send_seg(0, psn, OP_DATA, psn == 139);
    end
    send_seg(0, 105);
    send_seg(0, 99);
    send_seg(0, 139, OP_REPAIR);
    compare_state("duplicates");
    send_seg(0, 120);
    send_seg(0, 140);
    compare_state("duplicates after base advance");
  endtask

  // WINDOW EDGE AND THE OUT-OF-WINDOW SWEEP
  task automatic test_window();
    reset_all();
    open_group(1, 1000, 1'b0, 16);
    for (int psn = 1000; psn < 1011; psn++) begin
      send_seg(1, psn);
    end
    compare_state("window start");
    send_seg(1, 960 + 511);
    compare_state("window edge");
    for (int psn = 1100; psn < 1180; psn += 3) begin
      send_seg(1, psn);
    end
    compare_state("window with gaps");
    send_seg(1, 1472);
    compare_state("beyond the window");
    check(stat_seen[ST_OUT_OF_WINDOW] == 1, "one OUT_OF_WINDOW count");
    send_seg(1, 3000);
    compare_state("far beyond the window");
    fire_all(1);
    compare_state("timers after the sweep");
  endtask

  // PSN WRAP INSIDE A LOSS BURST
  task automatic test_wrap();
    int start;
    int list  [$];
    reset_all();
    start = PSN_SPACE - 70;
    open_group(2, start, 1'b0, 24);
    for (int i = 0; i < 200; i++) begin
      if (!((i >= 62 && i < 75) || i == 30 || i == 140)) begin
        send_seg(2, wrap(start + i));
      end
    end
    compare_state("wrap losses");
    fire_all(2);
    compare_state("wrap NACKs");
    check(nacks_seen >= 3, "NACKs on both sides of the wrap");
    missing_list(2, list);
    foreach (list[i]) begin
      send_seg(2, list[i], OP_REPAIR);
    end
    compare_state("wrap repairs");
    fire_all(2);
    compare_state("wrap timers after repair");
  endtask

  // JOIN BY DATA AND BY SYNC, NEVER BY REPAIR
  task automatic test_join();
    reset_all();
    open_group(3, 0, 1'b1);
    send_seg(3, 500, OP_REPAIR);
    send_ctl(3, OP_CONFIRM, 448, 64'hF);
    compare_state("join: repair sets no base");
    check(m_mode[3] == M_JOIN, "still joining after a repair");
    send_seg(3, 600, OP_DATA);
    send_seg(3, 603, OP_DATA);
    compare_state("join by DATA");
    check(int'(regs_base[3]) == 601 || int'(regs_base[3]) == 602, "base taken from the first DATA");
    open_group(4, 0, 1'b1);
    send_ctl(4, OP_SYNC, 700);
    send_seg(4, 705);
    compare_state("join by SYNC");
    send_ctl(4, OP_SYNC, 710);
    compare_state("SYNC opens a trailing gap");
    fire_all(4);
    compare_state("trailing gap NACKed");
  endtask

  // RING LIMIT
  task automatic test_ring();
    reset_all();
    open_group(5, 0, 1'b0, 9);
    for (int psn = 0; psn < 11; psn++) begin
      send_seg(5, psn);
    end
    send_seg(5, 600);
    send_seg(5, 511);
    compare_state("ring limit");
    check(stat_seen[ST_RING_FULL] == 1, "one RING_FULL count");
    grp_ctl[5].doorbell_psn = 8;
    compare_state("consumer moved");
    send_seg(5, 519);
    compare_state("accepted after the consumer moved");
    // A consumer PSN moved back puts missing PSNs beyond the ring limit, and
    // the NACK leaves them out.
    grp_ctl[5].doorbell_psn = psn_t'(wrap(-100));
    fire_all(5);
    compare_state("NACKs stop at the ring limit");
  endtask

  // CONFIRMS
  task automatic test_confirm();
    int lost_before;
    reset_all();
    open_group(6, 0);
    for (int psn = 0; psn <= 200; psn++) begin
      if (!(psn inside {10, 20, 70})) begin
        send_seg(6, psn);
      end
    end
    compare_state("confirm losses");
    send_ctl(6, OP_CONFIRM, 0, (64'h1 << 10) | (64'h1 << 20));
    compare_state("confirm covers the block");
    send_seg(6, 205);
    compare_state("gap in block 3");
    send_ctl(6, OP_CONFIRM, 192, 64'hFFFF_FFFF_FFFF_FFFF);
    compare_state("confirm of block 3");
    send_seg(6, 210);
    compare_state("new gap re-arms the waiting block");
    lost_before = stat_seen[ST_LOST];
    send_ctl(6, OP_CONFIRM, 0, (64'h1 << 10) | (64'h1 << 20) | (64'h1 << 30), 1'b1);
    compare_state("released confirm");
    check(stat_seen[ST_LOST] - lost_before == 2, "one LOST record per listed missing PSN");
    send_ctl(6, OP_CONFIRM, 64, 64'h40, 1'b1);
    send_ctl(6, OP_CONFIRM, 65, 64'h1);
    compare_state("released confirm of block 1 and an unaligned confirm");
    fire_all(6);
    compare_state("confirm timers");
  endtask

  // EXPIRY MEETING ITS REPAIR
  task automatic test_expiry_repair();
    int nacks_before;
    reset_all();
    open_group(7, 0);
    for (int psn = 0; psn < 64; psn++) begin
      if (psn != 5) begin
        send_seg(7, psn);
      end
    end
    settle();
    wait_armed(7, 0);
    nacks_before = nacks_seen;
    send_seg(7, 5, OP_REPAIR);
    fire(7, 0);
    compare_state("expiry meets its repair");
    check(nacks_seen == nacks_before, "no NACK when the repair arrives with the expiry");
  endtask

  // CLOSE WITH PLACEMENTS IN FLIGHT, STOP BY AN AXI ERROR
  task automatic test_close();
    reset_all();
    open_group(8, 4000);
    done_latency = 200;
    for (int psn = 4000; psn < 4030; psn++) begin
      if (psn != 4010) begin
        send_seg(8, psn);
      end
    end
    step(60);
    close_group(8);
    check(!disable_done[8] || (done_queue.size() == 0), "disable waits for placements in flight");
    compare_state("closed with placements in flight");
    check(disable_done[8], "disable done once nothing is in flight");
    done_latency = 30;
    open_group(8, 9000);
    for (int psn = 9000; psn < 9020; psn++) begin
      send_seg(8, psn);
    end
    compare_state("reopened");
    error_group = 4'd8;
    error_valid = 1'b1;
    step(1);
    error_valid = 1'b0;
    send_seg(8, 9020);
    compare_state("stopped by an error");
    check(group_error[8], "error status set");
    open_group(8, 100);
    step(1);
    check(!group_error[8], "error status cleared by enable");
    close_group(8);
    open_group(8, 200);
    send_seg(8, 200);
    compare_state("reopened after the error");
  endtask

  // SEGMENT QUEUED ACROSS A CLOSE AND REOPEN
  task automatic test_stale_segment();
    int limit;
    reset_all();
    open_group(9, 500);
    send_seg(9, 500);
    compare_state("stale segment: group open");

    // PSN 502 is received before the close and held in the queue until the
    // group is open again from the same start.
    seg_release = cycle + 100_000;
    send_seg(9, 502);
    close_group(9);
    limit = 0;
    while (!disable_done[9] && (limit < 200)) begin
      step(1);
      limit++;
    end
    check(disable_done[9], "stale segment: group closed");
    open_group(9, 500);
    send_seg(9, 501);
    seg_release = cycle;
    compare_state("stale segment: dropped after the reopen");
    check(recorded.exists(key(9, 501)) && !recorded.exists(key(9, 502)),
          "stale segment: only the segment received after the reopen is placed");
    check(int'(highest[9]) == 501, $sformatf("stale segment: highest PSN %0d, expected 501", highest[9]));
  endtask

  // RANDOM TRAFFIC OVER FOUR GROUPS
  task automatic test_random(input int rounds, input int gap_percent);
    int group_list[4] = '{9, 10, 11, 12};
    reset_all();
    seg_gap = gap_percent;
    foreach (group_list[i]) begin
      open_group(group_list[i], (i == 3) ? PSN_SPACE - 300 : $urandom_range(0, PSN_SPACE - 1), 1'b0,
                 11);
    end
    for (int round = 0; round < rounds; round++) begin
      int g;
      int pick;
      int list [$];
      g    = group_list[$urandom_range(0, 3)];
      pick = $urandom_range(0, 99);
      if (pick < 45) begin
        int p;
        p = wrap(m_high[g] + 1 + (($urandom_range(0, 9) == 0) ? $urandom_range(1, 70) : 0));
        if (wrap(p - window_start(g)) < 400) begin
          send_seg(g, p, OP_DATA, $urandom_range(0, 7) == 0);
        end
      end else if (pick < 60) begin
        missing_list(g, list);
        if (list.size() != 0) begin
          send_seg(g, list[$urandom_range(0, list.size()-1)], OP_REPAIR);
        end
      end else if (pick < 67) begin
        send_seg(g, wrap(m_high[g] - $urandom_range(0, 600)), OP_REPAIR);
      end else if (pick < 77) begin
        int block_start;
        block_start = wrap(window_start(g) + BLOCK_PSNS * $urandom_range(0, 7));
        send_ctl(g, OP_CONFIRM, block_start, {$urandom, $urandom} | block_missing(g, block_start),
                 $urandom_range(0, 3) == 0);
      end else if (pick < 80) begin
        send_ctl(g, OP_SYNC, wrap(m_high[g] + 1 + $urandom_range(0, 5)));
      end else if (pick < 95) begin
        fire(g, $urandom_range(0, 7));
      end else if (pick < 97) begin
        exp_queue.push_back('{group: group_t'(g), block: block_idx_t'($urandom_range(0, 7)),
                            slot: WHEEL_W'($urandom)});
      end else begin
        grp_ctl[g].doorbell_psn = psn_t'(wrap(m_base[g] - $urandom_range(0, 100)));
      end
      step($urandom_range(0, 4));
    end
    compare_state("random traffic");
    foreach (group_list[i]) begin
      fire_all(group_list[i]);
    end
    compare_state("random traffic timers");
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    reset_all();
    open_group(13, 50);
    for (int psn = 50; psn < 90; psn += 2) begin
      send_seg(13, psn);
    end
    step(20);
    reset_all();
    open_group(14, 7);
    send_seg(14, 7);
    compare_state("traffic after a reset");
  endtask

  // First cycle after init: a segment waits at the port from the reset on.
  task automatic test_first_cycle();
    reset_all();
    grp_ctl[15].start_psn = 5;
    grp_ctl[15].enable    = 1'b1;
    grp_cfg[15].ring_log2 = 12;
    grp_cfg[15].level     = 2;
    rst_n                 = 1'b0;
    monitor_on            = 1'b0;
    step(2);
    for (int g = 0; g < GROUPS; g++) begin
      m_mode[g] = M_CLOSED;
      command_expected[g].delete();
    end
    ok_expected.delete();
    ok_optional.delete();
    lost_expected.delete();
    lost_optional.delete();
    nack_expected.delete();
    free_optional = 0;
    m_lfsr = LFSR_SEED;
    rst_n = 1'b1;
    monitor_on = 1'b1;
    grp_open[15] = 1'b1;
    step(1);
    grp_open[15] = 1'b0;
    send_seg(15, 5);
    send_ctl(15, OP_SYNC, 9);
    compare_state("access in the first cycles after init");
  endtask

  // Counts since the last reset
  function automatic int counted(input int index);
    return stat_seen[index] - stat_start[index];
  endfunction

  // CONSUMER AND SOURCE
  // Software moves the consumer PSN past every record written so far.
  task automatic consume(input int g);
    int consumer;
    consumer = grp_ctl[g].doorbell_psn;
    while (recorded.exists(key(g, consumer))) begin
      consumer = wrap(consumer + 1);
    end
    grp_ctl[g].doorbell_psn = psn_t'(consumer);
    step(2);
  endtask

  // Software reads records as they are written and moves the consumer PSN
  // past them, but never past the PSN stop.
  function automatic void follow_records(input int g, input int stop);
    int consumer;
    consumer = grp_ctl[g].doorbell_psn;
    while (recorded.exists(key(g, consumer)) && (consumer != stop)) begin
      consumer = wrap(consumer + 1);
    end
    grp_ctl[g].doorbell_psn = psn_t'(consumer);
  endfunction

  // DATA in bursts of one block, with software catching up after each
  task automatic stream(input int g, input int first, input int count);
    for (int i = 0; i < count; i++) begin
      send_seg(g, wrap(first + i));
      if ((i % BLOCK_PSNS) == BLOCK_PSNS - 1) begin
        settle();
        consume(g);
      end
    end
    settle();
    consume(g);
  endtask

  // Answers every NACK with a repair of each PSN or a RELEASED CONFIRM until
  // the group has nothing missing.
  task automatic resolve(input int g, input bit repair, input string phase);
    for (int round = 0; (round < 20) && (m_base[g] != wrap(m_high[g] + 1)); round++) begin
      nack_log.delete();
      fire_all(g);
      settle();
      foreach (nack_log[i]) begin
        if (repair) begin
          for (int b = 0; b < BLOCK_PSNS; b++) begin
            if (nack_log[i].bitmap[b]) begin
              send_seg(g, wrap(nack_log[i].base + b), OP_REPAIR);
            end
          end
        end else begin
          send_ctl(g, OP_CONFIRM, nack_log[i].base, nack_log[i].bitmap, 1'b1);
        end
      end
      settle();
      consume(g);
    end
    compare_state(phase);
    check(m_base[g] == wrap(m_high[g] + 1), $sformatf("%s: nothing left missing", phase));
  endtask

  // LINK OUTAGE WITH A 512-ENTRY RING
  // The source sent 1000 to 1894 while the link was out, 3 ms at line rate.
  task automatic test_outage();
    reset_all();
    open_group(0, 0, 1'b0, 9);
    stream(0, 0, 1000);
    compare_state("outage: before");
    send_seg(0, 1895);
    compare_state("outage: DATA 1895 after the outage");
    check(int'(regs_base[0]) == 1408, "outage: base at floor64(1895) - 448");
    check(counted(ST_LOST) == 408, "outage: 1000 to 1407 completed LOST");
    check(counted(ST_OUT_OF_WINDOW) == 1, "outage: one OUT_OF_WINDOW count");
    check(counted(ST_RING_FULL) == 1, "outage: DATA 1895 at the ring limit");
    consume(0);
    for (int psn = 1896; psn < 1920; psn++) begin
      send_seg(0, psn);
    end
    compare_state("outage: reception resumes");
    check(int'(highest[0]) == 1919, "outage: segments accepted after software consumed");
    resolve(0, 1'b0, "outage: released gap");
    check(int'(regs_base[0]) == 1920, "outage: complete to 1919");
  endtask

  // PAUSED CONSUMER
  task automatic test_paused();
    reset_all();
    open_group(1, 1000, 1'b0, 9);
    for (int psn = 1000; psn < 1512; psn++) begin
      send_seg(1, psn);
    end
    compare_state("paused: ring full");
    send_seg(1, 1600);
    send_ctl(1, OP_SYNC, 1600);
    compare_state("paused: DATA and SYNC 1600");
    check(int'(highest[1]) == 1511, "paused: SYNC held at the ring limit");
    check(counted(ST_RING_FULL) == 1 && counted(ST_LOST) == 0, "paused: DATA 1600 refused");
    send_seg(1, 2100);
    send_ctl(1, OP_SYNC, 2200);
    compare_state("paused: DATA and SYNC beyond the window");
    check(counted(ST_OUT_OF_WINDOW) == 1 && counted(ST_LOST) == 0,
          "paused: nothing released below the ring limit is left");
    consume(1);
    send_seg(1, 2101);
    compare_state("paused: sweep after software consumed");
    check(int'(regs_base[1]) == 1600 && counted(ST_LOST) == 88, "paused: 1512 to 1599 LOST");
    consume(1);
    send_ctl(1, OP_SYNC, 2150);
    compare_state("paused: SYNC sweeps and opens a gap up to the ring limit");
    check(int'(highest[1]) == 2111, "paused: SYNC bound at the ring limit");
    resolve(1, 1'b0, "paused: released gap");
  endtask

  // SYNC AFTER AN OUTAGE LONGER THAN THE WINDOW
  task automatic test_sync_outage();
    reset_all();
    open_group(2, 0, 1'b0, 12);
    stream(2, 0, 100);
    send_ctl(2, OP_SYNC, 1000);
    compare_state("sync outage: SYNC 1000");
    check(int'(regs_base[2]) == 512 && int'(highest[2]) == 999, "sync outage: swept to 512, seen to 999");
    consume(2);
    resolve(2, 1'b1, "sync outage: repaired");
    check(int'(regs_base[2]) == 1000, "sync outage: complete to 999");
    // The next outage outruns the ring, so the first SYNC stops at the ring
    // limit and a later one finishes the sweep.
    send_ctl(2, OP_SYNC, 6000);
    compare_state("sync outage: SYNC 6000");
    check(int'(regs_base[2]) == 1000 + 4096, "sync outage: swept to the ring limit");
    check(int'(highest[2]) == 1000 + 4095, "sync outage: nothing seen beyond the ring limit");
    consume(2);
    send_ctl(2, OP_SYNC, 6000);
    compare_state("sync outage: repeated SYNC 6000");
    check(int'(highest[2]) == 5999, "sync outage: seen to 5999");
    resolve(2, 1'b1, "sync outage: repaired after the second SYNC");
    check(int'(regs_base[2]) == 6000, "sync outage: complete to 5999");
  endtask

  // RELEASED CONFIRM AT THE RING LIMIT
  task automatic test_released_limit();
    reset_all();
    open_group(3, 0, 1'b0, 9);
    for (int psn = 0; psn < 10; psn++) begin
      send_seg(3, psn);
    end
    for (int psn = 500; psn < 512; psn++) begin
      send_seg(3, psn);
    end
    compare_state("released limit: gap");
    // A consumer PSN moved back puts 448 to 499 beyond the ring limit.
    grp_ctl[3].doorbell_psn = psn_t'(wrap(-64));
    send_ctl(3, OP_CONFIRM, 448, '1, 1'b1);
    send_ctl(3, OP_CONFIRM, 384, '1, 1'b1);
    compare_state("released limit: listed PSNs beyond the limit stay missing");
    check(counted(ST_LOST) == 64, "released limit: only 384 to 447 LOST");
    fire_all(3);
    compare_state("released limit: NACKs stop at the limit");
    grp_ctl[3].doorbell_psn = 0;
    send_ctl(3, OP_CONFIRM, 448, '1, 1'b1);
    compare_state("released limit: consumer back");
    check(counted(ST_LOST) == 64 + 52, "released limit: 448 to 499 LOST");
  endtask

  // SWEEP ONCE WHILE THE CONSUMER MOVES
  // Software consumes the LOST records of a sweep as they appear, so the
  // ring limit moves on while the sweep runs. A segment or SYNC far beyond
  // the window sweeps once, to the ring limit it started with, and then
  // goes on, while an event of another group waits behind it.
  task automatic test_sweep_once();
    int start;
    int limit;
    int stop;
    int syncs_before;
    int lost_before;
    int beyond_before;
    int full_before;
    reset_all();

    // A segment far ahead, with software keeping up
    open_group(6, 2048, 1'b0, 9);
    open_group(7, 0);
    for (int psn = 2048; psn < 2058; psn++) begin
      send_seg(6, psn);
    end
    send_seg(6, 2148);
    for (int psn = 0; psn < 4; psn++) begin
      send_seg(7, psn);
    end
    settle();
    consume(6);
    compare_state("sweep once: before");
    check(int'(grp_ctl[6].doorbell_psn) == 2058, "sweep once: consumer at 2058");
    send_seg(6, 2048 + 100_000);
    send_seg(7, 4);
    // A sweep of a 512-entry ring takes about a thousand cycles here. One
    // that repeats while software keeps up takes a hundred times that.
    limit = 0;
    while (!recorded.exists(key(7, 4)) && (limit < 20_000)) begin
      step(1);
      if (counted(ST_LOST) != 0) begin
        follow_records(6, 2048 + 100_000);
      end
      limit++;
    end
    check(recorded.exists(key(7, 4)), "sweep once: segment of another group taken behind the sweep");
    compare_state("sweep once: segment far beyond the window");
    check(sweeps_seen[6] == 1, $sformatf("sweep once: segment swept %0d times", sweeps_seen[6]));
    check(int'(regs_base[6]) == 2058 + 512, "sweep once: base at the first ring limit");
    check(counted(ST_LOST) == 511, "sweep once: 2058 to 2569 but 2148 LOST");
    check(counted(ST_OUT_OF_WINDOW) == 1, "sweep once: one OUT_OF_WINDOW count");
    check(counted(ST_RING_FULL) == 1, "sweep once: segment refused at the ring limit");

    // A SYNC far ahead. Software stops 128 PSNs in, long before the
    // sweep's last record, so the SYNC meets a settled ring limit when it
    // comes back.
    open_group(2, 640, 1'b0, 9);
    for (int psn = 640; psn < 645; psn++) begin
      send_seg(2, psn);
    end
    settle();
    consume(2);
    compare_state("sweep once: SYNC group open");
    start         = grp_ctl[2].doorbell_psn;
    stop          = start + 128;
    lost_before   = counted(ST_LOST);
    beyond_before = counted(ST_OUT_OF_WINDOW);
    full_before   = counted(ST_RING_FULL);
    syncs_before  = sync_seen[7];
    send_ctl(2, OP_SYNC, 640 + 100_000);
    send_ctl(7, OP_SYNC, 10);
    limit = 0;
    while ((sync_seen[7] == syncs_before) && (limit < 20_000)) begin
      step(1);
      if (counted(ST_LOST) != lost_before) begin
        follow_records(2, stop);
      end
      limit++;
    end
    check(sync_seen[7] != syncs_before, "sweep once: SYNC of another group taken behind the sweep");
    compare_state("sweep once: SYNC far beyond the window");
    check(int'(grp_ctl[2].doorbell_psn) == stop, "sweep once: consumer moved during the SYNC's sweep");
    check(sweeps_seen[2] == 1, $sformatf("sweep once: SYNC swept %0d times", sweeps_seen[2]));
    check(int'(regs_base[2]) == start + 512, "sweep once: base at the ring limit the SYNC's sweep began with");
    check(int'(highest[2]) == stop + 511, "sweep once: SYNC raises the highest PSN to the moved ring limit");
    check(counted(ST_LOST) - lost_before == 512, "sweep once: one LOST record per swept PSN");
    check(counted(ST_OUT_OF_WINDOW) == beyond_before, "sweep once: SYNC counts no OUT_OF_WINDOW");
    check(counted(ST_RING_FULL) == full_before, "sweep once: SYNC counts no RING_FULL");
    resolve(2, 1'b0, "sweep once: released gap after the SYNC");
  endtask

  // SWEEP BEHIND ANOTHER GROUP'S SWEEP
  // A segment and then a SYNC beyond the window arrive while a sweep of
  // another group runs, and each must still sweep before it goes on.
  task automatic test_sweep_queued();
    reset_all();
    open_group(3, 0, 1'b0, 9);
    open_group(4, 1000, 1'b0, 12);
    open_group(5, 3000, 1'b0, 12);
    for (int psn = 0; psn < 10; psn++) begin
      send_seg(4, 1000 + psn);
      send_seg(5, 3000 + psn);
    end
    compare_state("sweep queued: groups open");

    send_ctl(3, OP_SYNC, 100_000);
    seg_release = cycle + 40;
    send_seg(4, 1700);
    compare_state("sweep queued: segment behind a SYNC's sweep");
    seg_release = 0;
    check(sweeps_seen[4] == 1, "sweep queued: segment 1700 swept");
    check(int'(regs_base[4]) == 1216 && int'(highest[4]) == 1700,
          "sweep queued: 1010 to 1215 LOST and segment 1700 accepted");

    consume(3);
    send_seg(3, 200_000);
    ctl_release = cycle + 40;
    send_ctl(5, OP_SYNC, 3700);
    compare_state("sweep queued: SYNC behind a segment's sweep");
    ctl_release = 0;
    check(sweeps_seen[5] == 1, "sweep queued: SYNC 3700 swept");
    check(int'(regs_base[5]) == 3200 && int'(highest[5]) == 3699,
          "sweep queued: 3010 to 3199 LOST and seen to 3699");
  endtask

  // SECOND READ IN THE WRITE-BACK CYCLE
  // A segment and a control frame reach the tracker 0 to 4 cycles apart, of
  // two groups and of one group. Every frame writes or reads the state RAM,
  // so the later one's read lands in each cycle of the earlier one's flight,
  // its write back included.
  task automatic present_pair(input int first_group, input int second_group, input bit segment_first,
                              input int distance);
    int seg_group;
    int ctl_group;
    int list[$];
    seg_group = segment_first ? first_group : second_group;
    ctl_group = segment_first ? second_group : first_group;
    settle();
    seg_release = cycle + 1 + (segment_first ? 0 : distance);
    ctl_release = cycle + 1 + (segment_first ? distance : 0);

    // The segment opens a gap, and the CONFIRM names the base block. Both
    // are sent in the order they reach the tracker.
    if (segment_first) begin
      send_seg(seg_group, wrap(m_high[seg_group] + 2));
    end
    missing_list(ctl_group, list);
    if ((list.size() != 0) && (distance % 2 == 1)) begin
      send_ctl(ctl_group, OP_CONFIRM, window_start(ctl_group), block_missing(ctl_group, window_start(ctl_group)),
               1'b1);
    end else begin
      send_ctl(ctl_group, OP_CONFIRM, window_start(ctl_group), '1);
    end
    if (!segment_first) begin
      send_seg(seg_group, wrap(m_high[seg_group] + 2));
    end
    compare_state($sformatf("pipeline gaps: group %0d then %0d, %0d cycles apart", first_group,
                            second_group, distance));
    seg_release = 0;
    ctl_release = 0;
  endtask

  task automatic test_pipeline_gaps();
    reset_all();
    open_group(4, 300);
    open_group(5, 7000);
    for (int psn = 300; psn < 310; psn++) begin
      send_seg(4, psn);
    end
    for (int psn = 7000; psn < 7010; psn++) begin
      send_seg(5, psn);
    end
    compare_state("pipeline gaps: groups open");
    slipped = 0;
    for (int distance = 0; distance <= 4; distance++) begin
      present_pair(4, 5, 1'b1, distance);
      present_pair(4, 4, 1'b1, distance);
      present_pair(5, 4, 1'b0, distance);
      present_pair(5, 5, 1'b0, distance);
    end
    fire_all(4);
    fire_all(5);
    compare_state("pipeline gaps: timers");
    check(slipped > 0, "pipeline gaps: a read met a write back and slipped");
  endtask

  // ARRIVAL ORDER BEHIND A SWEEP
  // DATA 3008 sweeps for a while, a REPAIR 3100 beyond the window waits
  // behind it, and a SYNC 3700 arrives meanwhile. The REPAIR is taken before
  // the SYNC, so it sweeps, counts OUT_OF_WINDOW and is placed, and the
  // SYNC's sweep to 3200 leaves it alone.
  task automatic test_arrival_order();
    reset_all();
    open_group(6, 0, 1'b0, 20);
    send_seg(6, 0);
    compare_state("arrival order: group open");
    send_seg(6, 3008);
    send_seg(6, 3100, OP_REPAIR);
    send_ctl(6, OP_SYNC, 3700);
    compare_state("arrival order: REPAIR and SYNC behind a sweep");
    check(recorded.exists(key(6, 3100)) && !lost_recorded.exists(key(6, 3100)),
          "arrival order: REPAIR 3100 placed, not completed LOST");
    check(counted(ST_OUT_OF_WINDOW) == 2, $sformatf(
          "arrival order: OUT_OF_WINDOW counted %0d, expected 2", counted(ST_OUT_OF_WINDOW)));
    check(counted(ST_DUPLICATE) == 0, "arrival order: no duplicate");
    check(int'(regs_base[6]) == 3200 && int'(highest[6]) == 3699, $sformatf(
          "arrival order: base %0d and highest %0d, expected 3200 and 3699", regs_base[6], highest[6]));
  endtask

  // DONE EVENTS DURING SWEEPS
  // The host DMA takes every job at once and answers in the next cycle, so
  // the done events of LOST records come faster than the tracker takes them.
  task automatic test_done_flood();
    int q;
    reset_all();
    place_ready_percent = 100;
    done_latency = 1;
    open_group(6, 0, 1'b0, 20);
    q = 3008;
    send_seg(6, q);
    send_seg(6, q + 65, OP_REPAIR);
    send_ctl(6, OP_SYNC, q + 511);
    compare_state("done flood: DATA, REPAIR and SYNC beyond the window");
    check(dones_taken == dones_driven, $sformatf(
          "done flood: %0d of %0d done events taken", dones_taken, dones_driven));
    check(int'(regs_base[6]) == q + 1, $sformatf(
          "done flood: base %0d, expected %0d", regs_base[6], q + 1));
    place_ready_percent = 70;
    done_latency = 30;
  endtask

  // CONTROL FRAMES QUEUED ACROSS A CLOSE AND REOPEN
  // A SYNC and a CONFIRM of the old run wait in the queue while the group is
  // closed and opened again from the same start, and are then discarded.
  task automatic test_stale_control();
    int limit;
    int syncs_before;
    reset_all();
    open_group(2, 1000);
    for (int psn = 1000; psn < 1040; psn++) begin
      send_seg(2, psn);
    end
    compare_state("stale control: old run");
    ctl_release = cycle + 100_000;
    send_ctl(2, OP_SYNC, 3000);
    send_ctl(2, OP_CONFIRM, 1024, '1, 1'b1);
    close_group(2);
    limit = 0;
    while (!disable_done[2] && (limit < 200)) begin
      step(1);
      limit++;
    end
    check(disable_done[2], "stale control: group closed");
    open_group(2, 1000);
    syncs_before = sync_seen[2];
    ctl_release  = cycle;
    compare_state("stale control: old run's SYNC and CONFIRM after the reopen");
    check(sync_seen[2] == syncs_before, "stale control: SYNC of the old run discarded");
    check(counted(ST_LOST) == 0, $sformatf("stale control: %0d LOST records", counted(ST_LOST)));
    check(int'(regs_base[2]) == 1000 && int'(highest[2]) == 999, $sformatf(
          "stale control: base %0d and highest %0d, expected 1000 and 999", regs_base[2], highest[2]));
    send_seg(2, 1000);
    compare_state("stale control: new run");
    check(recorded.exists(key(2, 1000)) && !lost_recorded.exists(key(2, 1000)),
          "stale control: DATA 1000 of the new run placed");
  endtask

  // FRAMES TAKEN AGAINST THE HIGHEST PSN
  // Bursts of k DATA in order. Once the count of frames taken has passed
  // a segment, the highest PSN already covers it, so a child ACK stamped
  // after the burst finds h at b + k - 1.
  task automatic test_seg_count();
    int bursts[$] = '{7, 8, 10, 14, 18, 20, 21, 24};
    reset_all();
    open_group(5, 100);
    send_seg(5, 100);
    compare_state("segment count: group open");
    foreach (bursts[i]) begin
      int       b;
      int       taken;
      int       limit;
      int       at_port;
      seg_seq_t first;
      consume(5);
      b     = wrap(m_high[5] + 1);
      first = seg_seq;
      for (int n = 0; n < bursts[i]; n++) begin
        send_seg(5, wrap(b + n));
      end
      taken   = 0;
      limit   = 0;
      at_port = segs_taken + ctls_taken;
      while ((taken < bursts[i]) && (limit < 2000)) begin
        step(1);
        limit++;
        // The count follows the port one cycle behind.
        check(seg_seq == seg_seq_t'(at_port), $sformatf(
              "segment count: %0d, expected %0d taken at the port", seg_seq, seg_seq_t'(at_port)));
        at_port = segs_taken + ctls_taken;
        taken = int'(seg_seq_t'(seg_seq - first));
        if (taken != 0) begin
          check(!earlier(int'(highest[5]), wrap(b + taken - 1)), $sformatf(
                "segment count: %0d of %0d taken with the highest PSN %0d behind %0d",
                taken, bursts[i], highest[5], wrap(b + taken - 1)));
        end
      end
      check(taken == bursts[i], $sformatf("segment count: burst of %0d taken", bursts[i]));
      check(int'(highest[5]) == wrap(b + bursts[i] - 1), $sformatf(
            "segment count: an ACK of %0d after a burst of %0d is at or before h + 1",
            wrap(b + bursts[i]), bursts[i]));
      compare_state($sformatf("segment count: burst of %0d", bursts[i]));
    end
  endtask

  // SYNC AHEAD OF A CHILD ACK
  // A child ACK right behind a SYNC is stamped with every frame queued
  // before it. The aggregator registers the count of frames taken and h + 1
  // in the same cycle, so once the count reaches the stamp, h + 1 must cover
  // the SYNC, and a group that joined on the way must have sent its first
  // own ACK.
  task automatic await_stamp(input int g, input int stamp, input int ack_psn, input string what);
    int  limit;
    bit  reached;
    limit   = 0;
    reached = 1'b0;
    while (!reached && (limit < 2000)) begin
      step(1);
      limit++;
      if (seg_seq == seg_seq_t'(stamp)) begin
        reached = 1'b1;
        check(!earlier(wrap(int'(highest[g]) + 1), ack_psn), $sformatf(
              "%s: frames counted with h + 1 at %0d, before the child's ACK of %0d", what,
              wrap(int'(highest[g]) + 1), ack_psn));
        check(ack_seen_valid[g] || (ack_valid && (int'(ack.group) == g)), $sformatf(
              "%s: frames counted before the group's first own ACK", what));
      end
    end
    check(reached, $sformatf("%s: count of frames taken reaches the ACK's stamp %0d", what, stamp));
  endtask

  task automatic test_sync_count();
    int b;
    int sync_psn;
    int list[$];
    reset_all();
    open_group(1, 'h3d);
    compare_state("sync count: group open");
    b = 'h3d;
    for (int count = 1; count <= 6; count++) begin
      for (int gap = 1; gap <= 5; gap++) begin
        for (int confirm = 0; confirm < 2; confirm++) begin
          string what;
          what = $sformatf("sync count: %0d DATA, SYNC %0d on%s", count, gap, confirm ? ", CONFIRM" : "");
          for (int n = 0; n < count; n++) begin
            send_seg(1, wrap(b + n));
          end
          if (confirm) begin
            send_ctl(1, OP_CONFIRM, window_start(1), '1);
          end
          sync_psn = wrap(b + count + gap);
          send_ctl(1, OP_SYNC, sync_psn);
          await_stamp(1, segs_sent + ctls_sent, sync_psn, what);
          compare_state(what);
          check(int'(highest[1]) == wrap(sync_psn - 1), $sformatf("%s: highest PSN %0d, expected %0d", what,
                                                               highest[1], wrap(sync_psn - 1)));
          missing_list(1, list);
          foreach (list[i]) begin
            send_seg(1, list[i], OP_REPAIR);
          end
          compare_state({what, ", repaired"});
          consume(1);
          b = sync_psn;
        end
      end
    end

    // A joining group takes its base from the SYNC or the DATA ahead of the ACK.
    open_group(2, 0, 1'b1);
    send_ctl(2, OP_SYNC, 'h43);
    await_stamp(2, segs_sent + ctls_sent, 'h43, "sync count: join by SYNC");
    compare_state("sync count: join by SYNC");
    open_group(3, 0, 1'b1);
    send_seg(3, 'h41);
    await_stamp(3, segs_sent + ctls_sent, 'h42, "sync count: join by DATA");
    compare_state("sync count: join by DATA");
  endtask

  // Closes a group, waits for the disable to complete and opens it again.
  task automatic restart_group(input int g, input int start);
    int limit;
    close_group(g);
    limit = 0;
    while (!disable_done[g] && (limit < 200)) begin
      step(1);
      limit++;
    end
    check(disable_done[g], $sformatf("group %0d closed", g));
    open_group(g, start);
  endtask

  // OLD RUN'S SYNC AFTER SIXTEEN RESTARTS
  // Host memory takes no job, so group 3's sweep stalls on its LOST records
  // and group 2's old SYNC waits behind group 3's segment while group 2 is
  // restarted sixteen times, which brings its epoch round to the SYNC's.
  task automatic test_epoch_wrap();
    int syncs_before;
    int lost_before;
    reset_all();
    open_group(2, 1000);
    open_group(3, 5000);
    for (int psn = 1000; psn < 1040; psn++) begin
      send_seg(2, psn);
    end
    send_seg(3, 5000);
    compare_state("epoch wrap: groups open");
    place_ready_percent = 0;
    send_seg(3, 8000);
    send_ctl(2, OP_SYNC, 3000);
    step(300);
    check(groups_sweeping(3) && ctl_valid && !ctl_ready, "epoch wrap: SYNC waits behind a stalled sweep");
    for (int restart = 0; restart < 16; restart++) begin
      restart_group(2, 1000);
    end
    check(int'(seg_epoch[2]) == (m_epoch[2] % (1 << EPOCH_W)) && (m_epoch[2] == 16),
          "epoch wrap: group 2's epoch back at the SYNC's");
    syncs_before = sync_seen[2];
    lost_before  = lost_group_seen[2];
    place_ready_percent = 70;
    compare_state("epoch wrap: old run's SYNC after the restarts");
    check(sync_seen[2] == syncs_before, "epoch wrap: SYNC of the old run discarded");
    check(lost_group_seen[2] == lost_before, $sformatf("epoch wrap: %0d LOST records of group 2",
                                                       lost_group_seen[2] - lost_before));
    check(int'(regs_base[2]) == 1000 && int'(highest[2]) == 999, $sformatf(
          "epoch wrap: base %0d and highest %0d, expected 1000 and 999", regs_base[2], highest[2]));
    send_seg(2, 1000);
    compare_state("epoch wrap: new run");
    check(recorded.exists(key(2, 1000)) && !lost_recorded.exists(key(2, 1000)),
          "epoch wrap: DATA 1000 of the new run placed");
  endtask

  // OLD RUN'S LOST REQUEST AFTER SIXTEEN RESTARTS
  // Group 2's released CONFIRM leaves a LOST request behind group 3's, which
  // host memory does not take, while group 2 is restarted sixteen times.
  task automatic test_lost_wrap();
    int lost_before;
    reset_all();
    open_group(2, 1000);
    open_group(3, 5000);
    send_seg(2, 1000);
    send_seg(2, 1003);
    send_seg(3, 5000);
    send_seg(3, 5005);
    compare_state("lost wrap: groups open");
    place_ready_percent = 0;
    step(2);
    send_ctl(3, OP_CONFIRM, 4992, 64'h1E00, 1'b1);
    send_ctl(2, OP_CONFIRM, 960, 64'h3 << 41, 1'b1);
    step(100);
    check(u_dut.u_place.lost_valid_q && (int'(u_dut.u_place.lost_q.group) == 3)
          && (u_dut.place_pipe_lost_count == 1), "lost wrap: group 2's request waits behind group 3's");
    for (int restart = 0; restart < 16; restart++) begin
      restart_group(2, 1000);
    end
    lost_before = lost_group_seen[2];
    place_ready_percent = 70;
    compare_state("lost wrap: old run's LOST request after the restarts");
    check(lost_group_seen[2] == lost_before, $sformatf("lost wrap: %0d LOST records of group 2's old run",
                                                       lost_group_seen[2] - lost_before));
    for (int psn = 1000; psn < 1004; psn++) begin
      send_seg(2, psn);
    end
    compare_state("lost wrap: new run");
  endtask

  // OLD RUN'S PLACEMENT AFTER SIXTEEN RESTARTS
  // Group 2's placement waits behind group 3's, which host memory does not
  // take, while group 2 is closed and opened sixteen times without waiting
  // for the disable to complete.
  task automatic test_place_wrap();
    int placed_before;
    reset_all();
    open_group(2, 1000);
    open_group(3, 5000);
    send_seg(2, 1000);
    send_seg(3, 5000);
    compare_state("place wrap: groups open");
    place_ready_percent = 0;
    step(2);
    send_seg(3, 5001);
    send_seg(3, 5002);
    send_seg(2, 1001);
    step(100);
    check(place_valid && (int'(place.group) == 3) && (u_dut.place_pipe_count == 2),
          "place wrap: group 2's placement waits behind group 3's");
    for (int restart = 0; restart < 16; restart++) begin
      close_group(2);
      open_group(2, 1000);
    end
    placed_before = ok_group_seen[2];
    place_ready_percent = 70;
    compare_state("place wrap: old run's placement after the restarts");
    check(ok_group_seen[2] == placed_before, $sformatf("place wrap: %0d placements of group 2's old run",
                                                       ok_group_seen[2] - placed_before));
    send_seg(2, 1000);
    send_seg(2, 1001);
    compare_state("place wrap: new run");
  endtask

  // OLD RUN'S NACK AFTER SIXTEEN RESTARTS
  // The aggregator takes no NACK, so group 4's NACK waits at the head of the
  // NACK queue with group 5's behind it, while group 4 is restarted sixteen
  // times. Only group 5's NACK may leave.
  task automatic test_nack_wrap();
    int logged_before;
    int old_nacks;
    reset_all();
    open_group(4, 2048);
    open_group(5, 6016);
    for (int psn = 2048; psn < 2112; psn++) begin
      if (psn != 2058) begin
        send_seg(4, psn);
      end
    end
    for (int psn = 6016; psn < 6080; psn++) begin
      if (psn != 6030) begin
        send_seg(5, psn);
      end
    end
    settle();
    wait_armed(4, block_idx(psn_t'(2048)));
    wait_armed(5, block_idx(psn_t'(6016)));
    compare_state("nack wrap: groups open");
    nack_ready_percent = 0;
    step(2);
    fire(4, block_idx(psn_t'(2048)));
    step(20);
    fire(5, block_idx(psn_t'(6016)));
    step(50);
    check(nack_valid && (int'(nack.group) == 4) && (u_dut.nack_count == 2),
          "nack wrap: group 4's NACK waits ahead of group 5's");
    logged_before = nack_log.size();
    for (int restart = 0; restart < 16; restart++) begin
      restart_group(4, 2048);
    end
    nack_ready_percent = 70;
    compare_state("nack wrap: old run's NACK after the restarts");
    old_nacks = 0;
    for (int i = logged_before; i < nack_log.size(); i++) begin
      old_nacks += int'(nack_log[i].group == 4);
    end
    check(old_nacks == 0, $sformatf("nack wrap: %0d NACKs of group 4's old run", old_nacks));
    check(nack_log.size() == logged_before + 1, "nack wrap: group 5's NACK sent");
  endtask

  // OLD RUN'S JOBS AND NACKS AFTER A QUICK REOPEN
  // Group 2 is enabled again by the register write after the disable, two
  // cycles later, before the tracker has handled the close. The host DMA
  // drops a job of group 2 offered up to that cycle, and the aggregator a
  // NACK taken up to it, so the old run must offer nothing later. The epoch
  // that the frame receiver and the aggregator mark against moves in the
  // cycle after the disable.
  task automatic test_reopen();
    epoch_t epoch_before;
    int     closes_before;
    int     limit;
    reset_all();
    open_group(2, 1024);
    open_group(3, 5000);
    send_seg(2, 1024);
    send_seg(3, 5000);
    compare_state("reopen: groups open");

    // Placements behind another group's
    place_ready_percent = 0;
    step(2);
    send_seg(3, 5001);
    send_seg(2, 1025);
    send_seg(2, 1026);
    step(100);
    check(place_valid && (int'(place.group) == 3) && (u_dut.place_pipe_count == 2),
          "reopen: group 2's placements wait behind group 3's");
    epoch_before = seg_epoch[2];
    place_ready_percent = 100;
    close_pulse(2);
    check(seg_epoch[2] != epoch_before, "reopen: epoch moved in the cycle after the disable");
    step(1);
    open_group(2, 1024);
    place_ready_percent = 70;
    compare_state("reopen: old run's placements");
    check(taken_since_open[2] == 0, $sformatf("reopen: %0d placements of group 2's old run after the enable",
                                              taken_since_open[2]));

    // NACK held by the aggregator
    for (int psn = 1024; psn < 1088; psn++) begin
      if (psn != 1030) begin
        send_seg(2, psn);
      end
    end
    settle();
    wait_armed(2, block_idx(psn_t'(1024)));
    compare_state("reopen: gap armed");
    nack_ready_percent = 0;
    step(2);
    fire(2, block_idx(psn_t'(1024)));
    limit = 0;
    while (!nack_valid && (limit < 100)) begin
      step(1);
      limit++;
    end
    check(nack_valid && (int'(nack.group) == 2), "reopen: group 2's NACK waits");
    close_pulse(2);
    step(1);
    nack_ready_percent = 100;
    open_group(2, 1024);
    nack_ready_percent = 70;
    compare_state("reopen: old run's NACK");
    check(taken_since_open[2] == 0, $sformatf("reopen: %0d NACKs of group 2's old run after the enable",
                                              taken_since_open[2]));
    send_seg(2, 1024);
    compare_state("reopen: new run");

    // Sixteen restarts, one register write every two cycles, so that closes
    // wait together and the tracker handles them as one
    place_ready_percent = 0;
    step(2);
    send_seg(3, 5002);
    send_seg(2, 1025);
    send_seg(2, 1026);
    step(100);
    check(place_valid && (int'(place.group) == 3) && (u_dut.place_pipe_count == 2),
          "reopen: group 2's placements wait behind group 3's again");
    epoch_before = seg_epoch[2];
    closes_before = closes_handled[2];
    place_ready_percent = 100;
    for (int restart = 0; restart < 16; restart++) begin
      close_pulse(2);
      step(1);
      open_group(2, 1024, 1'b0, 12, 1);
    end
    check(seg_epoch[2] == epoch_before, "reopen: run count back at the old run's after sixteen disables");
    place_ready_percent = 70;
    compare_state("reopen: old run's placements after the restarts");
    check(closes_handled[2] - closes_before < 16, $sformatf("reopen: %0d closes handled for sixteen disables",
                                                           closes_handled[2] - closes_before));
    check(taken_since_open[2] == 0, $sformatf("reopen: %0d placements of group 2's old run after the restarts",
                                              taken_since_open[2]));
    send_seg(2, 1024);
    compare_state("reopen: run after the restarts");
    check(taken_since_open[2] == 1, "reopen: DATA 1024 of the last run placed");
  endtask

  task automatic run_test(input string name);
    case (name)
      "pipeline_gaps": test_pipeline_gaps();
      "sweep_queued": test_sweep_queued();
      "arrival_order": test_arrival_order();
      "done_flood": test_done_flood();
      "stale_control": test_stale_control();
      "seg_count": test_seg_count();
      "sync_count": test_sync_count();
      "epoch_wrap": test_epoch_wrap();
      "lost_wrap": test_lost_wrap();
      "place_wrap": test_place_wrap();
      "nack_wrap": test_nack_wrap();
      "reopen": test_reopen();
      "duplicates": test_duplicates();
      "window": test_window();
      "wrap": test_wrap();
      "join": test_join();
      "ring": test_ring();
      "confirm": test_confirm();
      "expiry_repair": test_expiry_repair();
      "close": test_close();
      "stale_segment": test_stale_segment();
      "random": begin
        test_random(3000, 0);
        test_random(3000, 60);
      end
      "reset": test_reset();
      "first_cycle": test_first_cycle();
      "outage": test_outage();
      "paused": test_paused();
      "sync_outage": test_sync_outage();
      "sweep_once": test_sweep_once();
      default: test_released_limit();
    endcase
  endtask

  task automatic run_tests(input string name);
    string names[$] = '{
        "duplicates",
        "window",
        "wrap",
        "join",
        "ring",
        "confirm",
        "expiry_repair",
        "close",
        "stale_segment",
        "random",
        "reset",
        "first_cycle",
        "outage",
        "paused",
        "sync_outage",
        "released_limit",
        "sweep_once"
    };
    bit known;
    known = name == "all";
    // Run by name only
    if (name inside {"pipeline_gaps", "sweep_queued", "arrival_order", "done_flood", "stale_control", "seg_count",
                     "sync_count", "epoch_wrap", "lost_wrap", "place_wrap", "nack_wrap", "reopen"}) begin
      known = 1'b1;
      run_test(name);
    end
    foreach (names[i]) begin
      if ((name == "all") || (name == names[i])) begin
        known = 1'b1;
        run_test(names[i]);
      end
    end
    check(known, $sformatf("test %s exists", name));
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = SEED;
    end
    void'($urandom(seed));
    // A falling reset before the first edge clears every checker's enable.
    rst_n = 1'b1;
    #1;
    rst_n                 = 1'b0;
    passed                = 0;
    failed                = 0;
    cycle                 = 0;
    seg_release           = 0;
    ctl_release           = 0;
    slipped               = 0;
    nacks_seen            = 0;
    seg_gap               = 0;
    place_ready_percent   = 70;
    nack_ready_percent    = 70;
    done_latency          = 30;
    seg_valid             = 1'b0;
    ctl_valid             = 1'b0;
    exp_valid             = 1'b0;
    done_valid            = 1'b0;
    error_valid           = 1'b0;
    error_group           = '0;
    place_ready           = 1'b0;
    nack_ready            = 1'b0;
    cmd_ready             = 1'b0;
    slot_now              = '0;
    seg                   = '0;
    ctl                   = '0;
    exp                   = '0;
    done                  = '0;
    gcfg                  = '0;
    gcfg.supp_interval_us = 8'd16;
    gcfg.retry_us         = 8'd80;
    gcfg.node_ip          = 32'h0A00_1234;
    grp_cfg               = '0;
    grp_ctl               = '0;
    for (int i = 0; i < STATS; i++) begin
      stat_expected[i] = 0;
      stat_seen[i]     = 0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      data_expected[g] = 0;
      data_seen[g]     = 0;
      sync_expected[g] = 0;
      sync_seen[g]     = 0;
    end

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "all";
    end
    run_tests(test_name);

    $display("NACKs %0d, LOST records %0d, duplicates %0d, beyond the window %0d, ring full %0d",
             nacks_seen, stat_seen[ST_LOST], stat_seen[ST_DUPLICATE], stat_seen[ST_OUT_OF_WINDOW],
             stat_seen[ST_RING_FULL]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

  // The wheel pointer moves on its own, so arms land at varying slots.
  initial begin
    forever begin
      step($urandom_range(5, 40));
      slot_now = slot_now + 1'b1;
    end
  end

endmodule
