// CONFIRM queue with merging, and the control frame output for CONFIRM and SYNC.
module sal_repair_ctl
  import sal_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic    [GROUPS-1:0] regs_ctl_grp_open,
    input  logic    [GROUPS-1:0] regs_ctl_grp_close,
    input  logic                 dma_ctl_error_valid,
    input  group_t               dma_ctl_error_group,
    input  logic                 nack_ctl_push_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_ctl_t              nack_ctl_push,        // the opcode is set here
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [       2:0] ctl_nack_free,
    input  logic    [GROUPS-1:0] tail_ctl_sync,
    output logic    [GROUPS-1:0] ctl_tail_sync_taken,
    input  psn_t    [GROUPS-1:0] sched_ctl_next,
    output logic                 ctl_tx_valid,
    output tx_ctl_t              ctl_tx,
    input  logic                 tx_ctl_ready,
    output logic                 ctl_regs_tail_probe
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned CTL_W = $bits(tx_ctl_t);

  typedef tx_ctl_t [ENTRIES-1:0] queue_t;
  typedef logic [ENTRIES*CTL_W-1:0] queue_bits_t;

  typedef struct packed {
    queue_t             entry;
    logic [ENTRIES-1:0] alive;
    logic [COUNT_W-1:0] count;
    logic [ENTRIES-1:0] merge_hit;
  } queue_next_t;

  // QUEUE
  queue_t                      entry_q;
  queue_t                      entry_d;
  logic    [ENTRIES*CTL_W-1:0] entry_q_bits;
  logic    [ENTRIES*CTL_W-1:0] entry_d_bits;
  logic    [      ENTRIES-1:0] alive_q;
  logic    [      ENTRIES-1:0] alive_d;
  logic    [      COUNT_W-1:0] count_q;
  logic    [      COUNT_W-1:0] count_d;
  // The merge of the chosen outcome is read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [      ENTRIES-1:0] merge_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        head_valid;
  logic                        head_live;
  logic                        head_pop;
  logic    [      ENTRIES-1:0] entry_reset;
  logic                        push_live;

  // GROUP EVENTS
  logic    [       GROUPS-1:0] group_event;  // opened, closed or stopped
  logic    [       GROUPS-1:0] blocked_q;  // closed or stopped, until opened

  // OUTPUT
  logic                        out_valid_q;
  logic                        out_free;
  tx_ctl_t                     out_d;
  tx_ctl_t                     out_q;
  logic                        load_confirm;
  logic                        load_sync;
  logic                        load_sync_live;
  logic                        out_withdraw;
  logic                        prefer_sync_q;
  logic                        sync_valid;
  group_t                      sync_group;

  // SYNC ROUND ROBIN
  logic    [       GROUPS-1:0] sync_passed_q;  // groups up to the last SYNC taken
  logic    [       GROUPS-1:0] sync_passed_d;
  logic    [       GROUPS-1:0] sync_request;
  logic    [       GROUPS-1:0] sync_later;
  logic    [       GROUPS-1:0] sync_grant;

  function automatic logic [GROUPS-1:0] lowest_set(input logic [GROUPS-1:0] request);
    logic [GROUPS-1:0] lowest;
    for (int unsigned bit_index = 0; bit_index < GROUPS; bit_index++) begin
      lowest[bit_index] = request[bit_index] && ((request & ~({GROUPS{1'b1}} << bit_index)) == '0);
    end
    return lowest;
  endfunction

  // GROUP EVENTS
  // A closed or stopped group offers nothing until it is opened again. Every
  // queued CONFIRM of the group is marked dead at the event and dropped when
  // it reaches the head, so none of them outlives a later open.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_event
    assign group_event[g] = regs_ctl_grp_open[g] || regs_ctl_grp_close[g]
        || (dma_ctl_error_valid && (dma_ctl_error_group == group_t'(g)));

    sal_reg u_blocked (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_event[g]),
        .d    (!regs_ctl_grp_open[g]),
        .q    (blocked_q[g])
    );
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry_reset
    assign entry_reset[entry] = group_event[entry_q[entry].group];
  end

  // A push never comes from a group in its open or close cycle, but an AXI
  // error stop comes from the DMA, so a push can meet it and is dropped.
  assign push_live = nack_ctl_push_valid && !blocked_q[nack_ctl_push.group]
      && !(dma_ctl_error_valid && (dma_ctl_error_group == nack_ctl_push.group));

  // OUTPUT CHOICE
  assign out_free = !out_valid_q || tx_ctl_ready;
  assign head_valid = count_q != '0;
  assign head_live = head_valid && alive_q[0] && !entry_reset[0];

  // The pick is one-hot from the flops of the requests and of the passed
  // groups, because its decode loads the tail unit's spacing counts late in
  // the cycle.
  assign sync_request = tail_ctl_sync & ~blocked_q;
  assign sync_valid = sync_request != '0;
  assign sync_later = sync_request & ~sync_passed_q;
  assign sync_grant = (sync_later != '0) ? lowest_set(sync_later) : lowest_set(sync_request);

  always_comb begin
    sync_group = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      sync_group = sync_group | (sync_grant[g] ? group_t'(g) : group_t'(0));
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_sync_passed
    assign sync_passed_d[g] = |sync_grant[GROUPS-1:g];
  end

  // A SYNC yields to a head that was alive at the start of the cycle. An
  // open or close pulse arrives too late to steer the SYNC and the tail
  // spacing behind it, so a head dropped in that cycle can put the SYNC
  // behind the next CONFIRM.
  assign load_sync = out_free && sync_valid && (prefer_sync_q || !(head_valid && alive_q[0]));
  assign load_sync_live = load_sync && ((sync_grant & group_event) == '0);
  assign load_confirm = out_free && head_live && !load_sync;
  assign head_pop = load_confirm || (head_valid && !head_live);

  // QUEUE UPDATE
  // The head leaves first, then a push merges into a remaining entry or takes
  // the first free one. A live push never comes from a group in its event
  // cycle, so the merge compare leaves the event out.
  function automatic queue_next_t queue_update(
      input logic pop, input logic push_valid, input queue_t entry_now,
      input logic [ENTRIES-1:0] alive_now, input logic [COUNT_W-1:0] count_now,
      input logic [ENTRIES-1:0] reset_now, input tx_ctl_t push);
    queue_next_t next;
    logic [ENTRIES-1:0] alive_kept;
    logic [COUNT_W-1:0] count_popped;
    next.entry = entry_now;
    alive_kept = alive_now;
    next.alive = alive_now & ~reset_now;
    if (pop) begin
      for (int unsigned entry = 0; entry + 1 < ENTRIES; entry++) begin
        next.entry[entry] = entry_now[entry+1];
        alive_kept[entry] = alive_now[entry+1];
        next.alive[entry] = alive_now[entry+1] && !reset_now[entry+1];
      end
      alive_kept[ENTRIES-1] = 1'b0;
      next.alive[ENTRIES-1] = 1'b0;
    end
    count_popped = count_now - COUNT_W'(pop);
    next.count = count_popped;

    next.merge_hit = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      next.merge_hit[entry] = push_valid && (COUNT_W'(entry) < count_popped) && alive_kept[entry]
          && (next.entry[entry].group == push.group) && (next.entry[entry].psn == push.psn)
          && (next.entry[entry].flags.released == push.flags.released);
    end

    if (push_valid) begin
      if (next.merge_hit != '0) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (next.merge_hit[entry]) begin
            next.entry[entry].bitmap = next.entry[entry].bitmap | push.bitmap;
          end
        end
      end else begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (COUNT_W'(entry) == count_popped) begin
            next.entry[entry]        = push;
            next.entry[entry].opcode = OP_CONFIRM;
            next.alive[entry]        = 1'b1;
          end
        end
        next.count = count_popped + 1'b1;
      end
    end
    return next;
  endfunction

  // Every outcome of the head and the push is built, and the two late
  // decisions only select one. The head decision follows an open or close
  // pulse from APB, and the push follows the repair pipeline's group reset
  // and the AXI error stop.
  always_comb begin
    queue_next_t outcome[2][2];
    for (int pop = 0; pop < 2; pop++) begin
      for (int push = 0; push < 2; push++) begin
        outcome[pop][push] =
            queue_update(pop[0], push[0], entry_q, alive_q, count_q, entry_reset, nack_ctl_push);
      end
    end
    {entry_d, alive_d, count_d, merge_hit} = outcome[head_pop][push_live];
  end

  sal_reg_nr #(
      .WIDTH(ENTRIES * CTL_W)
  ) u_entry (
      .clk(clk),
      .en (head_pop || push_live),
      .d  (entry_d_bits),
      .q  (entry_q_bits)
  );

  assign entry_d_bits = queue_bits_t'(entry_d);
  assign entry_q = queue_t'(entry_q_bits);

  sal_reg #(
      .WIDTH(ENTRIES)
  ) u_alive (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (alive_d != alive_q),
      .d    (alive_d),
      .q    (alive_q)
  );

  sal_reg #(
      .WIDTH(COUNT_W)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (count_d != count_q),
      .d    (count_d),
      .q    (count_q)
  );

  assign ctl_nack_free = COUNT_W'(ENTRIES) - count_q;

  // OUTPUT REGISTER
  always_comb begin
    out_d = entry_q[0];
    if (load_sync) begin
      out_d.opcode = OP_SYNC;
      out_d.flags  = '0;
      out_d.group  = sync_group;
      out_d.psn    = '0;
      out_d.bitmap = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        out_d.psn = out_d.psn | (sync_grant[g] ? sched_ctl_next[g] : psn_t'(0));
      end
    end
  end

  // The registered CONFIRM or SYNC is withdrawn at an event of its group
  // while the transmitter has not taken it. The transmitter cancels one taken
  // in that cycle itself. A SYNC chosen in the event cycle is not loaded,
  // because it would carry the next PSN of the old run.
  assign out_withdraw = out_valid_q && !tx_ctl_ready && group_event[out_q.group];

  sal_reg u_out_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_sync || load_confirm || (out_valid_q && tx_ctl_ready) || out_withdraw),
      .d    (load_sync_live || load_confirm),
      .q    (out_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(CTL_W)
  ) u_out (
      .clk(clk),
      .en (load_sync || load_confirm),
      .d  (out_d),
      .q  (out_q)
  );

  // CONFIRM and SYNC take turns when both wait.
  sal_reg u_prefer_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_sync || load_confirm),
      .d    (load_confirm),
      .q    (prefer_sync_q)
  );

  sal_reg #(
      .WIDTH(GROUPS)
  ) u_sync_passed (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_sync),
      .d    (sync_passed_d),
      .q    (sync_passed_q)
  );

  assign ctl_tx_valid = out_valid_q;
  assign ctl_tx = out_q;
  assign ctl_tail_sync_taken = {GROUPS{load_sync}} & sync_grant;
  assign ctl_regs_tail_probe = load_sync_live;

endmodule
