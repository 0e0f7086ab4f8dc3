// Pending-range table of the receive tracker and the sequencer of its wheel commands.
module sal_tracker_range
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  gcfg_t                                                 regs_range_gcfg,
    input  grp_cfg_t      [              GROUPS-1:0]              regs_range_grp_cfg,
    input  range_update_t                                         pipe_range_update,
    input  logic                                                  pipe_range_work_valid,
    input  wheel_work_t                                           pipe_range_work,
    output logic          [$clog2(WORK_DEPTH+1)-1:0]              range_pipe_work_count,
    output range_state_e  [              RANGES-1:0]              range_pipe_state,
    output logic          [              RANGES-1:0]              range_pipe_timer_set,
    output logic          [              RANGES-1:0][WHEEL_W-1:0] range_pipe_slot,
    output logic          [              GROUPS-1:0]              range_pipe_busy,
    output logic                                                  track_wheel_cmd_valid,
    output wheel_cmd_t                                            track_wheel_cmd,
    input  logic                                                  wheel_track_cmd_ready,
    input  logic          [             WHEEL_W-1:0]              wheel_track_slot_now
);

  localparam int unsigned LFSR_W = 16;
  localparam int unsigned SCALE_W = TIMER_W + LEVEL_W;
  localparam int unsigned PRODUCT_W = LFSR_W + SCALE_W;
  localparam int unsigned PART_W = SCALE_W / 2;
  localparam int unsigned VALUE_PART_W = LFSR_W / 2;
  localparam int unsigned PARTIAL_W = VALUE_PART_W + PART_W;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

  typedef logic [PARTIAL_W-1:0] partial_t;

  range_update_t                 update;

  // Only the timer fields of the whole configuration records are used, and
  // the queue is never full since the issue stage reserves its space.
  /* verilator lint_off UNUSEDSIGNAL */
  gcfg_t                         gcfg_used;
  logic                          work_in_ready;
  logic          [PRODUCT_W-1:0] draw_product;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                          work_valid;
  logic                          work_pop;
  wheel_work_t                   work_head;

  logic                          current_valid_q;
  wheel_work_t                   current_q;
  wheel_work_t                   current_d;
  logic                          current_load;
  logic                          current_done;
  logic                          gap_q;
  block_mask_t                   pending;
  block_idx_t                    block;
  range_index_t                  index;
  logic                          acting;
  logic                          send_cancel;
  logic                          send_arm;
  logic                          skip_cancel;
  logic                          command_sent;

  logic          [   LFSR_W-1:0] lfsr_q;
  logic          [   LFSR_W-1:0] lfsr_step;
  logic          [   LFSR_W-1:0] draw_value;
  logic          [  SCALE_W-1:0] draw_scale;
  logic          [  SCALE_W-1:0] scale_q;
  logic          [  WHEEL_W-1:0] draw_delay;
  logic          [  WHEEL_W-1:0] delay_q;
  logic                          delay_ok_q;
  logic                          delay_compute;
  logic                          partial_ok_q;
  logic          [   LFSR_W-1:0] value_q;
  logic                          value_current;
  logic                          partial_compute;
  logic                          delay_write;
  logic          [  WHEEL_W-1:0] retry_delay;
  logic          [  WHEEL_W-1:0] arm_delay;
  logic          [  WHEEL_W-1:0] arm_slot;
  partial_t      [          3:0] partials_d;  // value half, scale half
  partial_t      [          3:0] partials_q;

  assign update    = pipe_range_update;
  assign gcfg_used = regs_range_gcfg;

  // WORK QUEUE
  sal_fifo #(
      .WIDTH($bits(wheel_work_t)),
      .DEPTH(WORK_DEPTH)
  ) u_work_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_range_work_valid),
      .in_ready (work_in_ready),
      .in_data  (pipe_range_work),
      .out_valid(work_valid),
      .out_ready(work_pop),
      .out_data (work_head),
      .count    (range_pipe_work_count)
  );

  // CURRENT WORK
  assign pending = current_q.arm | current_q.cancel;
  assign block = lowest_block(pending);
  assign index = {current_q.group, block};
  assign acting = current_valid_q && (pending != '0) && !gap_q;
  assign send_cancel = acting && range_pipe_timer_set[index] && wheel_track_cmd_ready;
  assign send_arm      = acting && !range_pipe_timer_set[index] && current_q.arm[block]
                         && (current_q.retry || delay_ok_q) && wheel_track_cmd_ready;
  assign skip_cancel = acting && !range_pipe_timer_set[index] && !current_q.arm[block];
  assign command_sent = send_cancel || send_arm;
  assign current_done = current_valid_q && (pending == '0);
  assign current_load = work_valid && (!current_valid_q || current_done);
  assign work_pop = current_load;

  always_comb begin
    current_d = current_q;
    if (current_load) begin
      current_d = work_head;
    end else if (send_arm) begin
      current_d.arm[block]    = 1'b0;
      current_d.cancel[block] = 1'b0;
    end else if (skip_cancel) begin
      current_d.cancel[block] = 1'b0;
    end
  end

  sal_reg u_current_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (current_load || current_done),
      .d    (current_load),
      .q    (current_valid_q)
  );

  sal_reg #(
      .WIDTH($bits(wheel_work_t))
  ) u_current (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (current_load || send_arm || skip_cancel),
      .d    (current_d),
      .q    (current_q)
  );

  // The wheel drains its slots in the cycles between two commands.
  sal_reg u_gap (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (command_sent || gap_q),
      .d    (command_sent),
      .q    (gap_q)
  );

  // DELAY DRAW
  assign lfsr_step = {1'b0, lfsr_q[LFSR_W-1:1]} ^ (lfsr_q[0] ? LFSR_TAPS : '0);
  assign draw_value = lfsr_q ^ gcfg_used.node_ip[15:0] ^ gcfg_used.node_ip[31:16];
  assign draw_scale   = SCALE_W'(gcfg_used.supp_interval_us) * SCALE_W'(regs_range_grp_cfg[work_head.group].level);
  assign draw_product = (PRODUCT_W'(partials_q[3]) << (VALUE_PART_W + PART_W)) +
                        (PRODUCT_W'(partials_q[2]) << VALUE_PART_W) +
                        (PRODUCT_W'(partials_q[1]) << PART_W) + PRODUCT_W'(partials_q[0]);
  assign draw_delay   = (draw_product[PRODUCT_W-1:LFSR_W] > SCALE_W'(DELAY_MAX)) ? DELAY_MAX
                        : draw_product[LFSR_W+:WHEEL_W];
  assign delay_compute = current_valid_q && !current_q.retry && !delay_ok_q && !current_load;
  assign value_current = value_q == draw_value;
  assign partial_compute = delay_compute && !partial_ok_q && value_current;
  assign delay_write = delay_compute && partial_ok_q;

  sal_reg #(
      .WIDTH      (LFSR_W),
      .RESET_VALUE(LFSR_SEED)
  ) u_lfsr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (send_arm && !current_q.retry),
      .d    (lfsr_step),
      .q    (lfsr_q)
  );

  // The draw takes two cycles: each half of the value times each half of the
  // scale, then their sum and the cap. Products of halves keep the carry chain
  // of the first cycle short.
  sal_reg u_partial_ok (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (partial_compute || current_load || (send_arm && !current_q.retry)),
      .d    (partial_compute),
      .q    (partial_ok_q)
  );

  // The mixed value is registered, and a multiply waits until the register
  // holds the current LFSR state.
  sal_reg_nr #(
      .WIDTH(LFSR_W)
  ) u_value (
      .clk(clk),
      .en (!value_current),
      .d  (draw_value),
      .q  (value_q)
  );

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      for (int h = 0; h < 2; h++) begin
        partials_d[2*v+h] = PARTIAL_W'(value_q[v*VALUE_PART_W+:VALUE_PART_W]) *
                            PARTIAL_W'(scale_q[h*PART_W+:PART_W]);
      end
    end
  end

  sal_reg_nr #(
      .WIDTH($bits(partials_d))
  ) u_partial (
      .clk(clk),
      .en (partial_compute),
      .d  (partials_d),
      .q  (partials_q)
  );

  sal_reg u_delay_ok (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (delay_write || current_load || (send_arm && !current_q.retry)),
      .d    (delay_write),
      .q    (delay_ok_q)
  );

  // Interval times level is registered at load, which leaves one multiply in
  // the draw.
  sal_reg_nr #(
      .WIDTH(SCALE_W)
  ) u_scale (
      .clk(clk),
      .en (current_load),
      .d  (draw_scale),
      .q  (scale_q)
  );

  sal_reg_nr #(
      .WIDTH(WHEEL_W)
  ) u_delay (
      .clk(clk),
      .en (delay_write),
      .d  (draw_delay),
      .q  (delay_q)
  );

  // COMMAND
  assign retry_delay = (gcfg_used.retry_us > DELAY_MAX) ? DELAY_MAX : gcfg_used.retry_us;
  assign arm_delay   = current_q.retry ? retry_delay : delay_q;
  assign arm_slot    = wheel_track_slot_now + 1'b1 + arm_delay;

  assign track_wheel_cmd_valid = command_sent;

  always_comb begin
    track_wheel_cmd.op    = send_cancel ? WHEEL_CANCEL : WHEEL_ARM;
    track_wheel_cmd.group = current_q.group;
    track_wheel_cmd.block = block;
    track_wheel_cmd.slot  = send_cancel ? range_pipe_slot[index] : arm_slot;
  end

  // RANGE TABLE
  for (genvar r = 0; r < RANGES; r++) begin : g_range
    localparam group_t RANGE_GROUP = group_t'(r / WINDOW_BLOCKS);
    localparam int unsigned RANGE_BLOCK = r % WINDOW_BLOCKS;

    logic                            update_hit;
    logic                            emit_hit;
    logic [$bits(range_state_e)-1:0] state_q;

    assign update_hit = update.valid && (update.group == RANGE_GROUP);
    assign emit_hit   = command_sent && (index == range_index_t'(r));

    sal_reg #(
        .WIDTH      ($bits(range_state_e)),
        .RESET_VALUE(RANGE_IDLE)
    ) u_state (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (update_hit && update.state_en[RANGE_BLOCK]),
        .d    (range_state_e'(update.state[RANGE_BLOCK])),
        .q    (state_q)
    );

    assign range_pipe_state[r] = range_state_e'(state_q);

    sal_reg u_timer_set (
        .clk  (clk),
        .rst_n(rst_n),
        .en   ((update_hit && update.forget[RANGE_BLOCK]) || emit_hit),
        .d    (emit_hit && send_arm),
        .q    (range_pipe_timer_set[r])
    );

    sal_reg #(
        .WIDTH(WHEEL_W)
    ) u_slot (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (emit_hit && send_arm),
        .d    (arm_slot),
        .q    (range_pipe_slot[r])
    );
  end

  // GROUP BUSY
  for (genvar g = 0; g < GROUPS; g++) begin : g_busy
    logic busy_set;
    logic busy_clear;

    assign busy_set   = pipe_range_work_valid && (pipe_range_work.group == group_t'(g));
    assign busy_clear = current_done && (current_q.group == group_t'(g));

    sal_reg u_busy (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (busy_set || busy_clear),
        .d    (busy_set),
        .q    (range_pipe_busy[g])
    );
  end

endmodule
