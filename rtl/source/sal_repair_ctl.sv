// CONFIRM queue with merging, and the control frame output for CONFIRM and SYNC.
module sal_repair_ctl
  import sal_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic    [GROUPS-1:0] regs_ctl_grp_open,
    input  logic    [GROUPS-1:0] regs_ctl_grp_close,
    input  logic                 nack_ctl_push_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_ctl_t              nack_ctl_push,        // the opcode is set here
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [       2:0] ctl_nack_free,
    input  logic    [GROUPS-1:0] tail_ctl_sync,
    output logic                 ctl_tail_sync_taken,
    output group_t               ctl_tail_sync_group,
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

  // QUEUE
  queue_t                      entry_q;
  queue_t                      entry_d;
  logic    [ENTRIES*CTL_W-1:0] entry_q_bits;
  logic    [ENTRIES*CTL_W-1:0] entry_d_bits;
  logic    [      ENTRIES-1:0] alive_q;
  logic    [      ENTRIES-1:0] alive_d;
  logic    [      COUNT_W-1:0] count_q;
  logic    [      COUNT_W-1:0] count_d;
  logic    [      COUNT_W-1:0] count_popped;
  logic    [      ENTRIES-1:0] merge_hit;
  logic                        head_valid;
  logic                        head_live;
  logic                        head_pop;
  logic    [      ENTRIES-1:0] entry_reset;

  // OUTPUT
  logic                        out_valid_q;
  logic                        out_free;
  tx_ctl_t                     out_d;
  tx_ctl_t                     out_q;
  logic                        load_confirm;
  logic                        load_sync;
  logic                        prefer_sync_q;
  group_t                      sync_rr_q;
  logic                        sync_valid;
  group_t                      sync_group;

  function automatic logic [GROUP_W:0] rr_pick(input logic [GROUPS-1:0] request,
                                               input group_t start);
    logic [2*GROUPS-1:0] doubled;
    doubled = {request, request} >> start;
    for (int unsigned step = 0; step < GROUPS; step++) begin
      if (doubled[step]) begin
        return {1'b1, start + group_t'(step)};
      end
    end
    return '0;
  endfunction

  // A queued CONFIRM of a group that is opened or closed is dropped when it
  // reaches the head.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry_reset
    assign entry_reset[entry] = regs_ctl_grp_open[entry_q[entry].group]
        || regs_ctl_grp_close[entry_q[entry].group];
  end

  // OUTPUT CHOICE
  assign out_free = !out_valid_q || tx_ctl_ready;
  assign head_valid = count_q != '0;
  assign head_live = head_valid && alive_q[0] && !entry_reset[0];
  assign {sync_valid, sync_group} = rr_pick(tail_ctl_sync, sync_rr_q);
  assign load_sync = out_free && sync_valid && (prefer_sync_q || !head_live);
  assign load_confirm = out_free && head_live && !load_sync;
  assign head_pop = load_confirm || (head_valid && !head_live);

  // QUEUE UPDATE
  // The head leaves first, then a push merges into a remaining entry or takes
  // the first free one.
  always_comb begin
    entry_d = entry_q;
    alive_d = alive_q & ~entry_reset;
    if (head_pop) begin
      for (int unsigned entry = 0; entry + 1 < ENTRIES; entry++) begin
        entry_d[entry] = entry_q[entry+1];
        alive_d[entry] = alive_q[entry+1] && !entry_reset[entry+1];
      end
      alive_d[ENTRIES-1] = 1'b0;
    end
    count_popped = count_q - COUNT_W'(head_pop);
    count_d = count_popped;

    merge_hit = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      merge_hit[entry] = nack_ctl_push_valid && (COUNT_W'(entry) < count_popped) && alive_d[entry]
          && (entry_d[entry].group == nack_ctl_push.group)
          && (entry_d[entry].psn == nack_ctl_push.psn)
          && (entry_d[entry].flags.released == nack_ctl_push.flags.released);
    end

    if (nack_ctl_push_valid) begin
      if (merge_hit != '0) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (merge_hit[entry]) begin
            entry_d[entry].bitmap = entry_d[entry].bitmap | nack_ctl_push.bitmap;
          end
        end
      end else begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (COUNT_W'(entry) == count_popped) begin
            entry_d[entry]        = nack_ctl_push;
            entry_d[entry].opcode = OP_CONFIRM;
            alive_d[entry]        = 1'b1;
          end
        end
        count_d = count_popped + 1'b1;
      end
    end
  end

  sal_reg_nr #(
      .WIDTH(ENTRIES * CTL_W)
  ) u_entry (
      .clk(clk),
      .en (head_pop || nack_ctl_push_valid),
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
      out_d.psn    = sched_ctl_next[sync_group];
      out_d.bitmap = '0;
    end
  end

  sal_reg u_out_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_sync || load_confirm || (out_valid_q && tx_ctl_ready)),
      .d    (load_sync || load_confirm),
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
      .WIDTH(GROUP_W)
  ) u_sync_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_sync),
      .d    (sync_group + 1'b1),
      .q    (sync_rr_q)
  );

  assign ctl_tx_valid = out_valid_q;
  assign ctl_tx = out_q;
  assign ctl_tail_sync_taken = load_sync;
  assign ctl_tail_sync_group = sync_group;
  assign ctl_regs_tail_probe = load_sync;

endmodule
