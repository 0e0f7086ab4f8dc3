// Unit test of the aggregator against a transaction model of its groups.
module tb_aggr_bench;
  import sal_pkg::*;

  // The microsecond tick comes every 16 cycles instead of 96 to keep the runs short.
  localparam int TICK_CYCLES = 16;
  localparam int TOL_TICKS = 2;  // timer triggers may land this many ticks either side
  localparam int LAT_CYCLES = 64;  // age of the minimum that an upstream ACK may carry
  localparam int DUE_CYCLES = 192;  // unstalled cycles within which a due ACK must leave
  localparam int NACK_LAT_TICKS = 4;  // decision time of a NACK after it is taken
  localparam int PRESENT_TICKS = 3;  // NACK bits are chosen this long before they are taken
  localparam int SYNC_WINDOW = 256;
  localparam int RSP_TIMEOUT = 2000;
  localparam int INIT_LIMIT = 300;
  localparam int DECIDE_TIMEOUT = 4000;
  localparam int NACK_SETTLE_CYCLES = 48;
  localparam int QUIET_CYCLES = 64;
  localparam int VALUES = CHILDREN + 1;
  localparam int PORT_OWN = 0;
  localparam int PORT_CHILD = 1;
  localparam int ERRORS_SHOWN = 60;
  localparam int ERRORS_FATAL = 200;  // the run stops at this many failed checks
  localparam int WATCHDOG_CYCLES = 400_000;  // over twice the longest passing run
  localparam int PIPE_CYCLES = 8;  // a child report reaches the minimum within this many cycles
  localparam int NEVER = -1_000_000;

  typedef bit [PSN_W-1:0] seq_t;

  typedef struct packed {
    int                           count;
    logic [VALUES-1:0][PSN_W-1:0] value;
  } vset_t;

  typedef struct packed {
    int    cycle;
    vset_t values;
  } snap_t;

  typedef struct {
    bit      child;
    int      group;
    seq_t    base;
    bitmap_t must;
    bitmap_t may;
    int      tick;
  } nack_exp_t;

  typedef struct {
    int   cycle;
    int   tick;
    seq_t psn;
    bit   partial;
  } ack_seen_t;

  typedef struct {
    int      cycle;
    int      tick;
    int      group;
    seq_t    base;
    bitmap_t bitmap;
    int      port;
  } nack_seen_t;

  typedef struct {
    ctl_evt_t evt;
    int       delay;  // cycles after the previous frame was offered
    int       stamp;  // frames queued to the tracker before the frame
  } rx_item_t;

  typedef struct {
    int   group;
    seq_t high;
    bit   last;
    bit   sync;   // a SYNC, which raises h without a DATA
    bit   joins;  // sets a joining group's base, whose first own ACK is own
    seq_t own;
    int   index;  // place in the stream of frames to the tracker
    bit   stale;  // its group's epoch stepped while it was queued
  } data_item_t;

  typedef struct {
    bit  write;
    int  index;
    ip_t data;
  } sw_op_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic tick_us;
  gcfg_t gcfg;
  grp_ctl_t [GROUPS-1:0] grp_ctl;
  logic [GROUPS-1:0] grp_open;
  logic [GROUPS-1:0] grp_close;
  logic init_done;
  logic rx_valid;
  ctl_evt_t rx_ctl;
  logic rx_ready;
  logic own_ack_valid;
  group_psn_t own_ack;
  logic own_nack_valid;
  nack_t own_nack;
  logic own_nack_ready;
  psn_t [GROUPS-1:0] highest;
  epoch_t [GROUPS-1:0] epoch;
  logic data_valid;
  group_t data_group;
  logic data_last;
  logic sync_valid;
  group_t sync_group;
  logic tx_valid;
  tx_ctl_t tx_ctl;
  logic tx_ready;
  logic req_valid;
  logic req_write;
  logic [11:0] req_addr;
  logic [APB_DATA_W-1:0] req_wdata;
  logic rsp_valid;
  logic [APB_DATA_W-1:0] rsp_data;
  psn_t [GROUPS-1:0] reported;
  logic [STATS-1:0] stat;
  logic [IRQ_CAUSES-1:0] irq;

  // Loop bounds are variables so that the simulator keeps the model loops
  // rolled instead of copying their bodies.
  int group_count;
  int child_count;
  int bit_count;
  int stat_count;
  int irq_count;
  int block_count;

  // MODEL: TIME
  int cycle;
  int now_tick;

  // MODEL: GROUPS
  bit m_open[GROUPS];
  bit m_join[GROUPS];
  bit [CHILDREN-1:0] m_mask[GROUPS];
  int m_open_tick[GROUPS];
  bit m_own_known[GROUPS];
  seq_t m_own[GROUPS];
  seq_t m_r[GROUPS];
  bit m_gate[GROUPS];
  int m_gate_tick[GROUPS];
  int m_ack_tick[GROUPS];  // last upstream ACK, or the enable
  int m_ack_cycle[GROUPS];
  bit m_acked[GROUPS];  // an ACK went up since the enable
  int m_data_tick[GROUPS];
  bit m_data_last[GROUPS];
  int m_justified[GROUPS];  // last cycle in which a send rule held
  int m_due[GROUPS];
  int m_sync_owed[GROUPS][$];
  int m_sync_age[GROUPS];
  int m_sync_credit[GROUPS][$];
  snap_t m_hist[GROUPS][$];
  vset_t m_values[GROUPS];
  int m_hist_floor[GROUPS];
  int m_close_cycle[GROUPS];
  bit m_flag[GROUPS];  // PARTIAL as the rules give it now
  int m_flag_cycle[GROUPS];  // last change of m_flag

  // MODEL: CHILDREN
  seq_t m_ack[GROUPS][CHILDREN];
  bit m_alive[GROUPS][CHILDREN];
  bit m_known[GROUPS][CHILDREN];
  int m_heard[GROUPS][CHILDREN];
  bit m_broken[GROUPS][CHILDREN];  // liveness rule lapsed while silent
  bit m_held_rule[GROUPS][CHILDREN];  // liveness rule held while silent
  bit m_last_ack[GROUPS][CHILDREN];  // the last frame taken was an ACK
  bit m_waiting[GROUPS][CHILDREN];  // readmitted behind the reported value
  bit m_was_counted[GROUPS][CHILDREN];  // before the last change of the child
  seq_t m_was_ack[GROUPS][CHILDREN];
  int m_change_cycle[GROUPS][CHILDREN];
  bit m_partial[GROUPS][CHILDREN];  // last ACK taken carried PARTIAL
  int m_drop_tick[GROUPS][CHILDREN];
  ip_t m_ip[GROUPS][CHILDREN];

  // MODEL: NACK FILTER
  int m_fwd[GROUPS][seq_t];
  int m_pend[GROUPS][seq_t];
  nack_exp_t m_nack_exp[GROUPS][$];
  int nack_last_port;
  bit nack_free;  // frames are logged instead of predicted
  int free_nacks;
  nack_seen_t nack_log[$];

  // MODEL: COUNTERS
  int m_stat[STATS];
  int seen_stat[STATS];
  int m_irq_drop;
  int seen_irq[IRQ_CAUSES];

  // STIMULUS STATE
  rx_item_t rx_queue[$];
  int rx_stamp;  // stamp of the frame now offered
  int rx_offer_cycle;
  // The data queue stands for the tracker's segment and control queues. A
  // DATA or SYNC counts as queued when it is pushed and as taken when it
  // reaches the ports, and the tracker leaves seg_keep of them queued, as it
  // does while placement has no room. A frame that sets a joining group's
  // base holds the count until the group's first own ACK is out.
  int seg_queued;
  int seg_taken;
  int seg_keep;
  int count_hold;
  seg_seq_t seg_taken_count;
  bit join_owed[GROUPS];  // a joining frame was taken, its own ACK not yet out
  seq_t join_value[GROUPS];
  bit rx_accepted;
  nack_t own_nack_queue[$];
  bit own_nack_accepted;
  group_psn_t own_ack_queue[$];
  data_item_t data_queue[$];
  int sync_queue[$];
  seq_t hold_psn;  // stored ACK of the child that holds the up queue
  sw_op_t sw_queue[$];
  sw_op_t sw_current;
  bit sw_waiting;
  int sw_issue_cycle;
  ip_t sw_expect;
  int sw_done;
  int sw_rsp_cycle;
  bit open_req[GROUPS];
  bit close_req[GROUPS];
  bit enable_next[GROUPS];
  bit disable_next[GROUPS];
  bit stop_next[GROUPS];  // the tracker stops the group, which stays enabled
  bit started;
  bit trace;
  int tx_ready_percent;
  int rx_gap_percent;
  bit tx_valid_prev;
  int tx_load_cycle;  // cycle in which the frame now offered was loaded
  bit tx_ready_prev;
  bit tx_blocked;
  tx_ctl_t tx_ctl_prev;
  int nack_quiet[2];  // unstalled cycles since each port took a NACK

  // STIMULUS WORLD
  seq_t w_src[GROUPS];  // next PSN of the source
  seq_t w_high[GROUPS];
  seq_t w_own[GROUPS];
  seq_t w_ack[GROUPS][CHILDREN];
  bit w_partial[GROUPS][CHILDREN];  // the child's ACKs carry PARTIAL
  bit chatty[GROUPS][CHILDREN];
  bit refresh_queued[GROUPS][CHILDREN];
  int report_tick[GROUPS][CHILDREN];
  int base_tick[GROUPS];
  seq_t base_psn[GROUPS];
  int pause_until[GROUPS];
  int sync_tick[GROUPS];
  int alias_tick[GROUPS][WINDOW_BLOCKS];
  int active[$];  // groups that random steps pick from
  seq_t alias_base[GROUPS][WINDOW_BLOCKS];

  // TRACE
  group_t traced_group;
  logic [CHILDREN-1:0] traced_drops;
  logic [CHILDREN-1:0] traced_child;

  // RESULTS
  int unsigned passed;
  int unsigned failed;
  int unsigned acks_seen;
  int unsigned nacks_seen;
  int unsigned frames_sent;
  int unsigned sync_answers;
  ack_seen_t ack_log[GROUPS][$];

  sal_aggr u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tick_us              (tick_us),
      .regs_aggr_gcfg       (gcfg),
      .regs_aggr_grp_ctl    (grp_ctl),
      .regs_aggr_grp_open   (grp_open),
      .regs_aggr_grp_close  (grp_close),
      .aggr_init_done       (init_done),
      .rx_aggr_ctl_valid    (rx_valid),
      .rx_aggr_ctl          (rx_ctl),
      .aggr_rx_ctl_ready    (rx_ready),
      .track_aggr_ack_valid (own_ack_valid),
      .track_aggr_ack       (own_ack),
      .track_aggr_nack_valid(own_nack_valid),
      .track_aggr_nack      (own_nack),
      .aggr_track_nack_ready(own_nack_ready),
      .track_aggr_highest   (highest),
      .track_aggr_data_valid(data_valid),
      .track_aggr_data_group(data_group),
      .track_aggr_data_last (data_last),
      .track_aggr_sync_valid(sync_valid),
      .track_aggr_sync_group(sync_group),
      .track_aggr_seg_seq   (seg_taken_count),
      .rx_aggr_seg_seq      (seg_seq_t'(seg_queued)),
      .track_aggr_epoch     (epoch),
      .aggr_tx_ctl_valid    (tx_valid),
      .aggr_tx_ctl          (tx_ctl),
      .tx_aggr_ctl_ready    (tx_ready),
      .regs_aggr_req_valid  (req_valid),
      .regs_aggr_req_write  (req_write),
      .regs_aggr_req_addr   (req_addr),
      .regs_aggr_req_wdata  (req_wdata),
      .aggr_regs_rsp_valid  (rsp_valid),
      .aggr_regs_rsp_data   (rsp_data),
      .aggr_regs_reported   (reported),
      .aggr_regs_stat       (stat),
      .aggr_regs_irq        (irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CHECKS
  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= ERRORS_SHOWN) $display("ERROR %s (cycle %0d, tick %0d)", what, cycle, now_tick);
      if (failed >= ERRORS_FATAL) begin
        $display("ERROR stopped after %0d failed checks (%0d passed)", failed, passed);
        $fatal(1, "TEST FAILED");
      end
    end
  endfunction

  // WATCHDOG
  // The limit counts clock cycles, so a run that hangs fails here instead of
  // at the wall-clock limit. +WATCHDOG=<cycles> sets another limit.
  initial begin
    int limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = WATCHDOG_CYCLES;
    repeat (limit) @(posedge clk);
    $display("ERROR watchdog: the test did not end within %0d cycles (cycle %0d, tick %0d)", limit,
             cycle, now_tick);
    $fatal(1, "TEST FAILED");
  end

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return (high <= low) ? low : int'($urandom_range(high, low));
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

  function automatic seq_t lesser(input seq_t a, input seq_t b);
    return earlier(b, a) ? b : a;
  endfunction

  function automatic int distance(input seq_t from, input seq_t to);
    seq_t diff;
    diff = to - from;
    return int'(diff);
  endfunction

  // TIMING PARAMETERS
  function automatic int interval();
    return int'(gcfg.ack_interval_us);
  endfunction

  function automatic int quiet_time();
    return int'(gcfg.ack_quiet_us);
  endfunction

  function automatic int limit();
    return int'(gcfg.missed_limit);
  endfunction

  function automatic int holdoff();
    return int'(gcfg.holdoff_us);
  endfunction

  function automatic int gate_ticks();
    return limit() * interval();
  endfunction

  function automatic ip_t child_ip(input int g, input int c);
    return ip_t'(32'h0A00_0000 | (g << 8) | (c + 1));
  endfunction

  // MODEL: CHILD STATE
  // An alive child that was silent for MISSED_LIMIT intervals may be dropped
  // at the next interval boundary, whose phase the rules leave open. A child
  // for which the liveness rule never held while silent is never dropped.
  function automatic bit uncertain(input int g, input int c);
    int silent;
    if (!m_alive[g][c] || !m_known[g][c] || !m_held_rule[g][c]) return 1'b0;
    silent = now_tick - m_heard[g][c];
    return silent >= gate_ticks() - TOL_TICKS;
  endfunction

  function automatic bit gate_band(input int g);
    return !m_gate[g] && now_tick - m_open_tick[g] >= gate_ticks() - TOL_TICKS;
  endfunction

  function automatic bit gate_maybe(input int g);
    return m_gate[g] || gate_band(g);
  endfunction

  function automatic int uncertain_drops(input int g);
    int count;
    count = 0;
    if (!m_open[g]) return 0;
    for (int c = 0; c < child_count; c++) begin
      if (uncertain(g, c)) count++;
      if (gate_band(g) && m_mask[g][c] && m_alive[g][c] && !m_known[g][c]) count++;
    end
    return count;
  endfunction

  function automatic bit group_uncertain(input int g);
    return uncertain_drops(g) != 0;
  endfunction

  function automatic bit liveness_rule(input int g, input int c);
    seq_t next_high;
    next_high = seq_t'(highest[g]) + 1'b1;
    return m_own_known[g] && earlier(m_own[g], next_high) && earlier(m_ack[g][c], next_high);
  endfunction

  // Subtree minimum over the own value and the alive children, plus the
  // lower values that children with an undecided drop could still give.
  function automatic bit counted(input int g, input int c);
    return m_alive[g][c] && m_known[g][c] && !m_waiting[g][c];
  endfunction

  function automatic bit lagging(input int g, input int c);
    return cycle - m_change_cycle[g][c] <= PIPE_CYCLES;
  endfunction

  // Notes the child's state before a change, which the node may still show
  // for PIPE_CYCLES.
  function automatic void note_change(input int g, input int c);
    if (lagging(g, c)) return;
    m_was_counted[g][c] = counted(g, c);
    m_was_ack[g][c] = m_ack[g][c];
    m_change_cycle[g][c] = cycle;
  endfunction

  function automatic void add_value(inout vset_t values, input seq_t value);
    for (int k = 0; k < values.count; k++) begin
      if (values.value[k] == value) return;
    end
    if (values.count < VALUES) begin
      values.value[values.count] = value;
      values.count++;
    end
  endfunction

  function automatic vset_t values_of(input int g);
    vset_t values;
    seq_t  minimum;
    seq_t  mixed;
    bit    listed;
    int    recent[$];
    values = '0;
    if (!m_open[g] || !m_own_known[g]) return values;
    minimum = m_own[g];
    for (int c = 0; c < child_count; c++) begin
      if (counted(g, c) && !uncertain(g, c)) minimum = lesser(minimum, m_ack[g][c]);
      if (lagging(g, c) && recent.size() < 3) recent.push_back(c);
    end
    values.count = 1;
    values.value[0] = minimum;

    // Children whose last change may not have reached the minimum yet
    for (int combo = 1; combo < (1 << recent.size()); combo++) begin
      mixed = m_own[g];
      for (int c = 0; c < child_count; c++) begin
        bit old_state;
        old_state = 1'b0;
        for (int k = 0; k < recent.size(); k++) begin
          if (recent[k] == c && combo[k]) old_state = 1'b1;
        end
        if (old_state) begin
          if (m_was_counted[g][c]) mixed = lesser(mixed, m_was_ack[g][c]);
        end else if (counted(g, c) && !uncertain(g, c)) begin
          mixed = lesser(mixed, m_ack[g][c]);
        end
      end
      add_value(values, mixed);
    end
    for (int c = 0; c < child_count; c++) begin
      if (!uncertain(g, c) || m_waiting[g][c] || !earlier(m_ack[g][c], minimum)) continue;
      listed = 1'b0;
      for (int k = 0; k < values.count; k++) begin
        if (values.value[k] == m_ack[g][c]) listed = 1'b1;
      end
      if (!listed) begin
        values.value[values.count] = m_ack[g][c];
        values.count++;
      end
    end
    return values;
  endfunction

  function automatic seq_t model_min(input int g);
    vset_t values;
    values = values_of(g);
    return values.value[0];
  endfunction

  // PARTIAL while an input is dropped, a readmitted child is behind the
  // reported value, or a child's last ACK carried PARTIAL.
  function automatic bit model_partial(input int g);
    for (int c = 0; c < child_count; c++) begin
      if (!m_mask[g][c]) continue;
      if (!m_alive[g][c]) return 1'b1;
      if (m_known[g][c] && (m_waiting[g][c] || m_partial[g][c])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drop_child(input int g, input int c);
    if (trace) $display("trace %0d/%0d: model drops child %0d of group %0d", cycle, now_tick, c, g);
    m_alive[g][c] = 1'b0;
    m_drop_tick[g][c] = now_tick;
    m_stat[ST_CHILD_DROP]++;
    m_irq_drop++;
  endfunction

  function automatic void open_gate_if_reported(input int g);
    if (m_gate[g] || !m_own_known[g]) return;
    for (int c = 0; c < child_count; c++) begin
      if (m_mask[g][c] && m_alive[g][c] && !m_known[g][c]) return;
    end
    m_gate[g] = 1'b1;
    m_gate_tick[g] = now_tick;
  endfunction

  // MODEL: GROUP ENABLE
  function automatic void model_open(input int g);
    if (trace)
      $display(
          "trace %0d/%0d: open group %0d start %06h mask %02h join %0d",
          cycle,
          now_tick,
          g,
          grp_ctl[g].start_psn,
          grp_ctl[g].child_mask,
          grp_ctl[g].join_mode
      );
    m_open[g] = 1'b1;
    m_join[g] = grp_ctl[g].join_mode;
    m_mask[g] = grp_ctl[g].child_mask;
    m_open_tick[g] = now_tick;
    m_own_known[g] = !grp_ctl[g].join_mode;
    m_own[g] = seq_t'(grp_ctl[g].start_psn);
    m_r[g] = seq_t'(grp_ctl[g].start_psn);
    m_gate[g] = 1'b0;
    m_gate_tick[g] = now_tick;
    m_ack_tick[g] = now_tick;
    m_ack_cycle[g] = cycle;
    m_acked[g] = 1'b0;
    m_data_tick[g] = now_tick;
    m_data_last[g] = 1'b0;
    m_justified[g] = NEVER;
    m_due[g] = 0;
    m_sync_owed[g].delete();
    m_sync_age[g] = 0;
    m_sync_credit[g].delete();
    m_hist[g].delete();
    m_values[g] = '0;
    m_hist_floor[g] = cycle;
    for (int c = 0; c < child_count; c++) begin
      m_ack[g][c] = seq_t'(grp_ctl[g].start_psn);
      m_alive[g][c] = m_mask[g][c];
      m_known[g][c] = 1'b0;
      m_heard[g][c] = now_tick;
      m_broken[g][c] = 1'b0;
      m_held_rule[g][c] = 1'b0;
      m_last_ack[g][c] = 1'b1;
      m_waiting[g][c] = 1'b0;
      m_partial[g][c] = 1'b0;
      m_change_cycle[g][c] = NEVER;
    end
    m_flag[g] = 1'b0;
    m_flag_cycle[g] = cycle;
    m_fwd[g].delete();
    m_pend[g].delete();
    check(m_nack_exp[g].size() == 0, $sformatf("NACKs of group %0d settled before it opens", g));
    m_nack_exp[g].delete();
    ack_log[g].delete();
    open_gate_if_reported(g);
  endfunction

  function automatic void model_close(input int g);
    m_open[g] = 1'b0;
    m_close_cycle[g] = cycle;
    m_nack_exp[g].delete();
  endfunction

  // TRACKER EPOCH
  // The tracker steps a group's epoch when it handles a close or stops the
  // group. Queued frames of the group are then stale: the up queue marks its
  // child frames, the offered one included, and the tracker frees its own.
  function automatic void step_epoch(input int g);
    epoch[g]++;
    foreach (rx_queue[index]) begin
      if (int'(rx_queue[index].evt.group) == g) rx_queue[index].evt.stale = 1'b1;
    end
    if (rx_valid && int'(rx_ctl.group) == g) rx_ctl.stale = 1'b1;
    foreach (data_queue[index]) begin
      if (data_queue[index].group == g) data_queue[index].stale = 1'b1;
    end
  endfunction

  function automatic bit old_report(input ctl_evt_t frame);
    return frame.stale || frame.epoch != epoch[frame.group];
  endfunction

  // MODEL: CHILD FRAMES
  // Returns whether the ACK was taken; an ignored ACK does not count as
  // hearing the child.
  // The highest PSN once the tracker has taken every segment queued before
  // a frame with the given stamp
  function automatic seq_t high_after(input int g, input int stamp);
    seq_t high;
    high = seq_t'(highest[g]);
    foreach (data_queue[index]) begin
      if (data_queue[index].index < stamp && data_queue[index].group == g && !data_queue[index].stale) begin
        high = data_queue[index].high;
      end
    end
    return high;
  endfunction

  // Whether a frame queued before the stamp sets the joining group's base
  function automatic bit joins_before(input int g, input int stamp);
    if (join_owed[g]) return 1'b1;
    foreach (data_queue[index]) begin
      if (data_queue[index].index < stamp && data_queue[index].group == g && data_queue[index].joins
          && !data_queue[index].stale) begin
        join_value[g] = data_queue[index].own;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_child_ack(input int g, input int c, input seq_t value,
                                         input bit partial, input int stamp);
    seq_t next_high;
    next_high = high_after(g, stamp) + 1'b1;
    if (m_join[g] && !m_own_known[g]) begin
      // An ACK behind the frame that sets the base is judged once the base is
      // known.
      if (!joins_before(g, stamp)) begin
        m_stat[ST_ACK_IGNORED]++;
        return 1'b0;
      end
      model_own_ack(g, join_value[g]);
    end
    if (value != next_high && !earlier(value, next_high)) begin
      m_stat[ST_ACK_IGNORED]++;
      return 1'b0;
    end
    note_change(g, c);
    if (!m_alive[g][c]) begin
      m_alive[g][c]   = 1'b1;
      m_known[g][c]   = 1'b1;
      m_ack[g][c]     = value;
      m_waiting[g][c] = earlier(value, m_r[g]);
      m_partial[g][c] = partial;
      m_stat[ST_CHILD_READMIT]++;
      if (trace)
        $display(
            "trace %0d/%0d: model readmits child %0d of group %0d at %06h%s",
            cycle,
            now_tick,
            c,
            g,
            value,
            m_waiting[g][c] ? " behind the reported value" : ""
        );
      return 1'b1;
    end
    if (!m_known[g][c]) begin
      // First report since the enable: up to one window behind.
      if (earlier(value, m_r[g]) && distance(value, m_r[g]) > WINDOW_PSNS) begin
        m_stat[ST_ACK_IGNORED]++;
        return 1'b0;
      end
      note_change(g, c);
      m_ack[g][c]     = value;
      m_known[g][c]   = 1'b1;
      m_waiting[g][c] = 1'b0;
      m_partial[g][c] = partial;
      open_gate_if_reported(g);
      return 1'b1;
    end
    if (earlier(value, m_ack[g][c])) begin
      m_stat[ST_ACK_IGNORED]++;
      return 1'b0;
    end
    note_change(g, c);
    m_ack[g][c] = value;
    m_partial[g][c] = partial;
    if (m_waiting[g][c] && !earlier(value, m_r[g])) m_waiting[g][c] = 1'b0;
    return 1'b1;
  endfunction

  function automatic void model_child_frame(input ctl_evt_t frame, input int stamp);
    int g;
    int c;
    g = int'(frame.group);
    c = int'(frame.child);
    if (trace) begin
      $display("trace %0d/%0d: child %0d of group %0d %s psn %06h from %08h", cycle, now_tick, c,
               g, frame.opcode == OP_ACK ? "ACK" : "NACK", frame.psn, frame.src_ip);
    end
    // A report queued before an epoch step of its group has no effect at all
    if (old_report(frame)) begin
      if (frame.opcode == OP_ACK) refresh_queued[g][c] = 1'b0;
      return;
    end
    if (!m_open[g]) begin
      check(1'b0, $sformatf("stimulus: child frame for closed group %0d", g));
      return;
    end
    if (!m_mask[g][c] || frame.src_ip != m_ip[g][c]) begin
      m_stat[ST_CHILD_BAD_IP]++;
      return;
    end
    check(!uncertain(g, c), $sformatf(
          "stimulus: child %0d of group %0d sent while its drop was undecided", c, g));
    check(!(gate_band(g) && m_alive[g][c] && !m_known[g][c]), $sformatf(
          "stimulus: child %0d of group %0d reported first inside the gate band", c, g));
    if (frame.opcode == OP_ACK) begin
      refresh_queued[g][c] = 1'b0;
      if (!model_child_ack(g, c, seq_t'(frame.psn), frame.flags.partial, stamp)) return;
    end
    m_heard[g][c] = now_tick;
    m_broken[g][c] = 1'b0;
    m_held_rule[g][c] = 1'b0;
    m_last_ack[g][c] = frame.opcode == OP_ACK;
    if (frame.opcode != OP_ACK) begin
      model_nack(PORT_CHILD, g, seq_t'(frame.psn), frame.bitmap);
    end
  endfunction

  function automatic void model_own_ack(input int g, input seq_t value);
    if (trace) $display("trace %0d/%0d: own ACK of group %0d psn %06h", cycle, now_tick, g, value);
    if (!m_open[g]) return;
    if (!m_own_known[g]) begin
      m_own_known[g] = 1'b1;
      m_r[g] = value;
    end
    m_own[g] = value;
    open_gate_if_reported(g);
  endfunction

  function automatic void model_sync(input int g);
    if (!m_open[g] || !m_own_known[g]) return;
    if (trace) $display("trace %0d/%0d: SYNC of group %0d", cycle, now_tick, g);
    if (gate_maybe(g)) m_sync_credit[g].push_back(cycle);
    if (m_gate[g]) m_sync_owed[g].push_back(cycle);
  endfunction

  function automatic void model_data(input int g, input bit last);
    if (!m_open[g]) return;
    if (trace)
      $display(
          "trace %0d/%0d: DATA of group %0d high %06h last %0d",
          cycle,
          now_tick,
          g,
          highest[g],
          last
      );
    m_data_tick[g] = now_tick;
    m_data_last[g] = last;
  endfunction

  // MODEL: NACK FILTER
  // A PSN forwarded at tick f is held at tick t when t - f < HOLDOFF and free
  // when t - f >= 2 HOLDOFF. Decisions land up to NACK_LAT_TICKS after the
  // NACK is taken, so PSNs between the two bounds may go either way.
  // Returns 0 held, 1 forwarded, 2 either.
  function automatic int nack_status(input int g, input seq_t psn, input int early, input int late);
    bit held;
    bit fresh;
    held  = 1'b0;
    fresh = 1'b1;
    if (m_fwd[g].exists(psn)) begin
      if (late - m_fwd[g][psn] <= holdoff() - NACK_LAT_TICKS - 1 - TOL_TICKS) held = 1'b1;
      if (early - m_fwd[g][psn] < 2 * holdoff() + NACK_LAT_TICKS + TOL_TICKS) fresh = 1'b0;
    end
    if (m_pend[g].exists(psn)) begin
      if (early - m_pend[g][psn] < 2 * holdoff() + NACK_LAT_TICKS + TOL_TICKS) fresh = 1'b0;
    end
    if (held) return 0;
    if (fresh) return 1;
    return 2;
  endfunction

  function automatic void model_nack(input int port, input int g, input seq_t base,
                                     input bitmap_t bits);
    nack_exp_t entry;
    seq_t      psn;
    int        status;
    if (base[BLOCK_SHIFT-1:0] != 0) begin
      m_stat[ST_UNALIGNED]++;
      return;
    end
    nack_last_port   = port;
    nack_quiet[port] = 0;
    if (nack_free) begin
      free_nacks++;
      return;
    end
    entry.child = port == PORT_CHILD;
    entry.group = g;
    entry.base  = base;
    entry.must  = '0;
    entry.may   = '0;
    entry.tick  = now_tick;
    for (int i = 0; i < bit_count; i++) begin
      if (!bits[i]) continue;
      psn = base + seq_t'(i);
      status = nack_status(g, psn, now_tick, now_tick);
      if (status == 1) entry.must[i] = 1'b1;
      if (status == 2) entry.may[i] = 1'b1;
    end
    for (int i = 0; i < bit_count; i++) begin
      psn = base + seq_t'(i);
      if (entry.must[i]) m_fwd[g][psn] = now_tick;
      if (entry.may[i]) m_pend[g][psn] = now_tick;
    end
    if (entry.must == '0 && entry.may == '0) begin
      m_stat[ST_NACK_ABSORBED]++;
    end else begin
      m_nack_exp[g].push_back(entry);
    end
  endfunction

  function automatic void settle_entry(input nack_exp_t entry, input bitmap_t sent);
    seq_t psn;
    for (int i = 0; i < bit_count; i++) begin
      if (!entry.may[i]) continue;
      psn = entry.base + seq_t'(i);
      if (sent[i] && (!m_fwd[entry.group].exists(
              psn
          ) || m_fwd[entry.group][psn] < entry.tick)) begin
        m_fwd[entry.group][psn] = entry.tick;
      end
      if (m_pend[entry.group].exists(psn) && m_pend[entry.group][psn] == entry.tick) begin
        m_pend[entry.group].delete(psn);
      end
    end
  endfunction

  // MODEL: TIME
  function automatic void model_tick();
    now_tick++;
    for (int g = 0; g < group_count; g++) begin
      if (!m_open[g]) continue;
      if (!m_gate[g] && now_tick - m_open_tick[g] > gate_ticks() + TOL_TICKS) begin
        for (int c = 0; c < child_count; c++) begin
          if (m_mask[g][c] && m_alive[g][c] && !m_known[g][c]) drop_child(g, c);
        end
        m_gate[g] = 1'b1;
        m_gate_tick[g] = now_tick;
      end
      for (int c = 0; c < child_count; c++) begin
        if (!m_alive[g][c] || !m_known[g][c]) continue;
        if (liveness_rule(g, c)) m_held_rule[g][c] = 1'b1;
        else m_broken[g][c] = 1'b1;
        if (!m_broken[g][c] && m_held_rule[g][c]
            && now_tick - m_heard[g][c] > (limit() + 1) * interval() + TOL_TICKS) begin
          drop_child(g, c);
        end
      end
    end
  endfunction

  // MODEL: SOFTWARE ACCESS
  function automatic void model_sw_issue(input sw_op_t op);
    int g;
    int c;
    g = op.index / CHILDREN;
    c = op.index % CHILDREN;
    sw_waiting = 1'b1;
    sw_current = op;
    sw_issue_cycle = cycle;
    if (op.write) begin
      m_ip[g][c] = op.data;
    end else begin
      sw_expect = m_ip[g][c];
    end
  endfunction

  // RESET
  function automatic void model_reset();
    for (int g = 0; g < group_count; g++) begin
      m_open[g] = 1'b0;
      m_join[g] = 1'b0;
      m_mask[g] = '0;
      m_nack_exp[g].delete();
      m_fwd[g].delete();
      m_pend[g].delete();
      m_sync_owed[g].delete();
      m_sync_credit[g].delete();
      m_hist[g].delete();
      ack_log[g].delete();
      open_req[g] = 1'b0;
      close_req[g] = 1'b0;
      enable_next[g] = 1'b0;
      disable_next[g] = 1'b0;
      stop_next[g] = 1'b0;
      base_tick[g] = NEVER;
      pause_until[g] = 0;
      sync_tick[g] = NEVER;
      for (int c = 0; c < child_count; c++) begin
        m_ip[g][c] = '0;
        m_alive[g][c] = 1'b0;
        m_known[g][c] = 1'b0;
        chatty[g][c] = 1'b0;
        refresh_queued[g][c] = 1'b0;
        report_tick[g][c] = NEVER;
      end
      for (int b = 0; b < block_count; b++) alias_tick[g][b] = NEVER;
    end
    for (int index = 0; index < stat_count; index++) begin
      m_stat[index] = 0;
      seen_stat[index] = 0;
    end
    for (int index = 0; index < irq_count; index++) seen_irq[index] = 0;
    m_irq_drop = 0;
    nack_last_port = PORT_OWN;
    nack_free = 1'b0;
    nack_quiet[PORT_OWN] = NACK_SETTLE_CYCLES;
    nack_quiet[PORT_CHILD] = NACK_SETTLE_CYCLES;
    rx_queue.delete();
    own_nack_queue.delete();
    own_ack_queue.delete();
    data_queue.delete();
    seg_queued = 0;
    seg_taken = 0;
    seg_taken_count = '0;
    seg_keep = 0;
    count_hold = 0;
    for (int g = 0; g < GROUPS; g++) join_owed[g] = 1'b0;
    rx_stamp = 0;
    sync_queue.delete();
    sw_queue.delete();
    sw_waiting = 1'b0;
    sw_rsp_cycle = 0;
    rx_accepted = 1'b0;
    own_nack_accepted = 1'b0;
    tx_valid_prev = 1'b0;
    tx_ready_prev = 1'b0;
    tx_blocked = 1'b0;
  endfunction

  // MONITOR: UPSTREAM FRAMES
  function automatic bit in_history(input int g, input seq_t psn);
    for (int index = m_hist[g].size() - 1; index >= 0; index--) begin
      for (int k = 0; k < m_hist[g][index].values.count; k++) begin
        if (seq_t'(m_hist[g][index].values.value[k]) == psn) return 1'b1;
      end
      if (m_hist[g][index].cycle <= m_hist_floor[g]) break;
    end
    return 1'b0;
  endfunction

  function automatic void take_ack(input tx_ctl_t frame);
    int        g;
    ack_seen_t seen;
    bit        justified;
    int        since;
    g = int'(frame.group);
    acks_seen++;
    seen.cycle = cycle;
    seen.tick = now_tick;
    seen.psn = seq_t'(frame.psn);
    seen.partial = frame.flags.partial;
    ack_log[g].push_back(seen);
    if (!m_open[g]) begin
      // Only a frame taken in the cycle of the close itself gets through,
      // and the frame transmitter drops that one.
      check(cycle == m_close_cycle[g] + 1, $sformatf(
            "ACK %06h of group %0d taken %0d cycles after its close",
            frame.psn,
            g,
            cycle - m_close_cycle[g] - 1
            ));
      return;
    end
    check(m_own_known[g], $sformatf("ACK %06h of group %0d before its own base", frame.psn, g));
    check(gate_maybe(g), $sformatf(
          "ACK %06h of group %0d while the restart gate is closed", frame.psn, g));
    check(in_history(g, seq_t'(frame.psn)), $sformatf(
          "ACK %06h of group %0d is no recent subtree minimum (model %06h, last sent %06h)",
          frame.psn,
          g,
          model_min(
              g
          ),
          m_r[g]
          ));

    // The next frame is loaded at the edge that takes the previous one, so
    // rules that held in the cycle before that edge still count.
    since = (cycle - LAT_CYCLES > m_ack_cycle[g] - 1) ? cycle - LAT_CYCLES : m_ack_cycle[g] - 1;
    justified = m_justified[g] >= since;
    if (!justified && m_sync_credit[g].size() != 0) begin
      void'(m_sync_credit[g].pop_front());
      justified = 1'b1;
      sync_answers++;
    end
    check(justified, $sformatf(
          "ACK %06h of group %0d with no send rule holding (last sent %06h, %0d ticks ago)",
          frame.psn,
          g,
          m_r[g],
          now_tick - m_ack_tick[g]
          ));
    check(frame.flags.reserved == '0 && !frame.flags.last && !frame.flags.released, $sformatf(
          "ACK %06h of group %0d carries flags %02h", frame.psn, g, frame.flags));
    if (cycle - m_flag_cycle[g] > LAT_CYCLES && !group_uncertain(g)) begin
      check(frame.flags.partial == m_flag[g], $sformatf(
            "ACK %06h of group %0d with PARTIAL %0d, expected %0d",
            frame.psn,
            g,
            frame.flags.partial,
            m_flag[g]
            ));
    end
    if (m_sync_owed[g].size() != 0) begin
      void'(m_sync_owed[g].pop_front());
      m_sync_age[g] = 0;
    end
    m_r[g] = seq_t'(frame.psn);
    // A child counted against an older reported value that the ACK passed
    // was still behind when the node decided, so it waits like the node does.
    for (int c = 0; c < child_count; c++) begin
      if (m_alive[g][c] && m_known[g][c] && !m_waiting[g][c] && earlier(m_ack[g][c], m_r[g])) begin
        m_waiting[g][c] = 1'b1;
      end
    end
    m_ack_tick[g] = now_tick;
    m_ack_cycle[g] = cycle;
    m_acked[g] = 1'b1;
    m_due[g] = 0;
    m_hist_floor[g] = cycle - LAT_CYCLES;
    while (m_hist[g].size() > 1 && m_hist[g][1].cycle <= m_hist_floor[g])
    void'(m_hist[g].pop_front());
  endfunction

  function automatic void take_nack(input tx_ctl_t frame);
    int         g;
    nack_exp_t  entry;
    nack_seen_t seen;
    g = int'(frame.group);
    nacks_seen++;
    if (!m_open[g]) begin
      check(cycle == m_close_cycle[g] + 1, $sformatf(
            "NACK of group %0d base %06h taken %0d cycles after its close",
            g,
            frame.psn,
            cycle - m_close_cycle[g] - 1
            ));
      return;
    end
    seen.cycle  = cycle;
    seen.tick   = now_tick;
    seen.group  = g;
    seen.base   = seq_t'(frame.psn);
    seen.bitmap = frame.bitmap;
    seen.port   = nack_last_port;
    nack_log.push_back(seen);
    if (nack_free) begin
      m_stat[ST_NACK_SENT]++;
      if (nack_last_port == PORT_CHILD) m_stat[ST_NACK_FORWARDED]++;
      return;
    end
    while (m_nack_exp[g].size() != 0) begin
      entry = m_nack_exp[g][0];
      if (entry.base == seq_t'(frame.psn) && (frame.bitmap & entry.must) == entry.must
          && (frame.bitmap & ~(entry.must | entry.may)) == '0) begin
        void'(m_nack_exp[g].pop_front());
        settle_entry(entry, frame.bitmap);
        m_stat[ST_NACK_SENT]++;
        if (entry.child) m_stat[ST_NACK_FORWARDED]++;
        return;
      end
      if (entry.must != '0) begin
        check(1'b0, $sformatf(
              "NACK of group %0d base %06h bits %016h, expected base %06h bits %016h (may %016h)",
              g,
              frame.psn,
              frame.bitmap,
              entry.base,
              entry.must,
              entry.may
              ));
        void'(m_nack_exp[g].pop_front());
        settle_entry(entry, frame.bitmap);
        m_stat[ST_NACK_SENT]++;
        if (entry.child) m_stat[ST_NACK_FORWARDED]++;
        return;
      end
      void'(m_nack_exp[g].pop_front());
      settle_entry(entry, '0);
      m_stat[ST_NACK_ABSORBED]++;
    end
    check(1'b0, $sformatf(
          "NACK of group %0d base %06h bits %016h answers no NACK", g, frame.psn, frame.bitmap));
  endfunction

  function automatic void take_frame(input tx_ctl_t frame);
    if (trace) begin
      $display("trace %0d/%0d: %s group %0d psn %06h bits %016h", cycle, now_tick,
               frame.opcode == OP_ACK ? "ACK" : "NACK", frame.group, frame.psn, frame.bitmap);
    end
    if (frame.opcode == OP_ACK) begin
      take_ack(frame);
    end else if (frame.opcode == OP_NACK) begin
      take_nack(frame);
    end else begin
      check(1'b0, $sformatf("upstream frame with opcode %0d", frame.opcode));
    end
  endfunction

  // MONITOR: SEND RULES
  // Sends are justified by any rule that held within LAT_CYCLES, with the
  // timer rules widened by TOL_TICKS. They are due once a rule holds past
  // that tolerance with every drop decided.
  function automatic void evaluate(input int g);
    vset_t values;
    snap_t snap;
    seq_t  next_high;
    seq_t  value;
    int    since;
    int    since_due;
    int    quiet_ticks;
    bit    quiet_seen;
    bit    any;
    bit    due;
    if (!m_open[g]) return;
    if (model_partial(g) != m_flag[g]) begin
      m_flag[g] = model_partial(g);
      m_flag_cycle[g] = cycle;
    end
    values = values_of(g);
    if (values != m_values[g]) begin
      snap.cycle  = cycle;
      snap.values = values;
      m_hist[g].push_back(snap);
      m_values[g] = values;
    end
    while (m_sync_credit[g].size() != 0 && cycle - m_sync_credit[g][0] > SYNC_WINDOW) begin
      void'(m_sync_credit[g].pop_front());
    end
    if (values.count == 0) begin
      m_due[g] = 0;
      return;
    end
    next_high = seq_t'(highest[g]) + 1'b1;
    // Before the first ACK there is no last ACK to time the interval from.
    since = m_acked[g] ? now_tick - m_ack_tick[g] : interval();
    since_due = now_tick - ((m_gate_tick[g] > m_ack_tick[g]) ? m_gate_tick[g] : m_ack_tick[g]);
    quiet_seen = m_data_last[g];
    quiet_ticks = now_tick - m_data_tick[g];

    any = 1'b0;
    if (gate_maybe(g)) begin
      for (int k = 0; k < values.count; k++) begin
        value = seq_t'(values.value[k]);
        if (value != m_r[g] && (floor64(
                value
            ) != floor64(
                m_r[g]
            ) || since >= interval() - TOL_TICKS ||
                (quiet_seen && quiet_ticks >= quiet_time() - TOL_TICKS))) begin
          any = 1'b1;
        end
        if (earlier(value, next_high) && since >= interval() - TOL_TICKS) any = 1'b1;
      end
    end
    if (any) m_justified[g] = cycle;

    due = 1'b0;
    if (m_gate[g] && values.count == 1 && !group_uncertain(g)) begin
      value = seq_t'(values.value[0]);
      if (value != m_r[g] && (floor64(
              value
          ) != floor64(
              m_r[g]
          ) || since_due >= interval() + TOL_TICKS ||
              (quiet_seen && quiet_ticks >= quiet_time() + TOL_TICKS))) begin
        due = 1'b1;
      end
      if (earlier(value, next_high) && since_due >= interval() + TOL_TICKS) due = 1'b1;
    end
    if (!due) begin
      m_due[g] = 0;
    end else if (!tx_blocked) begin
      m_due[g]++;
      if (m_due[g] > DUE_CYCLES) begin
        check(1'b0, $sformatf(
              "ACK %06h of group %0d due but not sent (last sent %06h, %0d ticks ago)",
              values.value[0],
              g,
              m_r[g],
              since
              ));
        m_due[g] = 0;
      end
    end

    if (m_sync_owed[g].size() != 0) begin
      if (!tx_blocked) m_sync_age[g]++;
      if (m_sync_age[g] > DUE_CYCLES) begin
        check(1'b0, $sformatf("SYNC of group %0d got no ACK", g));
        void'(m_sync_owed[g].pop_front());
        m_sync_age[g] = 0;
      end
    end
  endfunction

  // Frames are taken as the parent sees them, at the handshake.
  function automatic void monitor();
    bit taken;
    if (!rst_n) return;
    taken = tx_valid_prev && tx_ready_prev;
    tx_blocked = tx_valid_prev && !tx_ready_prev;
    if (taken) begin
      frames_sent++;
      take_frame(tx_ctl_prev);
    end
    if (tx_valid && (taken || !tx_valid_prev)) tx_load_cycle = cycle;
    if (!tx_blocked) begin
      nack_quiet[PORT_OWN]++;
      nack_quiet[PORT_CHILD]++;
    end

    if (rsp_valid) begin
      check(sw_waiting, "software response without a request");
      if (sw_waiting && !sw_current.write) begin
        check(rsp_data == sw_expect, $sformatf(
              "child address %0d reads %08h, expected %08h", sw_current.index, rsp_data, sw_expect
              ));
      end
      sw_waiting   = 1'b0;
      sw_rsp_cycle = cycle;
      sw_done++;
    end
    if (sw_waiting && cycle - sw_issue_cycle > RSP_TIMEOUT) begin
      check(1'b0, $sformatf("no response to the access of child address %0d", sw_current.index));
      sw_waiting = 1'b0;
    end

    for (int g = 0; g < group_count; g++) evaluate(g);
  endfunction

  // DRIVER
  // Two NACKs on different ports could be decided in either order, so a NACK
  // waits until the other port has taken no NACK for NACK_SETTLE_CYCLES
  // cycles in which the upstream sink was not stalled.
  function automatic bit nacks_decided();
    return nack_quiet[PORT_OWN] >= NACK_SETTLE_CYCLES && nack_quiet[PORT_CHILD] >= NACK_SETTLE_CYCLES;
  endfunction

  function automatic bit nack_may_start(input int port);
    if (port == PORT_CHILD && own_nack_valid) return 1'b0;
    if (port == PORT_OWN && rx_valid && rx_ctl.opcode == OP_NACK) return 1'b0;
    return nack_quiet[1-port] >= NACK_SETTLE_CYCLES;
  endfunction

  function automatic bit filtered_nack(input ctl_evt_t frame);
    int g;
    int c;
    g = int'(frame.group);
    c = int'(frame.child);
    return frame.opcode == OP_NACK && frame.psn[BLOCK_SHIFT-1:0] == '0 && m_open[g] && m_mask[g][c]
        && frame.src_ip == m_ip[g][c] && !old_report(frame);
  endfunction

  // NACK bits that could fall either side of a holdoff bound by the time
  // they are taken are left out, so most decisions stay exact.
  function automatic bitmap_t sharp_bits(input int g, input seq_t base, input bitmap_t bits);
    bitmap_t kept;
    kept = bits;
    if (nack_free) return kept;
    for (int i = 0; i < bit_count; i++) begin
      if (kept[i] && nack_status(g, base + seq_t'(i), now_tick, now_tick + PRESENT_TICKS) == 2)
        kept[i] = 1'b0;
    end
    return kept;
  endfunction

  function automatic void drive_rx();
    rx_item_t item;
    if (rx_accepted) rx_valid = 1'b0;
    while (!rx_valid && rx_queue.size() != 0 && cycle - rx_offer_cycle >= rx_queue[0].delay) begin
      item = rx_queue[0];
      if (filtered_nack(item.evt)) begin
        if (!nack_may_start(PORT_CHILD)) break;
        item.evt.bitmap = sharp_bits(int'(item.evt.group), seq_t'(item.evt.psn), item.evt.bitmap);
        if (item.evt.bitmap == '0) begin
          void'(rx_queue.pop_front());
          continue;
        end
      end
      if (chance(rx_gap_percent)) break;
      void'(rx_queue.pop_front());
      rx_valid = 1'b1;
      rx_ctl = item.evt;
      rx_stamp = item.stamp;
      rx_offer_cycle = cycle;
    end
  endfunction

  function automatic void drive_own_nack();
    nack_t item;
    if (own_nack_accepted) own_nack_valid = 1'b0;
    while (!own_nack_valid && own_nack_queue.size() != 0) begin
      if (!nack_may_start(PORT_OWN) || chance(rx_gap_percent)) break;
      item = own_nack_queue.pop_front();
      item.bitmap = sharp_bits(int'(item.group), seq_t'(item.base), item.bitmap);
      if (item.bitmap == '0) continue;
      own_nack_valid = 1'b1;
      own_nack = item;
    end
  endfunction

  function automatic void drive_refresh();
    ctl_evt_t frame;
    rx_item_t item;
    for (int g = 0; g < group_count; g++) begin
      if (!m_open[g]) continue;
      for (int c = 0; c < child_count; c++) begin
        if (!chatty[g][c] || refresh_queued[g][c] || !m_known[g][c] || !m_alive[g][c]) continue;
        if (now_tick - m_heard[g][c] < interval() / 3) continue;
        frame = '0;
        frame.opcode = OP_ACK;
        frame.group = group_t'(g);
        frame.child = child_t'(c);
        frame.psn = psn_t'(w_ack[g][c]);
        frame.flags.partial = w_partial[g][c];
        frame.src_ip = m_ip[g][c];
        frame.epoch = epoch[g];
        frame.seg_seq = seg_seq_t'(seg_queued);
        item.evt = frame;
        item.delay = 0;
        item.stamp = seg_queued;
        rx_queue.push_back(item);
        refresh_queued[g][c] = 1'b1;
      end
    end
  endfunction

  function automatic void drive();
    data_item_t data_item;
    grp_open  = '0;
    grp_close = '0;
    for (int g = 0; g < group_count; g++) begin
      if (enable_next[g]) grp_ctl[g].enable = 1'b1;
      if (disable_next[g] || stop_next[g]) step_epoch(g);
      if (disable_next[g]) grp_ctl[g].enable = 1'b0;
      enable_next[g]  = 1'b0;
      disable_next[g] = 1'b0;
      stop_next[g]    = 1'b0;
      if (open_req[g] && init_done) grp_open[g] = 1'b1;
      if (close_req[g] && init_done) grp_close[g] = 1'b1;
    end
    tick_us = (cycle % TICK_CYCLES) == 0;
    if (!init_done) return;

    drive_refresh();
    drive_rx();
    drive_own_nack();

    own_ack_valid = 1'b0;
    if (own_ack_queue.size() != 0) begin
      own_ack_valid = 1'b1;
      own_ack = own_ack_queue.pop_front();
    end
    data_valid = 1'b0;
    if (data_queue.size() > seg_keep) begin
      data_item = data_queue.pop_front();
      seg_taken++;
      // The tracker frees a stale frame and only counts it as taken
      if (!data_item.stale) begin
        if (data_item.sync) begin
          sync_queue.push_back(data_item.group);
        end else begin
          data_valid = 1'b1;
          data_group = group_t'(data_item.group);
          data_last = data_item.last;
        end
        highest[data_item.group] = psn_t'(data_item.high);
        if (data_item.joins) begin
          group_psn_t own;
          own.group = group_t'(data_item.group);
          own.psn = psn_t'(data_item.own);
          w_own[data_item.group] = data_item.own;
          own_ack_queue.push_front(own);
          join_owed[data_item.group] = 1'b1;
          count_hold = 2;
        end
      end
    end
    if (count_hold != 0) begin
      count_hold--;
    end else begin
      seg_taken_count = seg_seq_t'(seg_taken);
    end
    sync_valid = 1'b0;
    if (sync_queue.size() != 0) begin
      sync_valid = 1'b1;
      sync_group = group_t'(sync_queue.pop_front());
    end
    req_valid = 1'b0;
    // The register block starts the next access two cycles after a response.
    if (!sw_waiting && sw_queue.size() != 0 && cycle - sw_rsp_cycle >= 2) begin
      sw_current = sw_queue.pop_front();
      req_valid  = 1'b1;
      req_write  = sw_current.write;
      req_addr   = 12'(sw_current.index);
      req_wdata  = sw_current.data;
    end
    tx_ready = chance(tx_ready_percent);
  endfunction

  // Model updates for the rising edge that follows. Counter pulses are read
  // here too, with the inputs of that edge in place, because several of them
  // depend on this cycle's inputs.
  function automatic void commit();
    rx_accepted = rx_valid && rx_ready;
    own_nack_accepted = own_nack_valid && own_nack_ready;
    tx_valid_prev = tx_valid;
    tx_ready_prev = tx_ready;
    tx_ctl_prev = tx_ctl;
    if (!rst_n) return;
    for (int index = 0; index < stat_count; index++) begin
      if (stat[index]) seen_stat[index]++;
      if (stat[index] && trace) $display("trace %0d/%0d: statistic %0d", cycle, now_tick, index);
    end
    // Counter pulses leave the node one cycle after the table event that
    // caused them, so the event is traced from the cycle before.
    if (trace && (stat[ST_CHILD_DROP] || stat[ST_CHILD_READMIT])) begin
      $display("trace %0d/%0d: node %s group %0d children %02h", cycle, now_tick,
               stat[ST_CHILD_DROP] ? "drops in" : "readmits in", traced_group,
               stat[ST_CHILD_DROP] ? traced_drops : traced_child);
    end
    traced_group = u_dut.u_table.c_event_q.group;
    traced_drops = u_dut.u_table.c_drop_one;
    traced_child = CHILDREN'(1 << u_dut.u_table.c_event_q.child);
    for (int index = 0; index < irq_count; index++) begin
      if (irq[index]) seen_irq[index]++;
    end
    for (int g = 0; g < group_count; g++) begin
      if (grp_open[g]) begin
        model_open(g);
        open_req[g] = 1'b0;
        enable_next[g] = 1'b1;
      end
      if (grp_close[g]) begin
        model_close(g);
        close_req[g] = 1'b0;
        disable_next[g] = 1'b1;
      end
    end
    if (rx_accepted) model_child_frame(rx_ctl, rx_stamp);
    if (own_nack_accepted) begin
      if (trace)
        $display(
            "trace %0d/%0d: own NACK of group %0d base %06h bits %016h",
            cycle,
            now_tick,
            own_nack.group,
            own_nack.base,
            own_nack.bitmap
        );
      model_nack(PORT_OWN, int'(own_nack.group), seq_t'(own_nack.base), own_nack.bitmap);
    end
    if (own_ack_valid) begin
      join_owed[own_ack.group] = 1'b0;
      model_own_ack(int'(own_ack.group), seq_t'(own_ack.psn));
    end
    if (data_valid) model_data(int'(data_group), data_last);
    if (sync_valid) model_sync(int'(sync_group));
    if (req_valid) model_sw_issue(sw_current);
    if (tick_us) model_tick();
  endfunction

  // Every falling edge the outputs of the rising edge just passed are read,
  // then inputs change, and the model takes the rising edge that follows.
  // Test routines run after that and change only what the next edge uses.
  initial begin
    forever begin
      @(negedge clk);
      if (started) begin
        cycle++;
        monitor();
        drive();
        #1;
        commit();
      end
    end
  end

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic run_ticks(input int ticks);
    run(ticks * TICK_CYCLES);
  endtask

  task automatic run_until_tick(input int tick);
    while (now_tick < tick) step();
  endtask

  // STIMULUS HELPERS
  function automatic void push_frame(input int g, input int c, input opcode_e opcode,
                                     input seq_t psn, input bitmap_t bits, input ip_t source,
                                     input int delay);
    rx_item_t item;
    item.evt = '0;
    item.evt.opcode = opcode;
    item.evt.group = group_t'(g);
    item.evt.child = child_t'(c);
    item.evt.level = level_t'(3);
    item.evt.psn = psn_t'(psn);
    item.evt.bitmap = bits;
    item.evt.src_ip = source;
    item.evt.epoch = epoch[g];
    item.evt.seg_seq = seg_seq_t'(seg_queued);
    item.delay = delay;
    item.stamp = seg_queued;
    rx_queue.push_back(item);
  endfunction

  function automatic void child_ack(input int g, input int c, input seq_t value);
    w_ack[g][c] = value;
    w_partial[g][c] = 1'b0;
    push_frame(g, c, OP_ACK, value, '0, m_ip[g][c], 0);
  endfunction

  function automatic void child_ack_partial(input int g, input int c, input seq_t value);
    rx_item_t item;
    w_ack[g][c] = value;
    w_partial[g][c] = 1'b1;
    push_frame(g, c, OP_ACK, value, '0, m_ip[g][c], 0);
    item = rx_queue.pop_back();
    item.evt.flags.partial = 1'b1;
    rx_queue.push_back(item);
  endfunction

  function automatic void child_nack(input int g, input int c, input seq_t base,
                                     input bitmap_t bits);
    push_frame(g, c, OP_NACK, base, bits, m_ip[g][c], 0);
  endfunction

  function automatic void push_own_ack(input int g, input seq_t value);
    group_psn_t item;
    w_own[g]   = value;
    item.group = group_t'(g);
    item.psn   = psn_t'(value);
    own_ack_queue.push_back(item);
  endfunction

  function automatic void push_own_nack(input int g, input seq_t base, input bitmap_t bits);
    nack_t item;
    item.group  = group_t'(g);
    item.base   = psn_t'(base);
    item.bitmap = bits;
    own_nack_queue.push_back(item);
  endfunction

  function automatic void push_data(input int g, input seq_t high, input bit last);
    data_item_t item;
    w_high[g] = high;
    if (earlier(w_src[g], high + 1'b1)) w_src[g] = high + 1'b1;
    item.group = g;
    item.high  = high;
    item.last  = last;
    item.sync  = 1'b0;
    item.joins = 1'b0;
    item.own   = '0;
    item.index = seg_queued;
    item.stale = 1'b0;
    seg_queued++;
    data_queue.push_back(item);
  endfunction

  // A SYNC s or a DATA taken by the tracker, which raises h to high and in
  // join mode may set the base, whose first own ACK is own.
  function automatic void push_tracker_frame(input int g, input seq_t high, input bit sync, input bit joins,
                                             input seq_t own);
    data_item_t item;
    w_high[g] = high;
    if (earlier(w_src[g], high + 1'b1)) w_src[g] = high + 1'b1;
    item.group = g;
    item.high  = high;
    item.last  = 1'b0;
    item.sync  = sync;
    item.joins = joins;
    item.own   = own;
    item.index = seg_queued;
    item.stale = 1'b0;
    seg_queued++;
    data_queue.push_back(item);
    if (joins) join_value[g] = own;
  endfunction

  function automatic void push_sync(input int g);
    sync_queue.push_back(g);
  endfunction

  function automatic void push_sw(input bit write, input int g, input int c, input ip_t value);
    sw_op_t op;
    op.write = write;
    op.index = g * CHILDREN + c;
    op.data  = value;
    sw_queue.push_back(op);
  endfunction

  task automatic sw_settle();
    while (sw_queue.size() != 0 || sw_waiting) step();
  endtask

  task automatic set_ips(input int g);
    for (int c = 0; c < child_count; c++) push_sw(1'b1, g, c, child_ip(g, c));
    sw_settle();
  endtask

  // Group enable pulses come in the last cycle of the old enable value, with
  // the rest of the group's settings already in place.
  task automatic open_group(input int g, input seq_t start, input bit [CHILDREN-1:0] mask,
                            input bit join_mode);
    grp_ctl[g].start_psn = psn_t'(start);
    grp_ctl[g].child_mask = mask;
    grp_ctl[g].join_mode = join_mode;
    highest[g] = psn_t'(start - 1'b1);
    w_high[g] = start - 1'b1;
    w_src[g] = start;
    w_own[g] = start;
    pause_until[g] = 0;
    for (int c = 0; c < child_count; c++) begin
      w_ack[g][c] = start;
      w_partial[g][c] = 1'b0;
      chatty[g][c] = 1'b0;
      refresh_queued[g][c] = 1'b0;
      report_tick[g][c] = NEVER;
    end
    for (int b = 0; b < block_count; b++) alias_tick[g][b] = NEVER;
    open_req[g] = 1'b1;
    while (open_req[g] || enable_next[g]) step();
  endtask

  task automatic close_group(input int g);
    rx_item_t kept[$];
    for (int c = 0; c < child_count; c++) chatty[g][c] = 1'b0;
    foreach (rx_queue[index]) begin
      if (int'(rx_queue[index].evt.group) != g) kept.push_back(rx_queue[index]);
    end
    rx_queue = kept;
    while (rx_valid && int'(rx_ctl.group) == g) step();
    // Frames taken still run through the node's pipeline, and a drop the
    // rules leave open is decided before the group closes.
    run(8);
    while (group_uncertain(g)) step();
    close_req[g] = 1'b1;
    while (close_req[g] || disable_next[g]) step();
  endtask

  function automatic bit inputs_idle();
    return rx_queue.size() == 0 && !rx_valid && own_nack_queue.size() == 0 && !own_nack_valid
        && own_ack_queue.size() == 0 && data_queue.size() == 0 && sync_queue.size() == 0
        && sw_queue.size() == 0 && !sw_waiting;
  endfunction

  // Runs until every input is taken and every NACK decided, then lets the
  // outputs drain with the upstream sink ready.
  task automatic settle();
    int saved_ready;
    int saved_gap;
    int waited;
    saved_ready = tx_ready_percent;
    saved_gap = rx_gap_percent;
    tx_ready_percent = 100;
    rx_gap_percent = 0;
    waited = 0;
    while ((!inputs_idle() || !nacks_decided()) && waited < DECIDE_TIMEOUT) begin
      step();
      waited++;
    end
    check(waited < DECIDE_TIMEOUT, "inputs taken and NACKs decided");
    run(QUIET_CYCLES);
    tx_ready_percent = saved_ready;
    rx_gap_percent   = saved_gap;
  endtask

  // Waits for the next ACK of a group and returns it, or -1 on time-out.
  task automatic next_ack(input int g, input int max_cycles, output int value, output int tick);
    int mark;
    int waited;
    mark   = ack_log[g].size();
    waited = 0;
    while (ack_log[g].size() == mark && waited < max_cycles) begin
      step();
      waited++;
    end
    if (ack_log[g].size() > mark) begin
      value = int'(ack_log[g][mark].psn);
      tick  = ack_log[g][mark].tick;
    end else begin
      value = -1;
      tick  = now_tick;
    end
  endtask

  function automatic int last_ack_tick(input int g);
    return (ack_log[g].size() == 0) ? m_open_tick[g] : ack_log[g][ack_log[g].size()-1].tick;
  endfunction

  // At rest the counters and reported values must agree with the model.
  task automatic check_rest(input string where);
    int low;
    int high;
    int spread;
    settle();
    for (int g = 0; g < group_count; g++) begin
      while (m_nack_exp[g].size() != 0) begin
        check(m_nack_exp[g][0].must == '0, $sformatf(
              "%s: NACK of group %0d base %06h never sent", where, g, m_nack_exp[g][0].base));
        settle_entry(m_nack_exp[g][0], '0);
        if (m_nack_exp[g][0].must == '0) m_stat[ST_NACK_ABSORBED]++;
        void'(m_nack_exp[g].pop_front());
      end
    end
    spread = 0;
    for (int g = 0; g < group_count; g++) spread += uncertain_drops(g);
    for (int index = 0; index < stat_count; index++) begin
      low  = m_stat[index];
      high = m_stat[index] + ((index == int'(ST_CHILD_DROP)) ? spread : 0);
      check(seen_stat[index] >= low && seen_stat[index] <= high, $sformatf(
            "%s: statistic %0d counted %0d, expected %0d to %0d",
            where,
            index,
            seen_stat[index],
            low,
            high
            ));
      // Align after a mismatch so that one fault is reported once.
      if (seen_stat[index] < low) m_stat[index] = seen_stat[index];
      if (seen_stat[index] > high) m_stat[index] = seen_stat[index] - (high - low);
    end
    check(seen_irq[IRQ_CHILD_DROP] >= m_irq_drop && seen_irq[IRQ_CHILD_DROP] <= m_irq_drop + spread,
          $sformatf(
          "%s: %0d child-drop interrupts, expected %0d", where, seen_irq[IRQ_CHILD_DROP], m_irq_drop
          ));
    if (seen_irq[IRQ_CHILD_DROP] < m_irq_drop) m_irq_drop = seen_irq[IRQ_CHILD_DROP];
    if (seen_irq[IRQ_CHILD_DROP] > m_irq_drop + spread)
      m_irq_drop = seen_irq[IRQ_CHILD_DROP] - spread;
    check(seen_irq[IRQ_COMPLETION] == 0 && seen_irq[IRQ_ERROR] == 0, $sformatf(
          "%s: no other interrupt", where));
    for (int g = 0; g < group_count; g++) begin
      if (!m_open[g] || !m_own_known[g]) continue;
      check(seq_t'(reported[g]) == m_r[g], $sformatf(
            "%s: group %0d reports %06h, last ACK sent %06h", where, g, reported[g], m_r[g]));
    end
  endtask

  // DIRECTED CASES
  task automatic case_init();
    int waited;
    if (trace) $display("trace %0d/%0d: case_init", cycle, now_tick);
    waited = 0;
    while (!init_done && waited < 2 * INIT_LIMIT) begin
      check(!rx_ready && !own_nack_ready && !tx_valid, "nothing taken or sent before init");
      step();
      waited++;
    end
    check(init_done && waited <= INIT_LIMIT + 4, $sformatf("init done after %0d cycles", waited));

    // First cycle after init: a read of a child address and a group enable.
    push_sw(1'b0, 0, 0, '0);
    open_group(0, 24'h000100, 8'b0000_0001, 1'b0);
    check(sw_waiting || sw_done == 1, "access taken in the first cycle after init");
    child_ack(0, 0, 24'h000100);
    chatty[0][0] = 1'b1;
    sw_settle();
    for (int g = 1; g < 14; g++) set_ips(g);
    for (int g = 0; g < 14; g++) begin
      for (int c = 0; c < child_count; c++) push_sw(1'b0, g, c, '0);
    end
    sw_settle();
    check_rest("init");
  endtask

  task automatic case_wrap();
    int   value;
    int   tick;
    int   drops;
    seq_t start;
    if (trace) $display("trace %0d/%0d: case_wrap", cycle, now_tick);
    start = 24'hFF_FFD0;
    drops = seen_stat[ST_CHILD_DROP];
    open_group(1, start, 8'b0001_1111, 1'b0);
    push_data(1, 24'h00_003F, 1'b0);
    push_own_ack(1, 24'h00_0030);
    child_ack(1, 0, 24'hFF_FFE0);
    child_ack(1, 1, 24'h00_0020);
    child_ack(1, 2, 24'hFF_FFD5);
    child_ack(1, 4, 24'h00_0008);
    for (int c = 0; c < 5; c++) chatty[1][c] = (c != 3);
    run_until_tick(m_open_tick[1] + gate_ticks() - TOL_TICKS - 1);
    check(ack_log[1].size() == 0, "wrap: no ACK while child 3 is unknown");
    next_ack(1, (3 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'hFF_FFD5, $sformatf("wrap: first ACK %06h is the minimum FFFFD5", value));
    check(seen_stat[ST_CHILD_DROP] == drops + 1, "wrap: the silent child 3 is dropped at the gate");

    child_ack(1, 2, 24'h00_0002);
    next_ack(1, (interval() + 2 * TOL_TICKS) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'hFF_FFE0, $sformatf("wrap: interval ACK %06h is FFFFE0", value));
    child_ack(1, 0, 24'h00_0010);
    next_ack(1, 4 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h00_0002, $sformatf("wrap: block crossing over the wrap sends %06h", value));

    // Child 4 falls silent behind the others and is dropped.
    chatty[1][4] = 1'b0;
    child_ack(1, 0, 24'h00_0038);
    child_ack(1, 1, 24'h00_0038);
    child_ack(1, 2, 24'h00_0038);
    settle();
    run_until_tick(m_heard[1][4] + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(seen_stat[ST_CHILD_DROP] == drops + 2, "wrap: silent child 4 dropped");
    check(seen_irq[IRQ_CHILD_DROP] == drops + 2, "wrap: child-drop interrupt per drop");
    next_ack(1, (interval() + 2 * TOL_TICKS) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h00_0030, $sformatf(
          "wrap: without child 4 the minimum is the own 000030, sent %06h", value));
    child_ack(1, 4, 24'h00_003A);
    chatty[1][4] = 1'b1;
    check_rest("wrap");
    check(seen_stat[ST_CHILD_READMIT] == 1, "wrap: child 4 readmitted");
  endtask

  task automatic case_triggers();
    int value;
    int tick;
    int last;
    int mark;
    int mark_tick;
    if (trace) $display("trace %0d/%0d: case_triggers", cycle, now_tick);
    open_group(2, 24'h001000, 8'b0000_0011, 1'b0);
    child_ack(2, 0, 24'h001000);
    child_ack(2, 1, 24'h001000);
    chatty[2][0] = 1'b1;
    chatty[2][1] = 1'b1;
    settle();
    run_ticks(4);
    check(ack_log[2].size() == 0, "triggers: nothing to send while the minimum is unchanged");

    // Block crossing leaves at once.
    push_data(2, 24'h00103F, 1'b0);
    push_own_ack(2, 24'h001040);
    child_ack(2, 0, 24'h001040);
    child_ack(2, 1, 24'h001040);
    mark_tick = now_tick;
    next_ack(2, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h001040 && tick - mark_tick <= 6, $sformatf(
          "triggers: block crossing sends 001040 at once, sent %06h after %0d ticks",
          value,
          tick - mark_tick
          ));

    // Inside the block the ACK waits for the interval.
    last = last_ack_tick(2);
    push_data(2, 24'h001047, 1'b0);
    push_own_ack(2, 24'h001048);
    child_ack(2, 0, 24'h001048);
    child_ack(2, 1, 24'h001048);
    next_ack(2, (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h001048, $sformatf("triggers: interval ACK %06h is 001048", value));
    check(tick - last >= interval() - TOL_TICKS && tick - last <= interval() + TOL_TICKS + 2,
          $sformatf(
          "triggers: interval ACK %0d ticks after the last, interval %0d", tick - last, interval()
          ));

    // Quiet time after a LAST segment.
    push_data(2, 24'h00104F, 1'b1);
    run(2);
    mark_tick = now_tick;
    push_own_ack(2, 24'h001050);
    child_ack(2, 0, 24'h001050);
    child_ack(2, 1, 24'h001050);
    next_ack(2, (quiet_time() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h001050, $sformatf("triggers: quiet ACK %06h is 001050", value));
    check(
        tick - mark_tick >= quiet_time() - TOL_TICKS && tick - mark_tick <= quiet_time() + TOL_TICKS + 2,
        $sformatf(
        "triggers: quiet ACK %0d ticks after LAST, quiet time %0d", tick - mark_tick, quiet_time()
        ));

    // No quiet ACK without LAST.
    last = last_ack_tick(2);
    push_data(2, 24'h001057, 1'b0);
    push_own_ack(2, 24'h001058);
    child_ack(2, 0, 24'h001058);
    child_ack(2, 1, 24'h001058);
    mark = ack_log[2].size();
    run_ticks(quiet_time() + TOL_TICKS + 4);
    check(ack_log[2].size() == mark, "triggers: no quiet ACK after DATA without LAST");
    next_ack(2, (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h001058 && tick - last >= interval() - TOL_TICKS, $sformatf(
          "triggers: 001058 waits for the interval, sent %06h after %0d ticks", value, tick - last
          ));

    // Keepalive while behind the highest PSN.
    push_data(2, 24'h001070, 1'b0);
    next_ack(2, (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    last = tick;
    check(value == 32'h001058, $sformatf("triggers: keepalive repeats 001058, sent %06h", value));
    next_ack(2, (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(
        value == 32'h001058 && tick - last >= interval() - TOL_TICKS
          && tick - last <= interval() + TOL_TICKS + 2,
        $sformatf("triggers: keepalives %0d ticks apart, interval %0d", tick - last, interval()));

    // One ACK per SYNC.
    push_own_ack(2, 24'h001071);
    child_ack(2, 0, 24'h001071);
    child_ack(2, 1, 24'h001071);
    next_ack(2, (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h001071, $sformatf("triggers: caught up at 001071, sent %06h", value));
    run_ticks(3);
    for (int round = 0; round < 2; round++) begin
      mark = ack_log[2].size();
      push_sync(2);
      run(DUE_CYCLES);
      check(ack_log[2].size() == mark + 1 && ack_log[2][mark].psn == 24'h001071, $sformatf(
            "triggers: SYNC %0d brings exactly one ACK, %0d seen", round, ack_log[2].size() - mark
            ));
      run_ticks(interval() / 2);
      check(ack_log[2].size() == mark + 1, "triggers: nothing more after the SYNC answer");
    end
    check_rest("triggers");
  endtask

  function automatic bit acks_not_past(input int g, input int from, input seq_t bound);
    for (int index = from; index < ack_log[g].size(); index++) begin
      if (earlier(bound, ack_log[g][index].psn)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sends a SYNC and returns the PARTIAL flag of the ACK that answers it,
  // or -1 when none comes.
  task automatic sync_flag(input int g, output int flag);
    int mark;
    int waited;
    mark = ack_log[g].size();
    push_sync(g);
    waited = 0;
    while (ack_log[g].size() == mark && waited < DUE_CYCLES) begin
      step();
      waited++;
    end
    flag = (ack_log[g].size() > mark) ? int'(ack_log[g][mark].partial) : -1;
  endtask

  task automatic case_gate();
    int value;
    int tick;
    int drops;
    int ignored;
    if (trace) $display("trace %0d/%0d: case_gate", cycle, now_tick);

    // Children 0 and 1 report, child 2 holds the gate until it reports.
    open_group(3, 24'h002000, 8'b0000_0111, 1'b0);
    push_data(3, 24'h00204F, 1'b0);
    push_own_ack(3, 24'h002050);
    child_ack(3, 0, 24'h002050);
    child_ack(3, 1, 24'h002050);
    chatty[3][0] = 1'b1;
    chatty[3][1] = 1'b1;
    run_ticks(10);
    check(ack_log[3].size() == 0, "gate: no ACK while child 2 has not reported");
    child_ack(3, 2, 24'h002048);
    chatty[3][2] = 1'b1;
    next_ack(3, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h002048, $sformatf("gate: last report opens the gate, sent %06h", value));

    // Children 2 and 3 stay silent and the gate opens after MISSED_LIMIT
    // intervals, dropping both.
    drops = seen_stat[ST_CHILD_DROP];
    open_group(4, 24'h003000, 8'b0000_1111, 1'b0);
    push_data(4, 24'h00304F, 1'b0);
    push_own_ack(4, 24'h003050);
    child_ack(4, 0, 24'h003050);
    child_ack(4, 1, 24'h003050);
    chatty[4][0] = 1'b1;
    chatty[4][1] = 1'b1;
    run_until_tick(m_open_tick[4] + gate_ticks() - TOL_TICKS - 1);
    check(ack_log[4].size() == 0, "gate: no ACK before MISSED_LIMIT intervals");
    check(seen_stat[ST_CHILD_DROP] == drops,
          "gate: no child dropped before MISSED_LIMIT intervals");
    next_ack(4, (3 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h003050, $sformatf(
          "gate: after the gate time the minimum 003050 goes, sent %06h", value));
    check(
        tick - m_open_tick[4] >= gate_ticks() - TOL_TICKS && tick - m_open_tick[4] <= gate_ticks() + TOL_TICKS + 2,
        $sformatf(
        "gate: opened %0d ticks after the enable, gate time %0d",
        tick - m_open_tick[4],
        gate_ticks()
        ));
    check(seen_stat[ST_CHILD_DROP] == drops + 2, $sformatf(
          "gate: both silent children dropped, %0d counted", seen_stat[ST_CHILD_DROP] - drops));

    // Three of seven children stay silent and all three are dropped.
    drops = seen_stat[ST_CHILD_DROP];
    open_group(13, 24'h4E1B71, 8'hFB, 1'b0);
    push_data(13, 24'h4E1B90, 1'b0);
    push_own_ack(13, 24'h4E1B80);
    for (int c = 3; c < 7; c++) begin
      child_ack(13, c, 24'h4E1B78);
      chatty[13][c] = 1'b1;
    end
    run_until_tick(m_open_tick[13] + gate_ticks() - TOL_TICKS - 1);
    check(ack_log[13].size() == 0 && seen_stat[ST_CHILD_DROP] == drops,
          "gate: no ACK and no drop before MISSED_LIMIT intervals");
    next_ack(13, (3 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h4E1B78, $sformatf("gate: minimum 4E1B78 at the gate time, sent %06h", value
          ));
    check(seen_stat[ST_CHILD_DROP] == drops + 3, $sformatf(
          "gate: three silent children dropped, %0d counted", seen_stat[ST_CHILD_DROP] - drops));

    // Rejoin while child 1 misses PSN 100: nothing may go past 100.
    ignored = seen_stat[ST_ACK_IGNORED];
    open_group(5, 24'h000000, 8'b0000_0011, 1'b1);
    child_ack(5, 0, 24'h0000C0);
    settle();
    run_ticks(4);
    check(seen_stat[ST_ACK_IGNORED] == ignored + 1,
          "gate: child ACK before the own base is ignored");
    push_data(5, 24'h0000BF, 1'b0);
    push_own_ack(5, 24'h0000C0);
    run_ticks(4);
    child_ack(5, 1, 24'h000064);
    child_ack(5, 0, 24'h0000C0);
    chatty[5][0] = 1'b1;
    chatty[5][1] = 1'b1;
    next_ack(5, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h000064, $sformatf(
          "gate: rejoined node reports the child's 000064, sent %06h", value));
    run_ticks(interval() + TOL_TICKS + 2);
    check(acks_not_past(5, 0, 24'h000064), "gate: no ACK past the lagging child");
    child_ack(5, 1, 24'h000096);
    next_ack(5, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h000096, $sformatf("gate: child at 000096 moves the minimum, sent %06h", value
          ));
    child_ack(5, 1, 24'h0000C0);
    next_ack(5, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h0000C0, $sformatf("gate: child at 0000C0 moves the minimum, sent %06h", value
          ));
    settle();

    // Restart at START_PSN 140 without join while child 1 is still at 100.
    close_group(5);
    open_group(5, 24'h00008C, 8'b0000_0011, 1'b0);
    push_data(5, 24'h0000BF, 1'b0);
    push_own_ack(5, 24'h0000C0);
    child_ack(5, 1, 24'h000064);
    child_ack(5, 0, 24'h0000C0);
    chatty[5][0] = 1'b1;
    chatty[5][1] = 1'b1;
    next_ack(5, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h000064, $sformatf(
          "gate: restarted node reports the child's 000064, sent %06h", value));
    run_ticks(interval() + TOL_TICKS + 2);
    check(acks_not_past(5, 0, 24'h000064), "gate: no ACK past the lagging child after a restart");
    check_rest("gate");
    close_group(3);
    close_group(4);
    close_group(5);
    close_group(13);
    settle();
  endtask

  task automatic case_readmit();
    int value;
    int tick;
    int flag;
    int mark;
    int readmits;
    if (trace) $display("trace %0d/%0d: case_readmit", cycle, now_tick);
    readmits = seen_stat[ST_CHILD_READMIT];
    open_group(6, 24'h000100, 8'b0000_0011, 1'b0);
    child_ack(6, 0, 24'h000100);
    child_ack(6, 1, 24'h000100);
    chatty[6][0] = 1'b1;
    push_data(6, 24'h0001FF, 1'b0);
    push_own_ack(6, 24'h000120);
    child_ack(6, 0, 24'h000130);
    settle();
    run_until_tick(m_heard[6][1] + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(!m_alive[6][1], "readmit: model dropped child 1");
    push_own_ack(6, 24'h000150);
    child_ack(6, 0, 24'h000150);
    settle();
    push_own_ack(6, 24'h0001A0);
    child_ack(6, 0, 24'h0001A0);
    mark = 0;
    while (m_r[6] != 24'h0001A0 && mark < 4 * DUE_CYCLES) begin
      step();
      mark++;
    end
    check(m_r[6] == 24'h0001A0, "readmit: minimum 0001A0 reported");

    // A late ACK behind the reported value readmits the child, which counts
    // only once it reaches that value. PARTIAL is carried until then.
    mark = ack_log[6].size();
    child_ack(6, 1, 24'h000120);
    settle();
    run_ticks(interval() + TOL_TICKS + 2);
    check(seen_stat[ST_CHILD_READMIT] == readmits + 1, "readmit: child 1 admitted again");
    check(m_waiting[6][1], "readmit: model holds child 1 behind the reported value");
    check(acks_not_past(6, mark, 24'h0001A0) && !earlier(model_min(6), 24'h0001A0),
          "readmit: nothing goes backwards to the late child");
    for (int index = mark; index < ack_log[6].size(); index++) begin
      check(ack_log[6][index].psn == 24'h0001A0, $sformatf(
            "readmit: ACK %06h while child 1 is behind", ack_log[6][index].psn));
    end
    sync_flag(6, flag);
    check(flag == 1, $sformatf("readmit: PARTIAL while child 1 is behind, flag %0d", flag));
    child_ack(6, 1, 24'h0001A0);
    chatty[6][1] = 1'b1;
    settle();
    check(!m_waiting[6][1], "readmit: child 1 counts again at the reported value");
    sync_flag(6, flag);
    check(flag == 0, $sformatf("readmit: PARTIAL clears once child 1 counts, flag %0d", flag));

    // A readmission ahead of the reported value is taken as it is.
    chatty[6][0] = 1'b0;
    settle();
    run_until_tick(m_heard[6][0] + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(!m_alive[6][0], "readmit: model dropped child 0");
    push_own_ack(6, 24'h0001F0);
    child_ack(6, 1, 24'h0001F0);
    child_ack(6, 0, 24'h0001F8);
    chatty[6][0] = 1'b1;
    push_data(6, 24'h000200, 1'b0);
    settle();
    check(seen_stat[ST_CHILD_READMIT] == readmits + 2, "readmit: child 0 admitted again");
    check(m_ack[6][0] == 24'h0001F8, "readmit: model keeps the value ahead of the reported one");
    next_ack(6, (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h0001F0, $sformatf("readmit: minimum 0001F0 sent, got %06h", value));
    check_rest("readmit");
  endtask

  // Child ACK acceptance: an ignored ACK is not heard, a dropped child's
  // stored ACK is unknown, PARTIAL follows the inputs, and a subtree that
  // returns long after its drop, far beyond the old minimum, counts again.
  task automatic case_acceptance();
    int   value;
    int   tick;
    int   flag;
    int   drops;
    int   readmits;
    int   ignored;
    int   sent;
    int   last_heard;
    seq_t start;
    seq_t level;
    if (trace) $display("trace %0d/%0d: case_acceptance", cycle, now_tick);
    start = 24'h010000;
    set_ips(14);
    open_group(14, start, 8'b0000_0111, 1'b0);
    push_data(14, start + 24'h3F, 1'b0);
    push_own_ack(14, start + 24'h20);
    child_ack(14, 0, start + 24'h30);
    child_ack(14, 1, start + 24'h30);
    child_ack(14, 2, start + 24'h10);
    chatty[14][0] = 1'b1;
    chatty[14][1] = 1'b1;
    settle();
    next_ack(14, (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value >= 0 && seq_t'(value) == start + 24'h10, $sformatf(
          "acceptance: first ACK %06h", value));
    sync_flag(14, flag);
    check(flag == 0, $sformatf("acceptance: no PARTIAL with every input counted, flag %0d", flag));

    // Child 2 sends only ACKs behind its stored value or beyond h + 1.
    drops = seen_stat[ST_CHILD_DROP];
    ignored = seen_stat[ST_ACK_IGNORED];
    last_heard = m_heard[14][2];
    sent = 0;
    while (now_tick + interval() / 3 < last_heard + gate_ticks() - 2 * TOL_TICKS) begin
      run_ticks(interval() / 3);
      push_frame(14, 2, OP_ACK, (sent % 2 == 0) ? start + 24'h08 : start + 24'h100, '0, m_ip[14][2],
                 0);
      sent++;
    end
    settle();
    check(m_heard[14][2] == last_heard, "acceptance: the model did not hear the ignored ACKs");
    check(seen_stat[ST_ACK_IGNORED] == ignored + sent, $sformatf(
          "acceptance: %0d ACKs ignored, %0d sent", seen_stat[ST_ACK_IGNORED] - ignored, sent));
    run_until_tick(last_heard + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(seen_stat[ST_CHILD_DROP] == drops + 1,
          "acceptance: a child heard only through ignored ACKs is dropped");
    sync_flag(14, flag);
    check(flag == 1, $sformatf("acceptance: PARTIAL while child 2 is dropped, flag %0d", flag));

    // Its stored value is unknown now, so an ACK behind it readmits it.
    readmits = seen_stat[ST_CHILD_READMIT];
    ignored  = seen_stat[ST_ACK_IGNORED];
    child_ack(14, 2, start + 24'h08);
    settle();
    check(seen_stat[ST_CHILD_READMIT] == readmits + 1 && seen_stat[ST_ACK_IGNORED] == ignored,
          "acceptance: an ACK behind the dropped child's old value readmits it");
    check(m_waiting[14][2], "acceptance: the readmitted child waits behind the reported value");
    sync_flag(14, flag);
    check(flag == 1, $sformatf("acceptance: PARTIAL while child 2 waits, flag %0d", flag));
    child_ack(14, 2, m_r[14]);
    chatty[14][2] = 1'b1;
    settle();
    sync_flag(14, flag);
    check(flag == 0, $sformatf("acceptance: PARTIAL clears once child 2 counts, flag %0d", flag));

    // PARTIAL carried by a child's ACK
    child_ack_partial(14, 0, start + 24'h30);
    settle();
    sync_flag(14, flag);
    check(flag == 1, $sformatf("acceptance: a child's PARTIAL goes upstream, flag %0d", flag));
    child_ack(14, 0, start + 24'h30);
    settle();
    sync_flag(14, flag);
    check(flag == 0, $sformatf("acceptance: and clears with its next ACK, flag %0d", flag));

    // Child 1 and its subtree fall silent for 10 ms while the rest moves on.
    chatty[14][1] = 1'b0;
    drops = seen_stat[ST_CHILD_DROP];
    level = start + 24'h40;
    for (int step_count = 0; step_count < 48; step_count++) begin
      push_data(14, level + 24'h3F, 1'b0);
      push_own_ack(14, level);
      child_ack(14, 0, level);
      child_ack(14, 2, level);
      run_ticks(200);
      if (step_count < 47) level = level + 24'h40;
    end
    settle();
    check(seen_stat[ST_CHILD_DROP] == drops + 1, "acceptance: the silent subtree was dropped");
    check(m_r[14] == level, $sformatf("acceptance: reported %06h, expected %06h", m_r[14], level));
    push_data(14, level + 24'h3FF, 1'b0);
    readmits = seen_stat[ST_CHILD_READMIT];
    ignored  = seen_stat[ST_ACK_IGNORED];
    child_ack(14, 1, level + 24'd600);
    chatty[14][1] = 1'b1;
    settle();
    check(seen_stat[ST_CHILD_READMIT] == readmits + 1 && seen_stat[ST_ACK_IGNORED] == ignored,
          "acceptance: the returning subtree is readmitted, 600 PSNs past the reported value");
    sync_flag(14, flag);
    check(flag == 0, $sformatf("acceptance: no PARTIAL once the subtree counts, flag %0d", flag));
    push_own_ack(14, level + 24'd800);
    child_ack(14, 0, level + 24'd800);
    child_ack(14, 2, level + 24'd800);
    next_ack(14, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value >= 0 && seq_t'(value) == level + 24'd600, $sformatf(
          "acceptance: the returned subtree holds the minimum at %06h, sent %06h",
          level + 24'd600,
          value
          ));
    check_rest("acceptance");
    close_group(14);
    settle();
  endtask

  // Waits for the next ACK of a group with the given value and returns its
  // PARTIAL flag, or -1 on time-out.
  task automatic ack_flag(input int g, input seq_t value, input int max_cycles, output int flag);
    int mark;
    int waited;
    mark   = ack_log[g].size();
    waited = 0;
    flag   = -1;
    while (flag < 0 && waited < max_cycles) begin
      step();
      waited++;
      for (int index = mark; index < ack_log[g].size(); index++) begin
        if (flag < 0 && ack_log[g][index].psn == value) flag = int'(ack_log[g][index].partial);
      end
    end
  endtask

  // Checks that every ACK from the mark on carries the value with PARTIAL,
  // and returns their count.
  function automatic int acks_held(input int g, input int mark, input seq_t value,
                                   input string where);
    for (int index = mark; index < ack_log[g].size(); index++) begin
      check(ack_log[g][index].psn == value && ack_log[g][index].partial, $sformatf(
            "readmit PARTIAL: %s, ACK %06h PARTIAL %0d, expected %06h PARTIAL 1",
            where,
            ack_log[g][index].psn,
            ack_log[g][index].partial,
            value
            ));
    end
    return ack_log[g].size() - mark;
  endfunction

  // A child aggregator with a dropped input of its own comes back after its
  // drop, so the ACK that readmits it carries PARTIAL. The node keeps its
  // reported value and PARTIAL while the child waits, keeps PARTIAL once the
  // child counts, and clears it when the child's ACKs do.
  task automatic case_readmit_partial();
    int   flag;
    int   mark;
    int   seen;
    int   drops;
    int   readmits;
    int   wait_cycles;
    seq_t start;
    if (trace) $display("trace %0d/%0d: case_readmit_partial", cycle, now_tick);
    start = 24'h020000;
    wait_cycles = (interval() + 2 * TOL_TICKS + 2) * TICK_CYCLES + DUE_CYCLES;
    set_ips(15);
    open_group(15, start, 8'b0000_0011, 1'b0);
    push_data(15, start + 24'hFF, 1'b0);
    push_own_ack(15, start + 24'h20);
    child_ack(15, 0, start + 24'h20);
    child_ack(15, 1, start + 24'h20);
    chatty[15][0] = 1'b1;
    ack_flag(15, start + 24'h20, wait_cycles, flag);
    check(flag == 0, $sformatf("readmit PARTIAL: first ACK 020020 without PARTIAL, flag %0d", flag
          ));

    // Child 1 falls silent and is dropped
    drops = seen_stat[ST_CHILD_DROP];
    settle();
    run_until_tick(m_heard[15][1] + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(!m_alive[15][1] && seen_stat[ST_CHILD_DROP] == drops + 1,
          "readmit PARTIAL: silent child 1 dropped");
    push_own_ack(15, start + 24'h80);
    child_ack(15, 0, start + 24'h80);
    ack_flag(15, start + 24'h80, wait_cycles, flag);
    check(flag == 1, $sformatf(
          "readmit PARTIAL: ACK 020080 with child 1 dropped carries PARTIAL, flag %0d", flag));

    // Readmission behind the reported value by an ACK with PARTIAL
    readmits = seen_stat[ST_CHILD_READMIT];
    mark = ack_log[15].size();
    child_ack_partial(15, 1, start + 24'h50);
    chatty[15][1] = 1'b1;
    settle();
    check(seen_stat[ST_CHILD_READMIT] == readmits + 1, "readmit PARTIAL: child 1 admitted again");
    check(m_waiting[15][1] && m_partial[15][1],
          "readmit PARTIAL: model holds child 1 behind the reported value with PARTIAL");
    run_ticks(2 * interval() + TOL_TICKS);
    seen = acks_held(15, mark, start + 24'h80, "child 1 waits at 020050");
    check(seen >= 1, $sformatf("readmit PARTIAL: %0d keepalive ACKs while child 1 waits", seen));
    sync_flag(15, flag);
    check(flag == 1 && ack_log[15][$].psn == start + 24'h80, $sformatf(
          "readmit PARTIAL: SYNC answer %06h PARTIAL %0d while child 1 waits",
          ack_log[15][$].psn,
          flag
          ));

    // Still behind, and still PARTIAL
    mark = ack_log[15].size();
    child_ack_partial(15, 1, start + 24'h70);
    settle();
    run_ticks(interval() + TOL_TICKS + 2);
    check(m_waiting[15][1], "readmit PARTIAL: child 1 at 020070 still waits");
    seen = acks_held(15, mark, start + 24'h80, "child 1 waits at 020070");
    check(seen >= 1, $sformatf("readmit PARTIAL: %0d keepalive ACKs at 020070", seen));

    // At the reported value the child counts, and its PARTIAL still goes up
    mark = ack_log[15].size();
    child_ack_partial(15, 1, start + 24'h80);
    settle();
    check(!m_waiting[15][1], "readmit PARTIAL: child 1 counts at the reported value");
    void'(acks_held(15, mark, start + 24'h80, "child 1 reaches 020080"));
    sync_flag(15, flag);
    check(flag == 1 && ack_log[15][$].psn == start + 24'h80, $sformatf(
          "readmit PARTIAL: SYNC answer %06h PARTIAL %0d once child 1 counts",
          ack_log[15][$].psn,
          flag
          ));

    // The counted child holds the minimum
    push_own_ack(15, start + 24'hC0);
    child_ack(15, 0, start + 24'hC0);
    child_ack_partial(15, 1, start + 24'hA0);
    ack_flag(15, start + 24'hA0, wait_cycles, flag);
    check(flag == 1, $sformatf(
          "readmit PARTIAL: child 1 holds the minimum at 0200A0, flag %0d", flag));
    check(acks_not_past(15, mark, start + 24'hA0), "readmit PARTIAL: no ACK past child 1");

    // Its subtree is whole again
    child_ack(15, 1, start + 24'hC0);
    ack_flag(15, start + 24'hC0, wait_cycles, flag);
    check(flag == 0, $sformatf(
          "readmit PARTIAL: PARTIAL clears with child 1 at 0200C0, flag %0d", flag));

    // Dropped again and readmitted ahead of the reported value, so only the
    // child's own flag holds PARTIAL
    chatty[15][1] = 1'b0;
    drops = seen_stat[ST_CHILD_DROP];
    settle();
    run_until_tick(m_heard[15][1] + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(!m_alive[15][1] && seen_stat[ST_CHILD_DROP] == drops + 1,
          "readmit PARTIAL: child 1 dropped again");
    readmits = seen_stat[ST_CHILD_READMIT];
    child_ack_partial(15, 1, start + 24'hE0);
    chatty[15][1] = 1'b1;
    settle();
    check(seen_stat[ST_CHILD_READMIT] == readmits + 1 && !m_waiting[15][1],
          "readmit PARTIAL: child 1 counts at once ahead of the reported value");
    sync_flag(15, flag);
    check(flag == 1 && ack_log[15][$].psn == start + 24'hC0, $sformatf(
          "readmit PARTIAL: SYNC answer %06h PARTIAL %0d after a readmission ahead",
          ack_log[15][$].psn,
          flag
          ));
    child_ack(15, 1, start + 24'hE0);
    settle();
    sync_flag(15, flag);
    check(flag == 0, $sformatf("readmit PARTIAL: PARTIAL clears with child 1 whole, flag %0d", flag
          ));
    check_rest("readmit PARTIAL");
    close_group(15);
    settle();
  endtask

  // A child that sends only NACKs, and a silent child that holds every PSN
  // up to the highest, both stay in the minimum.
  task automatic case_liveness();
    int   drops;
    seq_t base;
    base  = 24'h008000;
    drops = seen_stat[ST_CHILD_DROP];
    open_group(12, base, 8'b0000_0111, 1'b0);
    push_data(12, base + 24'h3F, 1'b0);
    push_own_ack(12, base + 24'h30);
    child_ack(12, 0, base + 24'h40);
    child_ack(12, 1, base + 24'h10);
    child_ack(12, 2, base + 24'h20);
    chatty[12][2] = 1'b1;
    settle();
    for (int round = 0; round < 6 * (limit() + 2); round++) begin
      child_nack(12, 1, base, bits_of(round % 64, round % 64));
      run_ticks(interval() / 3);
    end
    settle();
    check(seen_stat[ST_CHILD_DROP] == drops, $sformatf(
          "liveness: %0d children dropped, expected none", seen_stat[ST_CHILD_DROP] - drops));
    check(acks_not_past(12, 0, base + 24'h10),
          "liveness: the minimum keeps the child that sends NACKs");

    // Two children fall silent together and both leave the minimum.
    chatty[12][2] = 1'b0;
    settle();
    run_until_tick(m_heard[12][2] + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(seen_stat[ST_CHILD_DROP] == drops + 2, $sformatf(
          "liveness: both silent children dropped, %0d counted", seen_stat[ST_CHILD_DROP] - drops));
    check(!m_alive[12][1] && !m_alive[12][2], "liveness: model dropped both");
    child_ack(12, 1, base + 24'h40);
    child_ack(12, 2, base + 24'h40);
    child_ack(12, 0, base + 24'h40);
    for (int c = 0; c < 3; c++) chatty[12][c] = 1'b1;
    check_rest("liveness");
  endtask

  function automatic bitmap_t bits_of(input int first, input int last);
    bitmap_t bits;
    bits = '0;
    for (int i = first; i <= last; i++) bits[i] = 1'b1;
    return bits;
  endfunction

  task automatic case_filter();
    int   sent;
    int   forwarded;
    int   absorbed;
    int   start_tick;
    int   first_log;
    int   previous;
    int   count;
    int   gap_low;
    int   gap_high;
    bit   gaps_ok;
    seq_t base;
    if (trace) $display("trace %0d/%0d: case_filter", cycle, now_tick);
    // A long holdoff keeps every decision below clear of the holdoff bounds.
    gcfg.holdoff_us = 8'd40;
    base = 24'h004000;
    open_group(7, base, 8'b0000_0011, 1'b0);
    child_ack(7, 0, base);
    child_ack(7, 1, base);
    chatty[7][0] = 1'b1;
    chatty[7][1] = 1'b1;
    push_data(7, base + 24'h0000FF, 1'b0);
    settle();
    sent = seen_stat[ST_NACK_SENT];
    forwarded = seen_stat[ST_NACK_FORWARDED];
    absorbed = seen_stat[ST_NACK_ABSORBED];
    first_log = nack_log.size();

    child_nack(7, 0, base, bits_of(1, 3));
    settle();
    run_ticks(1);
    push_own_nack(7, base, bits_of(2, 4));
    settle();
    start_tick = now_tick;
    run_ticks(1);
    child_nack(7, 1, base, 64'h12);
    child_nack(7, 0, base + 24'd64, bits_of(0, 0));
    child_nack(7, 0, base + 24'd128, bits_of(5, 5));
    child_nack(7, 1, base + 24'd128, bits_of(5, 6));
    settle();
    push_own_nack(7, base + 24'd192, bits_of(9, 9));
    push_own_nack(7, base + 24'd192, bits_of(9, 10));
    settle();
    check(nack_log.size() == first_log + 7, $sformatf(
          "filter: seven NACKs forwarded, %0d seen", nack_log.size() - first_log));
    if (nack_log.size() >= first_log + 7) begin
      check(nack_log[first_log].bitmap == bits_of(1, 3), "filter: first NACK whole");
      check(nack_log[first_log+1].bitmap == bits_of(4, 4), "filter: own NACK keeps only PSN 4");
      check(nack_log[first_log+2].bitmap == bits_of(0, 0), "filter: next block whole");
      check(nack_log[first_log+3].bitmap == bits_of(5, 5), "filter: first back-to-back NACK");
      check(nack_log[first_log+4].bitmap == bits_of(6, 6), "filter: second back-to-back NACK");
      check(nack_log[first_log+5].bitmap == bits_of(9, 9), "filter: first back-to-back own NACK");
      check(nack_log[first_log+6].bitmap == bits_of(10, 10),
            "filter: second back-to-back own NACK");
    end
    check(seen_stat[ST_NACK_ABSORBED] == absorbed + 1, "filter: the held NACK is absorbed");
    check(seen_stat[ST_NACK_FORWARDED] == forwarded + 4, "filter: four child NACKs forwarded");
    check(seen_stat[ST_NACK_SENT] == sent + 7, "filter: seven NACK frames counted");

    // After two holdoff times every PSN is free again.
    run_until_tick(start_tick + 2 * holdoff() + NACK_LAT_TICKS + TOL_TICKS + 1);
    child_nack(7, 1, base, bits_of(1, 4));
    settle();
    check(nack_log[nack_log.size()-1].bitmap == bits_of(1, 4),
          "filter: PSNs free after two holdoffs");
    check_rest("filter");

    // A PSN asked for every two ticks goes up once per one to two holdoffs.
    nack_free  = 1'b1;
    free_nacks = 0;
    first_log  = nack_log.size();
    absorbed   = seen_stat[ST_NACK_ABSORBED];
    for (int round = 0; round < 5 * holdoff(); round++) begin
      if (round % 2 == 0) child_nack(7, round % 4 == 0 ? 0 : 1, base + 24'd256, bits_of(7, 7));
      else push_own_nack(7, base + 24'd256, bits_of(7, 7));
      run_ticks(2);
    end
    settle();
    count = nack_log.size() - first_log;
    gap_low = holdoff() - 1;
    gap_high = 2 * holdoff() + 2 + 1;
    gaps_ok = 1'b1;
    previous = NEVER;
    for (int index = first_log; index < nack_log.size(); index++) begin
      if (previous != NEVER && (nack_log[index].tick - previous < gap_low
                                || nack_log[index].tick - previous > gap_high)) begin
        gaps_ok = 1'b0;
      end
      previous = nack_log[index].tick;
    end
    check(gaps_ok, "filter: forwards of one PSN one to two holdoffs apart");
    check(count >= (10 * holdoff()) / gap_high && count <= (10 * holdoff()) / gap_low + 1,
          $sformatf(
          "filter: %0d forwards in %0d ticks with holdoff %0d", count, 10 * holdoff(), holdoff()));
    m_stat[ST_NACK_ABSORBED] += free_nacks - count;
    check(seen_stat[ST_NACK_ABSORBED] - absorbed == free_nacks - count,
          "filter: the rest absorbed");
    nack_free = 1'b0;
    check_rest("filter holdoff");
  endtask

  task automatic case_source_ip();
    int   bad_ip;
    int   unaligned;
    int   first_log;
    seq_t before_min;
    if (trace) $display("trace %0d/%0d: case_source_ip", cycle, now_tick);
    open_group(8, 24'h006000, 8'b0000_0011, 1'b0);
    child_ack(8, 0, 24'h006000);
    child_ack(8, 1, 24'h006000);
    chatty[8][0] = 1'b1;
    chatty[8][1] = 1'b1;
    push_data(8, 24'h00603F, 1'b0);
    settle();
    bad_ip = seen_stat[ST_CHILD_BAD_IP];
    unaligned = seen_stat[ST_UNALIGNED];
    first_log = nack_log.size();
    before_min = model_min(8);
    push_sw(1'b1, 8, 2, 32'h0A0A_0A0A);
    sw_settle();
    push_frame(8, 0, OP_ACK, 24'h006010, '0, m_ip[8][0] ^ 32'h1, 0);
    push_frame(8, 2, OP_ACK, 24'h006010, '0, 32'h0A0A_0A0A, 0);
    push_frame(8, 1, OP_NACK, 24'h006000, bits_of(3, 4), m_ip[8][1] ^ 32'h0001_0000, 0);
    push_frame(8, 0, OP_ACK, 24'h006010, '0, m_ip[8][1], 0);
    child_nack(8, 0, 24'h006005, bits_of(0, 2));
    settle();
    check(seen_stat[ST_CHILD_BAD_IP] == bad_ip + 4,
          "source IP: four frames from bad addresses counted");
    check(seen_stat[ST_UNALIGNED] == unaligned + 1, "source IP: unaligned NACK base counted");
    check(nack_log.size() == first_log, "source IP: dropped NACKs are not forwarded");
    check(model_min(8) == before_min && m_ack[8][0] == 24'h006000,
          "source IP: dropped ACKs change nothing");
    check_rest("source IP");
  endtask

  task automatic case_software();
    int order[$];
    int g;
    int c;
    if (trace) $display("trace %0d/%0d: case_software", cycle, now_tick);
    for (int index = 0; index < group_count * child_count; index++) order.push_back(index);
    order.shuffle();
    active.push_back(9);
    set_ips(9);
    open_group(9, 24'h007000, 8'hFF, 1'b0);
    for (int child = 0; child < child_count; child++) begin
      child_ack(9, child, 24'h007000);
      chatty[9][child] = 1'b1;
    end
    settle();

    // Writes and reads while traffic runs. Entries in use keep their value.
    foreach (order[index]) begin
      g = order[index] / CHILDREN;
      c = order[index] % CHILDREN;
      if (m_open[g] && m_mask[g][c]) push_sw(1'b1, g, c, m_ip[g][c]);
      else if (g >= 12) push_sw(1'b1, g, c, ip_t'($urandom));
      if (index % 4 == 0) push_sw(1'b0, order[index/2] / CHILDREN, order[index/2] % CHILDREN, '0);
      random_steps(12);
    end
    for (int index = 0; index < group_count * child_count; index++) begin
      push_sw(1'b0, index / CHILDREN, index % CHILDREN, '0);
      random_steps(4);
    end
    sw_settle();
    check_rest("software");

    // A new address takes effect for the frames after its response. Child 3
    // may have fallen silent in the random steps, so its drop is decided
    // first.
    while (uncertain(9, 3)) step();
    push_sw(1'b1, 9, 3, 32'hC0A8_0103);
    sw_settle();
    push_frame(9, 3, OP_ACK, w_ack[9][3], '0, child_ip(9, 3), 0);
    child_ack(9, 3, w_ack[9][3]);
    settle();
    check_rest("software new address");
  endtask

  task automatic case_burst();
    seq_t start;
    seq_t value    [CHILDREN];
    int   first;
    int   count;
    int   ignored;
    int   accepted;
    int   waited;
    if (trace) $display("trace %0d/%0d: case_burst", cycle, now_tick);
    active.delete();
    for (int g = 0; g < group_count; g++) begin
      if (m_open[g]) close_group(g);
    end
    tx_ready_percent = 100;
    rx_gap_percent   = 0;
    settle();
    start = 24'h005000;
    count = 320;
    open_group(10, start, 8'hFF, 1'b0);
    push_data(10, start + 24'd999, 1'b0);
    push_own_ack(10, start + 24'd1000);
    for (int c = 0; c < child_count; c++) begin
      value[c] = start + seq_t'(c);
      child_ack(10, c, value[c]);
      chatty[10][c] = 1'b1;
    end
    settle();
    ignored = seen_stat[ST_ACK_IGNORED];

    // Every ACK raises the minimum by one, so a lost one would stall it.
    for (int k = 0; k < count; k++) begin
      value[k%CHILDREN] += seq_t'(CHILDREN);
      w_ack[10][k%CHILDREN] = value[k%CHILDREN];
      push_frame(10, k % CHILDREN, OP_ACK, value[k%CHILDREN], '0, m_ip[10][k%CHILDREN], 7);
    end
    first = cycle;
    accepted = 0;
    waited = 0;
    while ((rx_queue.size() != 0 || rx_valid) && waited < 20 * count) begin
      step();
      waited++;
    end
    accepted = cycle - first;
    check(accepted <= 7 * count + 16, $sformatf(
          "burst: %0d ACKs at one per 7 cycles took %0d cycles", count, accepted));
    settle();
    check(seen_stat[ST_ACK_IGNORED] == ignored, "burst: no ACK ignored");
    check(model_min(10) == start + seq_t'(count), "burst: model minimum moved once per ACK");
    run_ticks(interval() + 2 * TOL_TICKS + 2);
    check(m_r[10] == start + seq_t'(count), $sformatf(
          "burst: reported %06h, expected %06h", m_r[10], start + seq_t'(count)));
    check_rest("burst");
  endtask

  // Two groups have an ACK and a NACK each waiting behind a stalled MAC when
  // one of them closes. Nothing of the closed group may leave after the close,
  // in the output register or in the NACK queue, and the other group's frames
  // still go.
  task automatic case_close_pending();
    seq_t start[2];
    int group[2];
    int acks_before;
    if (trace) $display("trace %0d/%0d: case_close_pending", cycle, now_tick);
    group[0] = 12;
    group[1] = 13;
    start[0] = 24'h020000;
    start[1] = 24'h030000;
    for (int index = 0; index < 2; index++) begin
      open_group(group[index], start[index], 8'b0000_0001, 1'b0);
      child_ack(group[index], 0, start[index]);
    end
    settle();
    acks_before = ack_log[13].size();

    tx_ready_percent = 0;
    for (int index = 0; index < 2; index++) begin
      push_sync(group[index]);
      push_own_nack(group[index], start[index] + 24'd64, bits_of(3, 5));
    end
    while (own_nack_queue.size() != 0 || own_nack_valid || sync_queue.size() != 0) step();
    run(24);
    check(tx_valid, "close: a frame waits for the MAC");
    close_group(12);
    run(3);
    tx_ready_percent = 30;
    run(400);
    settle();
    check(ack_log[13].size() == acks_before + 1, $sformatf(
          "close: the open group answers its SYNC once, %0d ACKs", ack_log[13].size() - acks_before
          ));
    check_rest("close");
    close_group(13);
    settle();
  endtask

  // The child's ACK of b + k arrives behind k DATA, up to 15 of which still
  // wait in the tracker's segment queue. The ACK must be judged against the h
  // that the DATA bring, so it is taken and not ignored. The segment count
  // wraps at 32, so 15 is the most that may wait.
  task automatic case_ack_after_data();
    seq_t base;
    int   ignored;
    int   counts  [8] = '{7, 8, 10, 14, 18, 20, 21, 24};
    if (trace) $display("trace %0d/%0d: case_ack_after_data", cycle, now_tick);
    base = 24'h040000;
    open_group(11, base, 8'b0000_0001, 1'b0);
    child_ack(11, 0, base);
    settle();
    foreach (counts[round]) begin
      ignored  = seen_stat[ST_ACK_IGNORED];
      seg_keep = (counts[round] < 15) ? counts[round] : 15;
      for (int k = 0; k < counts[round]; k++) push_data(11, base + seq_t'(k), 1'b0);
      while (data_queue.size() > seg_keep) step();
      run(4);
      child_ack(11, 0, base + seq_t'(counts[round]));
      run(40);
      seg_keep = 0;
      base += seq_t'(counts[round]);
      push_own_ack(11, base);
      settle();
      check(seen_stat[ST_ACK_IGNORED] == ignored, $sformatf(
            "ack after data: ACK of b + %0d ignored", counts[round]));
      check(m_ack[11][0] == base, $sformatf(
            "ack after data: model took the ACK of b + %0d", counts[round]));
    end
    run_ticks(interval() + 2 * TOL_TICKS + 2);
    check(m_r[11] == base, $sformatf("ack after data: reported %06h, expected %06h", m_r[11], base
          ));
    check_rest("ack after data");
    close_group(11);
    settle();
  endtask

  // The child's ACK of s arrives right behind k DATA and a SYNC s, which
  // still wait in the tracker's queues. The SYNC raises h to s - 1, so the
  // ACK is taken. A SYNC or DATA that sets a joining group's base must also
  // be taken, with its first own ACK out, before the ACK behind it is judged.
  task automatic case_ack_after_sync();
    seq_t base;
    seq_t sync_psn;
    int   ignored;
    if (trace) $display("trace %0d/%0d: case_ack_after_sync", cycle, now_tick);
    base = 24'h00003d;
    open_group(9, base, 8'b0000_0001, 1'b0);
    child_ack(9, 0, base);
    settle();
    for (int count = 1; count <= 6; count++) begin
      for (int gap = 1; gap <= 5; gap++) begin
        ignored  = seen_stat[ST_ACK_IGNORED];
        seg_keep = count + 1;
        for (int k = 0; k < count; k++) push_data(9, base + seq_t'(k), 1'b0);
        sync_psn = base + seq_t'(count + gap);
        push_tracker_frame(9, sync_psn - 1'b1, 1'b1, 1'b0, '0);
        run(gap);
        child_ack(9, 0, sync_psn);
        run(40);
        seg_keep = 0;
        base = sync_psn;
        push_own_ack(9, base);
        settle();
        check(seen_stat[ST_ACK_IGNORED] == ignored, $sformatf(
              "ack after sync: ACK of SYNC %0d behind %0d DATA ignored", gap, count));
        check(m_ack[9][0] == base, $sformatf(
              "ack after sync: model took the ACK of SYNC %0d behind %0d DATA", gap, count));
      end
    end
    check_rest("ack after sync");
    close_group(9);
    settle();

    for (int round = 0; round < 2; round++) begin
      bit by_sync;
      by_sync = round == 1;
      base = by_sync ? 24'h000143 : 24'h000141;
      open_group(8, 24'h000100, 8'b0000_0001, 1'b1);
      settle();
      ignored  = seen_stat[ST_ACK_IGNORED];
      seg_keep = 1;
      push_tracker_frame(8, by_sync ? base - 1'b1 : base, by_sync, 1'b1, base);
      run(4);
      child_ack(8, 0, by_sync ? base : base + 1'b1);
      run(40);
      seg_keep = 0;
      settle();
      check(seen_stat[ST_ACK_IGNORED] == ignored, $sformatf(
            "ack after sync: ACK behind the joining %s ignored", by_sync ? "SYNC" : "DATA"));
      check(m_known[8][0], $sformatf("ack after sync: child reported behind the joining %s",
                                     by_sync ? "SYNC" : "DATA"));
      check_rest("ack after joining");
      close_group(8);
      settle();
    end
  endtask

  // A child ACK of group 11 waits in the aggregator for a DATA that the
  // tracker keeps queued, so the child frames behind it wait in the up queue.
  // A second ACK of group 11 is left at the head, because the checker wants
  // the offered frame held whole and the queue marks a stale head in place.
  task automatic hold_up_queue();
    seg_keep = 1;
    push_data(11, hold_psn + 24'd7, 1'b0);
    child_ack(11, 0, hold_psn + 24'd8);
    child_ack(11, 0, hold_psn + 24'd8);
    while (!(rx_accepted && int'(rx_ctl.group) == 11)) step();
    step();
    check(rx_valid && !rx_accepted && int'(rx_ctl.group) == 11, "old run: a frame of group 11 waits at the head");
    run(4);
  endtask

  task automatic release_up_queue();
    seg_keep = 0;
    hold_psn += 24'd8;
    push_own_ack(11, hold_psn);
  endtask

  // Closes a group with its child frames left in the up queue
  task automatic close_keeping_queue(input int g);
    for (int c = 0; c < child_count; c++) chatty[g][c] = 1'b0;
    close_req[g] = 1'b1;
    while (close_req[g] || disable_next[g]) step();
  endtask

  function automatic void check_counts(input int expected[STATS], input string where);
    stat_e counter;
    for (int index = 0; index < stat_count; index++) begin
      counter = stat_e'(index);
      check(seen_stat[index] == expected[index], $sformatf(
            "%s: %s counted %0d, expected %0d", where, counter.name(), seen_stat[index], expected[index]));
    end
  endfunction

  // Child ACKs and NACKs queued before a close reach the aggregator in a
  // later run of the group and must do nothing there. Sixteen closes bring
  // the epoch back to the frames' own, so only the stale mark tells them
  // apart. Each ACK would be taken in the new run and each NACK forwarded or
  // counted UNALIGNED, had it been of that run.
  task automatic case_old_run();
    seq_t start;
    seq_t next;
    epoch_t queued_epoch;
    int   counts[STATS];
    int   nacks;
    int   mark;
    int   value;
    int   tick;
    int   drops;
    int   heard;
    if (trace) $display("trace %0d/%0d: case_old_run", cycle, now_tick);
    tx_ready_percent = 100;
    rx_gap_percent   = 0;
    hold_psn = 24'h00F000;
    open_group(11, hold_psn, 8'b0000_0001, 1'b0);
    child_ack(11, 0, hold_psn);

    // Frames held in the up queue across the closes
    start = 24'h00A000;
    next  = 24'h00A200;
    open_group(9, start, 8'b0000_0111, 1'b0);
    push_data(9, start + 24'h3F, 1'b0);
    push_own_ack(9, start + 24'h40);
    for (int c = 0; c < 3; c++) child_ack(9, c, start + 24'h40);
    settle();
    counts = seen_stat;
    nacks = nack_log.size();
    queued_epoch = epoch[9];
    hold_up_queue();
    child_ack(9, 0, next - 24'h40);
    child_ack(9, 1, next + 24'h200);
    child_nack(9, 2, next + 24'h3, bits_of(0, 3));
    child_nack(9, 2, next, bits_of(0, 3));
    push_frame(9, 0, OP_ACK, next - 24'h40, '0, m_ip[9][0] ^ 32'h1, 0);
    run(8);
    check(rx_valid && !rx_ready, "old run: child frames wait behind the held ACK");
    close_keeping_queue(9);
    for (int round = 1; round < 16; round++) begin
      open_group(9, start, 8'b0000_0111, 1'b0);
      close_keeping_queue(9);
    end
    check(epoch[9] == queued_epoch, "old run: the epoch is back at that of the queued frames");
    open_group(9, next, 8'b0000_0111, 1'b0);
    child_ack(9, 1, next);
    child_ack(9, 2, next);
    release_up_queue();
    settle();
    run_ticks(8);
    check(ack_log[9].size() == 0, "old run: the restart gate still waits for child 0");
    check_counts(counts, "old run");
    check(nack_log.size() == nacks, "old run: no NACK of the old run goes upstream");
    push_data(9, next + 24'h3F, 1'b0);
    push_own_ack(9, next + 24'h40);
    for (int c = 0; c < 3; c++) child_ack(9, c, next + 24'h40);
    next_ack(9, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h00A240, $sformatf("old run: first ACK of the new run %06h is 00A240", value));
    check_rest("old run");
    close_group(9);

    // A child ACK beyond h + 1 waits in the aggregator across the closes
    start = 24'h00C000;
    next  = 24'h00C040;
    open_group(8, start, 8'b0000_0011, 1'b0);
    child_ack(8, 0, start);
    child_ack(8, 1, start);
    settle();
    counts = seen_stat;
    nacks = nack_log.size();
    seg_keep = 4;
    for (int k = 0; k < 4; k++) push_data(8, start + seq_t'(k), 1'b0);
    run(4);
    child_ack(8, 1, start + 24'd4);
    child_ack(11, 0, hold_psn);
    child_nack(8, 1, start + 24'd5, bits_of(0, 1));
    child_nack(8, 0, next, bits_of(2, 5));
    run(40);
    check(rx_valid && !rx_ready, "old run: the ACK of 00C004 waits for the DATA before it");
    close_keeping_queue(8);
    for (int round = 1; round < 16; round++) begin
      open_group(8, start, 8'b0000_0011, 1'b0);
      close_keeping_queue(8);
    end
    open_group(8, next, 8'b0000_0011, 1'b0);
    seg_keep = 0;
    settle();
    push_data(8, next + 24'h3F, 1'b0);
    push_own_ack(8, next + 24'h40);
    child_ack(8, 0, next + 24'h40);
    settle();
    run_ticks(8);
    check(ack_log[8].size() == 0, "old run: the restart gate waits for child 1 after its held ACK");
    check_counts(counts, "old run held ACK");
    check(nack_log.size() == nacks, "old run: no NACK behind the held ACK goes upstream");
    child_ack(8, 1, next + 24'h40);
    next_ack(8, 6 * TICK_CYCLES + DUE_CYCLES, value, tick);
    check(value == 32'h00C080, $sformatf("old run: first ACK after the held ACK %06h is 00C080", value));
    check_rest("old run held ACK");
    close_group(8);

    // Reports queued before the tracker stops the group, which stays enabled
    // here. Child 1 was last heard before them, so it must be dropped
    // MISSED_LIMIT to MISSED_LIMIT + 1 intervals after that.
    start = 24'h00E000;
    open_group(12, start, 8'b0000_0011, 1'b0);
    push_data(12, start + 24'h3F, 1'b0);
    push_own_ack(12, start + 24'h30);
    child_ack(12, 0, start + 24'h40);
    chatty[12][0] = 1'b1;
    child_ack(12, 1, start + 24'h10);
    settle();
    drops = seen_stat[ST_CHILD_DROP];
    heard = m_heard[12][1];
    run_until_tick(heard + interval() + interval() / 2);
    counts = seen_stat;
    nacks = nack_log.size();
    mark = ack_log[12].size();
    hold_up_queue();
    child_nack(12, 1, start, bits_of(5, 6));
    child_nack(12, 1, start + 24'd7, bits_of(0, 1));
    child_ack(12, 1, start + 24'h20);
    run(4);
    stop_next[12] = 1'b1;
    run(4);
    release_up_queue();
    while (rx_queue.size() != 0 || rx_valid) step();
    run(16);
    check(now_tick < heard + limit() * interval(), "old run: stale reports taken before child 1 can be dropped");
    check_counts(counts, "old run stop");
    check(nack_log.size() == nacks, "old run: no NACK of before the stop goes upstream");
    run_until_tick(heard + (limit() + 1) * interval() + TOL_TICKS + 2);
    check(seen_stat[ST_CHILD_DROP] == drops + 1,
          "old run: child 1, heard only through reports of before the stop, is dropped");
    for (int index = mark; index < ack_log[12].size(); index++) begin
      check(ack_log[12][index].psn != start + 24'h20, "old run: the ACK of before the stop moves no minimum");
    end
    check_rest("old run stop");
    close_group(12);
    close_group(11);
    settle();
  endtask

  task automatic case_reset();
    if (trace) $display("trace %0d/%0d: case_reset", cycle, now_tick);
    active.push_back(10);
    random_steps(300);
    reset_dut();
    wait_init();
    push_sw(1'b0, 10, 3, '0);
    sw_settle();
    check(sw_done > 0, "reset: access in the first cycle after init answered");
    set_ips(11);
    open_group(11, 24'hFF_FF00, 8'b0000_0101, 1'b0);
    child_ack(11, 0, 24'hFF_FF00);
    child_ack(11, 2, 24'hFF_FF00);
    chatty[11][0] = 1'b1;
    chatty[11][2] = 1'b1;
    active.delete();
    active.push_back(11);
    random_steps(3000);
    check_rest("reset");
  endtask

  task automatic test_directed();
    case_init();
    case_wrap();
    case_triggers();
    case_gate();
    case_readmit();
    case_acceptance();
    case_readmit_partial();
    case_liveness();
    case_filter();
    case_source_ip();
    case_software();
    case_burst();
    case_close_pending();
    case_ack_after_data();
    case_ack_after_sync();
    case_old_run();
    case_reset();
  endtask

  // RANDOM TRAFFIC
  function automatic bit any_silent(input int g);
    for (int c = 0; c < child_count; c++) begin
      if (m_mask[g][c] && !chatty[g][c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pick_child(input int g, input bit want_chatty);
    int candidates[$];
    for (int c = 0; c < child_count; c++) begin
      if (!m_mask[g][c]) continue;
      if (want_chatty && chatty[g][c] && m_known[g][c] && m_alive[g][c]) candidates.push_back(c);
      if (!want_chatty && !chatty[g][c]) candidates.push_back(c);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // A child reports at most the driven highest PSN + 1, which only grows,
  // so the acceptance bound holds whenever the node decides.
  function automatic seq_t ack_cap(input int g);
    seq_t cap;
    cap = seq_t'(highest[g]) + 1'b1;
    if (earlier(m_r[g] + seq_t'(400), cap)) cap = m_r[g] + seq_t'(400);
    return cap;
  endfunction

  function automatic void random_nack(input int g, input bit from_child);
    int      c;
    int      blocks;
    int      index;
    seq_t    base;
    bitmap_t bits;
    int      first;
    c = 0;
    if (from_child) begin
      c = pick_child(g, 1'b1);
      if (c < 0) return;
    end
    blocks = distance(floor64(m_r[g]), floor64(w_high[g])) / BLOCK_PSNS;
    if (blocks < 0 || blocks > 7) return;
    base  = floor64(m_r[g]) + seq_t'(BLOCK_PSNS * pick(0, blocks));
    index = int'(base[BLOCK_SHIFT+:BLOCK_IDX_W]);
    if (alias_tick[g][index] != NEVER && alias_base[g][index] != base
        && now_tick - alias_tick[g][index] < 2 * holdoff() + NACK_LAT_TICKS + 2 * PRESENT_TICKS + 8) begin
      return;
    end
    alias_tick[g][index] = now_tick;
    alias_base[g][index] = base;
    bits = '0;
    first = pick(0, 60);
    for (int i = first; i < first + 4 && i < bit_count; i++) begin
      if (chance(60)) bits[i] = 1'b1;
    end
    if (chance(30)) bits[pick(0, 63)] = 1'b1;
    bits = sharp_bits(g, base, bits);
    if (bits == '0) return;
    if (!from_child) begin
      push_own_nack(g, base, bits);
    end else if (chance(8)) begin
      child_nack(g, c, base + seq_t'(pick(1, 63)), bits);
    end else begin
      child_nack(g, c, base, bits);
    end
  endfunction

  function automatic void random_action(input int g);
    int   roll;
    int   c;
    int   span;
    seq_t value;
    seq_t cap;
    if (!m_open[g]) return;
    if (base_tick[g] != NEVER) begin
      if (now_tick >= base_tick[g]) begin
        push_data(g, base_psn[g], 1'b0);
        push_own_ack(g, base_psn[g]);
        base_tick[g] = NEVER;
      end
      return;
    end
    if (!m_own_known[g]) return;
    for (int child = 0; child < child_count; child++) begin
      if (report_tick[g][child] != NEVER && now_tick >= report_tick[g][child]) begin
        cap   = ack_cap(g);
        value = m_r[g] + seq_t'(pick(0, 8));
        if (earlier(cap, value)) value = cap;
        child_ack(g, child, value);
        chatty[g][child] = 1'b1;
        report_tick[g][child] = NEVER;
      end
    end
    roll = pick(0, 86);
    if (roll < 20) begin
      if (now_tick >= pause_until[g] && distance(m_r[g], w_src[g]) < 380) begin
        value = w_high[g] + seq_t'(pick(1, 3));
        push_data(g, value, chance(10));
        if (chance(40)) w_src[g] = value + seq_t'(pick(1, 3));
        if (data_queue[data_queue.size()-1].last)
          pause_until[g] = now_tick + pick(quiet_time(), 3 * quiet_time());
      end
    end else if (roll < 35) begin
      cap = any_silent(g) ? w_high[g] : w_high[g] + 1'b1;
      if (earlier(w_own[g], cap)) begin
        span = distance(w_own[g], cap);
        push_own_ack(g, w_own[g] + seq_t'(pick(1, span < 24 ? span : 24)));
      end
    end else if (roll < 60) begin
      c = pick_child(g, 1'b1);
      if (c >= 0) begin
        cap   = ack_cap(g);
        value = w_ack[g][c] + seq_t'(pick(0, 12));
        if (earlier(cap, value)) value = cap;
        if (earlier(value, w_ack[g][c])) value = w_ack[g][c];
        child_ack(g, c, value);
      end
    end else if (roll < 63) begin
      c = pick_child(g, 1'b1);
      if (c >= 0 && m_ack[g][c] == w_ack[g][c]) begin
        if (chance(50))
          push_frame(g, c, OP_ACK, w_ack[g][c] - seq_t'(pick(1, 100)), '0, m_ip[g][c], 0);
        else
          push_frame(g, c, OP_ACK, w_src[g] + seq_t'(WINDOW_PSNS + pick(1, 3000)), '0, m_ip[g][c],
                     0);
      end
    end else if (roll < 65) begin
      c = pick(0, CHILDREN - 1);
      if (!m_mask[g][c] || chatty[g][c]) begin
        push_frame(g, c, chance(50) ? OP_ACK : OP_NACK, floor64(w_high[g]), 64'h1,
                   m_mask[g][c] ? m_ip[g][c] ^ 32'h100 : m_ip[g][c], 0);
      end
    end else if (roll < 73) begin
      random_nack(g, 1'b1);
    end else if (roll < 78) begin
      random_nack(g, 1'b0);
    end else if (roll < 79) begin
      if (now_tick - sync_tick[g] >= 8) begin
        push_sync(g);
        sync_tick[g] = now_tick;
      end
    end else if (roll < 81) begin
      c = pick(0, CHILDREN - 1);
      if (chance(50)) push_sw(1'b0, pick(0, GROUPS - 1), c, '0);
      else if (m_mask[g][c]) push_sw(1'b1, g, c, m_ip[g][c]);
      else push_sw(1'b1, g, c, ip_t'($urandom));
    end else if (roll < 82) begin
      c = pick_child(g, 1'b1);
      if (c >= 0 && m_gate[g] && !m_broken[g][c] && m_last_ack[g][c] && m_ack[g][c] == w_ack[g][c]
          && earlier(
              m_ack[g][c], seq_t'(highest[g]) + 1'b1
          ) && !earlier(
              w_high[g], w_own[g]
          ) && w_own[g] != w_high[g] + 1'b1 && own_ack_queue.size() == 0 &&
              data_queue.size() == 0) begin
        chatty[g][c] = 1'b0;
      end
    end else if (roll < 84) begin
      c = pick_child(g, 1'b0);
      if (c >= 0 && !m_alive[g][c] && now_tick - m_drop_tick[g][c] > 2) begin
        value = model_min(g);
        if (earlier(value, m_ack[g][c])) value = m_ack[g][c];
        value = value + seq_t'(pick(0, 4));
        if (!earlier(seq_t'(highest[g]) + 1'b1, value) && distance(m_r[g], value) < 400) begin
          child_ack(g, c, value);
          chatty[g][c] = 1'b1;
        end
      end
    end else if (roll < 86) begin
      tx_ready_percent = pick(40, 100);
    end else if (roll < 87) begin
      rx_gap_percent = pick(0, 30);
    end
  endfunction

  task automatic random_steps(input int cycles);
    repeat (cycles) begin
      if (active.size() != 0 && rx_queue.size() < 8 && chance(35)) begin
        random_action(active[$urandom_range(active.size()-1, 0)]);
      end
      step();
    end
  endtask

  task automatic open_random(input int g);
    bit   [CHILDREN-1:0] mask;
    bit                  joining;
    seq_t                start;
    for (int c = 0; c < child_count; c++) push_sw(1'b1, g, c, ip_t'($urandom));
    sw_settle();
    mask = chance(10) ? '0 : CHILDREN'($urandom);
    joining = chance(30);
    start = chance(30) ? seq_t'(24'hFF_FE00) + seq_t'(pick(0, 1023)) : seq_t'($urandom);
    open_group(g, start, mask, joining);
    if (joining) begin
      base_tick[g] = now_tick + pick(2, 12);
      base_psn[g] = start + seq_t'(pick(0, 100));
      w_src[g] = base_psn[g];
      if (mask[0] && base_tick[g] - now_tick > 6) child_ack(g, 0, base_psn[g]);
    end
    // Children report well inside one interval fewer than the gate time, or
    // stay silent through the gate.
    for (int c = 0; c < child_count; c++) begin
      if (!mask[c]) continue;
      if (chance(15)) continue;
      report_tick[g][c] = pick(joining ? base_tick[g] + 2 : now_tick + 1,
                               m_open_tick[g] + (limit() - 1) * interval() - 6);
    end
  endtask

  task automatic reset_dut();
    #2;
    rst_n = 1'b0;
    rx_valid = 1'b0;
    own_nack_valid = 1'b0;
    own_ack_valid = 1'b0;
    data_valid = 1'b0;
    sync_valid = 1'b0;
    req_valid = 1'b0;
    grp_ctl = '0;
    grp_open = '0;
    grp_close = '0;
    epoch = '0;
    model_reset();
    repeat (3) @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done && waited < 2 * INIT_LIMIT) begin
      step();
      waited++;
    end
    check(init_done && waited <= INIT_LIMIT + 4, $sformatf("init done after %0d cycles", waited));
  endtask

  // Each seed starts from a reset with its own timing settings.
  task automatic test_seed(input int seed);
    int g;
    int reset_at;
    int failed_before;
    failed_before = failed;
    void'($urandom(seed * 7919));
    reset_dut();
    gcfg.ack_interval_us = 12'(24 + 6 * ((seed + 1) % 3));
    gcfg.missed_limit = 4'(2 + seed % 3);
    gcfg.holdoff_us = 8'(pick(10, 16));
    gcfg.ack_quiet_us = 8'(pick(3, 8));
    $display(
        "seed %0d: ACK_INTERVAL %0d, MISSED_LIMIT %0d, HOLDOFF %0d, ACK_QUIET %0d, tick every %0d cycles",
        seed, gcfg.ack_interval_us, gcfg.missed_limit, gcfg.holdoff_us, gcfg.ack_quiet_us,
        TICK_CYCLES);
    wait_init();
    for (int round = 0; round < 8; round++) begin
      settle();
      active.delete();
      for (int group = 0; group < group_count; group++) begin
        if (!m_open[group]) continue;
        if (chance(30)) close_group(group);
        else active.push_back(group);
      end
      repeat (pick(
          1, 3
      )) begin
        g = pick(0, GROUPS - 1);
        if (m_open[g]) continue;
        open_random(g);
        active.push_back(g);
      end
      reset_at = (round == 5) ? pick(500, 5000) : -1;
      for (int chunk = 0; chunk < 60; chunk++) begin
        if (reset_at >= 0 && chunk * 100 >= reset_at) begin
          reset_dut();
          wait_init();
          push_sw(1'b0, pick(0, GROUPS - 1), pick(0, CHILDREN - 1), '0);
          active.delete();
          reset_at = -1;
          break;
        end
        random_steps(100);
      end
      check_rest($sformatf("seed %0d round %0d", seed, round));
    end
    $display("seed %0d: %0d checks failed", seed, failed - failed_before);
  endtask

  // +SEED=<n> runs one of the three seeds alone.
  task automatic test_random();
    int only;
    if (!$value$plusargs("SEED=%d", only)) only = 0;
    for (int seed = 1; seed <= 3; seed++) begin
      if (only == 0 || only == seed) test_seed(seed);
    end
  endtask

  // MAIN
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (test_name != "directed" && test_name != "random") begin
      $display("ERROR no test named '%s': give +TEST=directed or +TEST=random", test_name);
      $fatal(1, "TEST FAILED");
    end
    void'($urandom(7919 + ((test_name == "random") ? 1 : 0)));
    group_count = GROUPS;
    child_count = CHILDREN;
    bit_count = BLOCK_PSNS;
    stat_count = STATS;
    irq_count = IRQ_CAUSES;
    block_count = WINDOW_BLOCKS;
    passed = 0;
    failed = 0;
    cycle = 0;
    now_tick = 0;
    acks_seen = 0;
    nacks_seen = 0;
    frames_sent = 0;
    sync_answers = 0;
    sw_done = 0;
    started = 1'b0;
    trace = $test$plusargs("trace");
    rx_offer_cycle = 0;
    rst_n = 1'b1;
    tick_us = 1'b0;
    gcfg = '0;
    gcfg.prescale = 7'd95;
    gcfg.holdoff_us = 8'd10;
    gcfg.ack_interval_us = 12'd20;
    gcfg.ack_quiet_us = 8'd4;
    gcfg.missed_limit = 4'd2;
    gcfg.supp_interval_us = 8'd16;
    gcfg.retry_us = 8'd80;
    gcfg.tail_interval_us = 12'd50;
    grp_ctl = '0;
    grp_open = '0;
    grp_close = '0;
    rx_valid = 1'b0;
    rx_ctl = '0;
    own_ack_valid = 1'b0;
    own_ack = '0;
    own_nack_valid = 1'b0;
    own_nack = '0;
    highest = '0;
    epoch = '0;
    data_valid = 1'b0;
    data_group = '0;
    data_last = 1'b0;
    sync_valid = 1'b0;
    sync_group = '0;
    tx_ready = 1'b1;
    req_valid = 1'b0;
    req_write = 1'b0;
    req_addr = '0;
    req_wdata = '0;
    tx_ready_percent = 100;
    rx_gap_percent = 0;
    for (int g = 0; g < group_count; g++) begin
      w_src[g]  = '0;
      w_high[g] = '0;
      w_own[g]  = '0;
      for (int c = 0; c < child_count; c++) begin
        w_ack[g][c] = '0;
        w_partial[g][c] = 1'b0;
        m_heard[g][c] = 0;
        m_drop_tick[g][c] = 0;
      end
    end
    model_reset();
    started = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2;
    rst_n = 1'b1;

    case (test_name)
      "directed": test_directed();
      "random":   test_random();
      default: begin
        $display("ERROR no test named '%s': give +TEST=directed or +TEST=random", test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase

    $display("%0d frames upstream (%0d ACK, %0d NACK), %0d SYNC answers, %0d software accesses",
             frames_sent, acks_seen, nacks_seen, sync_answers, sw_done);
    $display("drops %0d, readmits %0d, ignored %0d, bad address %0d, absorbed %0d",
             seen_stat[ST_CHILD_DROP], seen_stat[ST_CHILD_READMIT], seen_stat[ST_ACK_IGNORED],
             seen_stat[ST_CHILD_BAD_IP], seen_stat[ST_NACK_ABSORBED]);
    $display("%0d passed, %0d failed in %0d cycles", passed, failed, cycle);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
