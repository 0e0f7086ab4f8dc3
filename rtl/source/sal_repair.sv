// Repair engine: ACK and NACK handling, repair-pending bitmaps and repair pops.
module sal_repair
  import sal_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        tick_us,
    // Only the holdoff and tail interval are read from the global configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gcfg_t                       regs_repair_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  grp_ctl_t   [    GROUPS-1:0] regs_repair_grp_ctl,
    input  logic       [    GROUPS-1:0] regs_repair_grp_open,
    input  logic       [    GROUPS-1:0] regs_repair_grp_close,
    input  logic                        dma_repair_error_valid,
    input  group_t                      dma_repair_error_group,
    output logic                        repair_init_done,
    input  logic                        rx_repair_ctl_valid,
    // Only the opcode, group, PSN, PARTIAL flag, bitmap and stale mark are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctl_evt_t                    rx_repair_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        repair_rx_ctl_ready,
    input  psn_t       [    GROUPS-1:0] sched_repair_next,
    input  logic       [    GROUPS-1:0] sched_repair_blocked,
    input  logic                        sched_repair_data_valid,
    input  group_t                      sched_repair_data_group,
    input  logic                        tx_repair_data_valid,
    input  group_t                      tx_repair_data_group,
    input  logic                        tx_repair_data_last,
    output logic       [    GROUPS-1:0] repair_tx_last_ok,
    input  logic                        sched_repair_req_valid,
    input  group_t                      sched_repair_req_group,
    output logic                        repair_sched_rsp_valid,
    output logic                        repair_sched_rsp_found,
    output psn_t                        repair_sched_rsp_psn,
    output logic       [    GROUPS-1:0] repair_sched_pending,
    output psn_t       [    GROUPS-1:0] repair_sched_cumack,
    input  psn_hold_t                   sched_repair_hold,
    input  psn_hold_t  [  TX_SLOTS-1:0] dma_repair_busy,
    output psn_t       [    GROUPS-1:0] repair_regs_released,
    output logic                        repair_tx_ctl_valid,
    output tx_ctl_t                     repair_tx_ctl,
    input  logic                        tx_repair_ctl_ready,
    output logic                        repair_dma_release_valid,
    output group_psn_t                  repair_dma_release,
    input  logic                        dma_repair_release_ready,
    output logic       [     STATS-1:0] repair_regs_stat,
    output logic       [IRQ_CAUSES-1:0] repair_regs_irq
);

  localparam int unsigned RAM_WORDS = GROUPS * WINDOW_BLOCKS;
  localparam int unsigned RAM_ADDR_W = GROUP_W + BLOCK_IDX_W;
  typedef logic [WINDOW_BLOCKS-1:0] summary_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;

  typedef enum logic [1:0] {
    EVT_ACK,
    EVT_NACK,
    EVT_POP
  } evt_kind_e;

  typedef struct packed {
    evt_kind_e kind;
    group_t    group;
    psn_t      psn;      // ACK value or NACK base
    logic      partial;  // ACK
    bitmap_t   bitmap;
  } evt_t;

  // Stage 3 holds a NACK's released and live bits, or a pop's block base,
  // its threshold mask and whether the group had a pending block.
  typedef struct packed {
    evt_kind_e kind;
    group_t    group;
    psn_t      psn;
    bitmap_t   bits_a;
    bitmap_t   bits_b;
    logic      flag;
  } stage3_t;

  // Stage 4 holds a NACK's live bits, or a pop's result and the pending bits
  // on either side of the search start.
  typedef struct packed {
    evt_kind_e kind;
    group_t    group;
    psn_t      psn;
    bitmap_t   bits;   // pop: pending bits below the search start
    logic      flag;
    logic      found;
    bitmap_t   rest;   // pop: pending bits from the search start
  } stage4_t;

  typedef struct packed {
    group_t     group;
    block_idx_t block;
  } stage5_t;

  localparam int unsigned EVT_W = $bits(evt_t);
  localparam int unsigned STAGE2_W = EVT_W + 1 + 2 * PSN_W;
  localparam int unsigned STAGE3_W = 1 + $bits(stage3_t);
  localparam int unsigned STAGE4_W = 1 + $bits(stage4_t);
  localparam int unsigned STAGE5_W = 1 + $bits(stage5_t);

  // CONTROL STATE
  logic       [     GROUPS-1:0] group_reset;
  psn_t       [     GROUPS-1:0] cumack_q;
  logic       [     GROUPS-1:0] partial_q;
  summary_t   [     GROUPS-1:0] summary_q;
  logic                         pop_pending_q;
  group_t                       pop_group_q;

  // INIT SWEEP
  logic                         sweep_done_q;
  ram_addr_t                    sweep_addr_q;
  logic                         held_init_done;
  logic                         init_done;

  // ISSUE
  logic                         load_pop;
  logic                         load_rx;
  logic                         rx_take;
  evt_t                         evt_load;
  logic                         valid_s1_q;
  evt_t                         evt_s1_q;
  logic                         stale_s1_q;
  logic                         stale_s1_set;
  logic                         hazard_group;
  logic                         hazard_port;
  logic                         hazard_confirm;
  logic                         issue;
  logic                         issue_live;
  logic       [            2:0] confirm_free;
  logic       [            3:0] confirm_reserved;

  // STAGE 2
  logic                         valid_s2_q;
  logic                         live_s2_q;
  logic                         live_s2;
  evt_t                         evt_s2_q;
  psn_t                         cumack_s2_q;
  psn_t                         next_s2_q;
  logic                         ack_s2;
  logic                         nack_s2;
  logic                         pop_s2;
  logic                         ack_in_reach;
  logic                         ack_advance;
  logic                         ack_beyond;
  logic                         ack_commit;
  logic                         ack_partial;
  summary_t                     passed_mask;
  logic                         nack_aligned;
  bitmap_t                      released_bits;
  bitmap_t                      live_bits;
  bitmap_t                      beyond_bits;
  logic                         held_req_valid;
  summary_t                     pop_summary;
  psn_t                         pop_block_base;
  bitmap_t                      pop_first_mask;
  block_idx_t                   pop_block;
  logic                         pop_found_block;
  logic                         ram_read_s2;
  logic                         advance_s2;
  stage3_t                      stage3_d;

  // STAGE 3
  logic                         valid_s3_q;
  logic                         live_s3_q;
  logic                         live_s3;
  stage3_t                      s3_q;
  bitmap_t                      ram_rdata;
  logic                         pop_found;
  logic       [BLOCK_SHIFT-1:0] pop_bit;
  logic                         advance_s3;
  stage4_t                      stage4_d;

  // STAGE 4
  logic                         valid_s4_q;
  logic                         live_s4_q;
  logic                         live_s4;
  stage4_t                      s4_q;
  bitmap_t                      pop_found_bit_s4;
  bitmap_t                      clear_mask_s4;
  logic                         ram_write_s4;
  logic                         pop_clear_s4;
  logic                         pop_empty_s4;

  // STAGE 5
  logic                         valid_s5_q;
  logic                         live_s5_q;
  logic                         live_s5;
  stage5_t                      s5_q;
  bitmap_t                      held_rsp_fresh;
  bitmap_t                      held_rsp_held;
  logic                         ram_write_s5;
  logic                         summary_bit_s5;

  // Issue spacing keeps the holdoff ready, which the bound checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         held_req_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         held_rsp_valid;

  // RAM PORT
  logic                         ram_req;
  logic                         ram_we;
  ram_addr_t                    ram_addr;
  bitmap_t                      ram_wdata;
  bitmap_t                      ram_wmask;

  // CONFIRM PUSH AND OTHER OUTPUTS
  logic                         push_valid;
  tx_ctl_t                      push_item;
  psn_hold_t                    pop_hold;
  logic                         completion;
  logic                         tail_probe;
  logic       [     GROUPS-1:0] tail_sync;
  logic       [     GROUPS-1:0] sync_taken;

  assign group_reset = regs_repair_grp_open | regs_repair_grp_close;

  // INIT SWEEP
  sal_reg #(
      .WIDTH(RAM_ADDR_W)
  ) u_sweep_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!sweep_done_q),
      .d    (sweep_addr_q + 1'b1),
      .q    (sweep_addr_q)
  );

  sal_reg u_sweep_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!sweep_done_q && (sweep_addr_q == ram_addr_t'(RAM_WORDS - 1))),
      .d    (1'b1),
      .q    (sweep_done_q)
  );

  assign init_done = sweep_done_q && held_init_done;
  assign repair_init_done = init_done;

  // POP REQUEST
  // The scheduler has at most one pop outstanding and takes the answer
  // without a ready, so the request waits here for the issue slot.
  assign load_pop = pop_pending_q && init_done && !valid_s1_q;

  sal_reg u_pop_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sched_repair_req_valid || load_pop),
      .d    (sched_repair_req_valid),
      .q    (pop_pending_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W)
  ) u_pop_group (
      .clk(clk),
      .en (sched_repair_req_valid),
      .d  (sched_repair_req_group),
      .q  (pop_group_q)
  );

  // STAGE 1: EVENT REGISTER
  // Frames other than ACK and NACK are taken and dropped.
  assign repair_rx_ctl_ready = init_done && !valid_s1_q && !pop_pending_q;
  assign rx_take = rx_repair_ctl_valid && repair_rx_ctl_ready;
  assign load_rx = rx_take
      && ((rx_repair_ctl.opcode == OP_ACK) || (rx_repair_ctl.opcode == OP_NACK));

  always_comb begin
    evt_load.kind    = EVT_POP;
    evt_load.group   = pop_group_q;
    evt_load.psn     = '0;
    evt_load.partial = 1'b0;
    evt_load.bitmap  = '0;
    if (!load_pop) begin
      evt_load.kind    = (rx_repair_ctl.opcode == OP_ACK) ? EVT_ACK : EVT_NACK;
      evt_load.group   = rx_repair_ctl.group;
      evt_load.psn     = rx_repair_ctl.psn;
      evt_load.partial = rx_repair_ctl.flags.partial;
      evt_load.bitmap  = rx_repair_ctl.bitmap;
    end
  end

  sal_reg u_valid_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_pop || load_rx || issue),
      .d    (load_pop || load_rx),
      .q    (valid_s1_q)
  );

  sal_reg_nr #(
      .WIDTH(EVT_W)
  ) u_evt_s1 (
      .clk(clk),
      .en (load_pop || load_rx),
      .d  (evt_load),
      .q  (evt_s1_q)
  );

  // An event of an old run is taken with no effect. The frame receiver marks
  // an ACK or NACK that waited while its group was disabled, and stage 1
  // marks its event at an open or close of the group or while the group
  // reads disabled, so no later enable makes it current again. A NACK can
  // wait here for CONFIRM room, with the MAC stalled, for any length of time.
  assign stale_s1_set = valid_s1_q && !stale_s1_q
      && (group_reset[evt_s1_q.group] || !regs_repair_grp_ctl[evt_s1_q.group].enable);

  sal_reg u_stale_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_pop || load_rx || stale_s1_set),
      .d    (stale_s1_set || (!load_pop && rx_repair_ctl.stale)),
      .q    (stale_s1_q)
  );

  // ISSUE
  // One event enters stage 2 every second cycle at most. An event waits
  // while an earlier event of its group is in stage 3 or 4, because stage 2
  // reads the state that those stages still have to write. A pop also waits
  // when its RAM read would meet a write, and a NACK waits until the CONFIRM
  // queue has room for every push still to come. A stale NACK pushes
  // nothing, so it does not wait for room.
  assign hazard_group = (valid_s3_q && (s3_q.group == evt_s1_q.group))
      || (valid_s4_q && (s4_q.group == evt_s1_q.group));
  assign hazard_port = (evt_s1_q.kind == EVT_POP)
      && ((valid_s3_q && (s3_q.kind == EVT_POP)) || (valid_s4_q && (s4_q.kind == EVT_NACK)));
  assign confirm_reserved = 4'd2
      + ((valid_s3_q && (s3_q.kind == EVT_NACK)) ? 4'd2 : 4'd0)
      + ((valid_s4_q && (s4_q.kind == EVT_NACK)) ? 4'd1 : 4'd0);
  assign hazard_confirm = (evt_s1_q.kind == EVT_NACK) && !stale_s1_q
      && ({1'b0, confirm_free} < confirm_reserved);
  assign issue = valid_s1_q && !valid_s2_q && !hazard_group && !hazard_port && !hazard_confirm;
  assign issue_live = !stale_s1_q && regs_repair_grp_ctl[evt_s1_q.group].enable
      && !group_reset[evt_s1_q.group];

  sal_reg u_valid_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (issue || valid_s2_q),
      .d    (issue),
      .q    (valid_s2_q)
  );

  sal_reg_nr #(
      .WIDTH(STAGE2_W)
  ) u_stage2 (
      .clk(clk),
      .en (issue),
      .d  ({issue_live, evt_s1_q, cumack_q[evt_s1_q.group], sched_repair_next[evt_s1_q.group]}),
      .q  ({live_s2_q, evt_s2_q, cumack_s2_q, next_s2_q})
  );

  // STAGE 2: CLASSIFY
  assign live_s2 = live_s2_q && !group_reset[evt_s2_q.group];
  assign ack_s2  = valid_s2_q && (evt_s2_q.kind == EVT_ACK);
  assign nack_s2 = valid_s2_q && (evt_s2_q.kind == EVT_NACK);
  assign pop_s2  = valid_s2_q && (evt_s2_q.kind == EVT_POP);

  sal_repair_classify u_classify (
      .evt_psn      (evt_s2_q.psn),
      .evt_bitmap   (evt_s2_q.bitmap),
      .cumack       (cumack_s2_q),
      .next         (next_s2_q),
      .ack_in_reach (ack_in_reach),
      .ack_advance  (ack_advance),
      .ack_beyond   (ack_beyond),
      .passed_mask  (passed_mask),
      .nack_aligned (nack_aligned),
      .released_bits(released_bits),
      .live_bits    (live_bits),
      .beyond_bits  (beyond_bits)
  );

  // STAGE 2: ACK
  assign ack_commit = ack_s2 && live_s2 && ack_advance;

  // An ACK anywhere in [c, n] carries the PARTIAL flag, so an ACK equal to the
  // cumulative ACK can still clear it.
  assign ack_partial = ack_s2 && live_s2 && ack_in_reach;

  // STAGE 2: NACK
  assign held_req_valid = nack_s2 && live_s2 && nack_aligned && (live_bits != '0);

  sal_held #(
      .GROUPS(GROUPS)
  ) u_held (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick_us       (tick_us),
      .cfg_holdoff_us(regs_repair_gcfg.holdoff_us),
      .group_clear   (group_reset),
      .init_done     (held_init_done),
      .req_valid     (held_req_valid),
      .req_ready     (held_req_ready),
      .req_group     (evt_s2_q.group),
      .req_base      (evt_s2_q.psn),
      .req_bitmap    (live_bits),
      .rsp_valid     (held_rsp_valid),
      .rsp_fresh     (held_rsp_fresh),
      .rsp_held      (held_rsp_held)
  );

  // STAGE 2: POP
  assign pop_summary = summary_q[evt_s2_q.group];
  assign ram_read_s2 = pop_s2 && live_s2 && pop_found_block;

  // The block choice serves stage 2 and the lowest-bit search stage 3.
  sal_repair_search u_search (
      .summary    (pop_summary),
      .cumack     (cumack_s2_q),
      .found_block(pop_found_block),
      .block      (pop_block),
      .block_start(pop_block_base),
      .first_mask (pop_first_mask),
      .word       (ram_rdata),
      .word_mask  (s3_q.bits_a),
      .word_valid (s3_q.flag),
      .found      (pop_found),
      .found_index(pop_bit)
  );

  always_comb begin
    stage3_d.kind   = evt_s2_q.kind;
    stage3_d.group  = evt_s2_q.group;
    stage3_d.psn    = evt_s2_q.psn;
    stage3_d.bits_a = released_bits;
    stage3_d.bits_b = live_bits;
    stage3_d.flag   = 1'b0;
    if (evt_s2_q.kind == EVT_POP) begin
      stage3_d.psn = pop_block_base;
      stage3_d.bits_a = pop_first_mask;
      stage3_d.bits_b = '0;
      stage3_d.flag = pop_found_block;
    end
  end

  // A NACK goes on when it has bits to confirm, a pop always goes on to
  // answer the scheduler, and an ACK is done here.
  assign advance_s2 = pop_s2
      || (nack_s2 && live_s2 && nack_aligned && ((released_bits | live_bits) != '0));

  sal_reg u_valid_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (advance_s2 || valid_s3_q),
      .d    (advance_s2),
      .q    (valid_s3_q)
  );

  sal_reg_nr #(
      .WIDTH(STAGE3_W)
  ) u_stage3 (
      .clk(clk),
      .en (advance_s2),
      .d  ({live_s2, stage3_d}),
      .q  ({live_s3_q, s3_q})
  );

  // STAGE 3
  // A pop's clear mask is built in stage 4 from the found index, because the
  // RAM data arrives late in this stage.
  assign live_s3 = live_s3_q && !group_reset[s3_q.group];

  always_comb begin
    stage4_d.kind  = s3_q.kind;
    stage4_d.group = s3_q.group;
    stage4_d.psn   = s3_q.psn;
    stage4_d.bits  = s3_q.bits_b;
    stage4_d.flag  = s3_q.flag;
    stage4_d.found = 1'b0;
    stage4_d.rest  = '0;
    if (s3_q.kind == EVT_POP) begin
      stage4_d.psn   = {s3_q.psn[PSN_W-1:BLOCK_SHIFT], pop_bit};
      stage4_d.bits  = ram_rdata & ~s3_q.bits_a;
      stage4_d.found = pop_found;
      stage4_d.rest  = ram_rdata & s3_q.bits_a;
    end
  end

  assign advance_s3 = valid_s3_q && ((s3_q.kind == EVT_POP) || (s3_q.bits_b != '0));

  sal_reg u_valid_s4 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (advance_s3 || valid_s4_q),
      .d    (advance_s3),
      .q    (valid_s4_q)
  );

  sal_reg_nr #(
      .WIDTH(STAGE4_W)
  ) u_stage4 (
      .clk(clk),
      .en (advance_s3),
      .d  ({live_s3, stage4_d}),
      .q  ({live_s4_q, s4_q})
  );

  // STAGE 4: POP WRITE AND ANSWER
  // The clear mask is the found bit and every pending bit below the search
  // start. The block is empty when no bit is left once it is applied.
  assign pop_found_bit_s4 = BLOCK_PSNS'(s4_q.found) << s4_q.psn[BLOCK_SHIFT-1:0];
  assign clear_mask_s4 = pop_found_bit_s4 | s4_q.bits;
  assign pop_empty_s4 = (s4_q.rest & ~clear_mask_s4) == '0;
  assign live_s4 = live_s4_q && !group_reset[s4_q.group];
  assign ram_write_s4 = valid_s4_q && (s4_q.kind == EVT_POP) && live_s4 && s4_q.flag
      && (clear_mask_s4 != '0);
  assign pop_clear_s4 = valid_s4_q && (s4_q.kind == EVT_POP) && live_s4 && s4_q.flag && pop_empty_s4;

  assign repair_sched_rsp_valid = valid_s4_q && (s4_q.kind == EVT_POP);
  assign repair_sched_rsp_found = live_s4 && s4_q.found;
  assign repair_sched_rsp_psn = s4_q.psn;

  assign pop_hold.valid = repair_sched_rsp_valid && repair_sched_rsp_found;
  assign pop_hold.group = s4_q.group;
  assign pop_hold.psn = s4_q.psn;

  sal_reg u_valid_s5 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s4_q || valid_s5_q),
      .d    (valid_s4_q && (s4_q.kind == EVT_NACK)),
      .q    (valid_s5_q)
  );

  sal_reg_nr #(
      .WIDTH(STAGE5_W)
  ) u_stage5 (
      .clk(clk),
      .en (valid_s4_q && (s4_q.kind == EVT_NACK)),
      .d  ({live_s4, s4_q.group, block_idx(s4_q.psn)}),
      .q  ({live_s5_q, s5_q})
  );

  // STAGE 5: NACK WRITE
  // The holdoff answer arrives here. A word whose summary bit is clear holds
  // stale bits, so it is written whole.
  assign live_s5 = live_s5_q && !group_reset[s5_q.group];
  assign summary_bit_s5 = summary_q[s5_q.group][s5_q.block];
  assign ram_write_s5 = valid_s5_q && held_rsp_valid && live_s5 && (held_rsp_fresh != '0);

  // RAM PORT
  always_comb begin
    ram_req   = !sweep_done_q || ram_read_s2 || ram_write_s4 || ram_write_s5;
    ram_we    = 1'b1;
    ram_addr  = {evt_s2_q.group, pop_block};
    ram_wdata = '0;
    ram_wmask = '1;
    if (!sweep_done_q) begin
      ram_addr = sweep_addr_q;
    end else if (ram_write_s5) begin
      ram_addr  = {s5_q.group, s5_q.block};
      ram_wdata = held_rsp_fresh;
      ram_wmask = summary_bit_s5 ? held_rsp_fresh : '1;
    end else if (ram_write_s4) begin
      ram_addr  = {s4_q.group, block_idx(s4_q.psn)};
      ram_wmask = clear_mask_s4;
    end else begin
      ram_we = 1'b0;
    end
  end

  sal_ram_1p #(
      .WORDS(RAM_WORDS),
      .WIDTH(BLOCK_PSNS)
  ) u_pending (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask(ram_wmask),
      .rdata(ram_rdata)
  );

  // PER-GROUP STATE
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic     ack_group;
    logic     partial_group;
    logic     pop_group;
    logic     nack_group;
    summary_t summary_d;

    assign ack_group = ack_commit && (evt_s2_q.group == group_t'(g));
    assign partial_group = ack_partial && (evt_s2_q.group == group_t'(g));
    assign pop_group = pop_clear_s4 && (s4_q.group == group_t'(g));
    assign nack_group = ram_write_s5 && (s5_q.group == group_t'(g));

    always_comb begin
      summary_d = summary_q[g];
      if (ack_group) begin
        summary_d = summary_d & ~passed_mask;
      end
      if (pop_group) begin
        summary_d[block_idx(s4_q.psn)] = 1'b0;
      end
      if (nack_group) begin
        summary_d[s5_q.block] = 1'b1;
      end
      if (group_reset[g]) begin
        summary_d = '0;
      end
    end

    sal_reg #(
        .WIDTH(WINDOW_BLOCKS)
    ) u_summary (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_reset[g] || ack_group || pop_group || nack_group),
        .d    (summary_d),
        .q    (summary_q[g])
    );

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_cumack (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_repair_grp_open[g] || ack_group),
        .d    (regs_repair_grp_open[g] ? regs_repair_grp_ctl[g].start_psn : evt_s2_q.psn),
        .q    (cumack_q[g])
    );

    sal_reg u_partial (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_reset[g] || partial_group),
        .d    (!group_reset[g] && evt_s2_q.partial),
        .q    (partial_q[g])
    );

    assign repair_sched_pending[g] = summary_q[g] != '0;
  end

  assign repair_sched_cumack = cumack_q;

  // CONFIRMS
  // A NACK pushes its RELEASED CONFIRM from stage 3 and its live CONFIRM
  // from stage 4. Issue spacing keeps the two stages from holding events
  // together, so the item is chosen by stage 3 alone and the late group
  // reset only gates the valid.
  always_comb begin
    push_item.opcode = OP_CONFIRM;
    push_item.flags = '0;
    push_item.group = s4_q.group;
    push_item.psn = s4_q.psn;
    push_item.bitmap = s4_q.bits;
    push_valid = valid_s4_q && (s4_q.kind == EVT_NACK) && live_s4;
    if (valid_s3_q && (s3_q.kind == EVT_NACK)) begin
      push_item.flags.released = 1'b1;
      push_item.group = s3_q.group;
      push_item.psn = s3_q.psn;
      push_item.bitmap = s3_q.bits_a;
      push_valid = live_s3 && (s3_q.bits_a != '0);
    end
  end

  sal_repair_ctl u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_ctl_grp_open  (regs_repair_grp_open),
      .regs_ctl_grp_close (regs_repair_grp_close),
      .dma_ctl_error_valid(dma_repair_error_valid),
      .dma_ctl_error_group(dma_repair_error_group),
      .nack_ctl_push_valid(push_valid),
      .nack_ctl_push      (push_item),
      .ctl_nack_free      (confirm_free),
      .tail_ctl_sync      (tail_sync),
      .ctl_tail_sync_taken(sync_taken),
      .sched_ctl_next     (sched_repair_next),
      .ctl_tx_valid       (repair_tx_ctl_valid),
      .ctl_tx             (repair_tx_ctl),
      .tx_ctl_ready       (tx_repair_ctl_ready),
      .ctl_regs_tail_probe(tail_probe)
  );

  // TAIL PROBES
  sal_repair_tail u_tail (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tick_us                  (tick_us),
      .regs_tail_interval_us    (regs_repair_gcfg.tail_interval_us),
      .regs_tail_ack_interval_us(regs_repair_gcfg.ack_interval_us),
      .regs_tail_grp_ctl        (regs_repair_grp_ctl),
      .regs_tail_grp_open       (regs_repair_grp_open),
      .regs_tail_grp_close      (regs_repair_grp_close),
      .ack_tail_cumack          (cumack_q),
      .ack_tail_partial         (partial_q),
      .sched_tail_next          (sched_repair_next),
      .sched_tail_blocked       (sched_repair_blocked),
      .sched_tail_data_valid    (sched_repair_data_valid),
      .sched_tail_data_group    (sched_repair_data_group),
      .tx_tail_data_valid       (tx_repair_data_valid),
      .tx_tail_data_group       (tx_repair_data_group),
      .tx_tail_data_last        (tx_repair_data_last),
      .tail_tx_last_ok          (repair_tx_last_ok),
      .tail_ctl_sync            (tail_sync),
      .ctl_tail_sync_taken      (sync_taken)
  );

  // RELEASE
  sal_repair_release u_release (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_release_grp_ctl   (regs_repair_grp_ctl),
      .regs_release_grp_open  (regs_repair_grp_open),
      .regs_release_grp_close (regs_repair_grp_close),
      .ack_release_cumack     (cumack_q),
      .dma_release_busy       (dma_repair_busy),
      .sched_release_hold     (sched_repair_hold),
      .pop_release_hold       (pop_hold),
      .release_regs_released  (repair_regs_released),
      .release_dma_valid      (repair_dma_release_valid),
      .release_dma_record     (repair_dma_release),
      .dma_release_ready      (dma_repair_release_ready),
      .release_regs_completion(completion)
  );

  // STATISTICS AND INTERRUPTS
  always_comb begin
    repair_regs_stat = '0;
    repair_regs_irq  = '0;
    if (ack_s2 && live_s2 && ack_beyond) begin
      repair_regs_stat[ST_ACK_ERROR] = 1'b1;
      repair_regs_irq[IRQ_ERROR] = 1'b1;
    end
    if (ack_s2 && live_s2 && !ack_advance && !ack_beyond) begin
      repair_regs_stat[ST_ACK_OLD] = 1'b1;
    end
    if (nack_s2 && live_s2 && !nack_aligned) begin
      repair_regs_stat[ST_UNALIGNED] = 1'b1;
    end
    if (nack_s2 && live_s2 && nack_aligned && (released_bits != '0)) begin
      repair_regs_stat[ST_RELEASED_ERROR] = 1'b1;
      repair_regs_irq[IRQ_ERROR] = 1'b1;
    end
    if (nack_s2 && live_s2 && nack_aligned && (beyond_bits != '0)) begin
      repair_regs_stat[ST_BEYOND_NEXT_ERROR] = 1'b1;
    end
    if (valid_s5_q && live_s5 && (held_rsp_held != '0)) begin
      repair_regs_stat[ST_REPAIR_HELD] = 1'b1;
    end
    repair_regs_stat[ST_TAIL_PROBE] = tail_probe;
    repair_regs_irq[IRQ_COMPLETION] = completion;
  end


endmodule
