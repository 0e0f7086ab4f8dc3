// Suppression timer wheel: 256 slots of one microsecond, one bit per pending range.
module sal_wheel
  import sal_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tick_us,
    output logic                     wheel_init_done,
    input  logic                     track_wheel_cmd_valid,
    input  wheel_cmd_t               track_wheel_cmd,
    output logic                     wheel_track_cmd_ready,
    output logic       [WHEEL_W-1:0] wheel_track_slot_now,
    output logic                     wheel_track_exp_valid,
    output expiry_t                  wheel_track_exp,
    input  logic                     track_wheel_exp_ready
);

  localparam int unsigned RANGES = GROUPS * WINDOW_BLOCKS;
  localparam int unsigned RANGE_W = GROUP_W + BLOCK_IDX_W;
  localparam int unsigned LAG_W = WHEEL_W + 1;

  typedef logic [WHEEL_W-1:0] slot_t;
  typedef logic [RANGES-1:0] slot_word_t;

  logic                         init_active_q;
  slot_t                        init_addr_q;
  logic       [      LAG_W-1:0] lag_q;
  slot_t                        slot_now_q;
  slot_t                        slot_next;
  logic       [WHEEL_SLOTS-1:0] occupied_q;
  logic                         read_pending_q;
  slot_word_t                   drain_q;
  slot_word_t                   drain_d;
  logic                         drain_busy;
  logic                         counted_tick;
  logic                         empty;
  logic                         advance;
  logic                         advance_blocked;
  logic                         starved_q;
  logic                         command;
  logic                         command_hit;
  slot_word_t                   command_bit;
  logic       [    RANGE_W-1:0] command_range;
  slot_word_t                   command_mask;
  logic                         command_shown;
  logic                         command_meets_load;
  logic       [    RANGE_W-1:0] exp_index;
  slot_word_t                   exp_first;
  logic                         exp_take;
  logic                         exp_withdraw;
  logic                         exp_load;
  logic                         exp_valid_q;
  logic       [    RANGE_W-1:0] exp_index_q;
  slot_t      [     RANGES-1:0] range_slot_q;
  slot_word_t                   slot_match;

  logic                         ram_req;
  logic                         ram_we;
  slot_t                        ram_addr;
  slot_word_t                   ram_wdata;
  slot_word_t                   ram_wmask;
  slot_word_t                   ram_rdata;

  // INIT SWEEP
  sal_reg #(
      .RESET_VALUE(1'b1)
  ) u_init_active (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_active_q && (init_addr_q == slot_t'(WHEEL_SLOTS - 1))),
      .d    (1'b0),
      .q    (init_active_q)
  );

  sal_reg #(
      .WIDTH(WHEEL_W)
  ) u_init_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_active_q),
      .d    (init_addr_q + 1'b1),
      .q    (init_addr_q)
  );

  assign wheel_init_done = !init_active_q;

  // COMMANDS
  // A command is taken in every cycle but the one after a command held back
  // a slot advance, so the slot pointer never starves.
  assign wheel_track_cmd_ready = wheel_init_done && !starved_q;
  assign command = track_wheel_cmd_valid && wheel_track_cmd_ready;
  assign command_hit = occupied_q[track_wheel_cmd.slot];
  assign command_bit = slot_word_t'(1) << {track_wheel_cmd.group, track_wheel_cmd.block};
  assign command_range = {track_wheel_cmd.group, track_wheel_cmd.block};
  assign command_mask = command ? command_bit : '0;

  // SLOT POINTER
  // The pointer follows the ticks one slot at a time and waits only for the
  // read of the slot before, so it keeps time however long the tracker
  // leaves expiries waiting. An empty wheel drops its ticks and keeps still,
  // which changes no delay because every arm is taken relative to the
  // pointer. A tick that meets the first arm still counts.
  assign empty = (occupied_q == '0) && !drain_busy && (lag_q == '0);
  assign counted_tick          = tick_us && wheel_init_done
                                 && (!empty || (command && (track_wheel_cmd.op == WHEEL_ARM)));
  assign drain_busy = read_pending_q || (drain_q != '0) || exp_valid_q;
  assign advance = (lag_q != '0) && !read_pending_q && !command;
  assign advance_blocked = (lag_q != '0) && !read_pending_q && command;
  assign slot_next = slot_now_q + 1'b1;

  sal_reg #(
      .WIDTH(LAG_W)
  ) u_lag (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (counted_tick != advance),
      .d    (counted_tick ? lag_q + 1'b1 : lag_q - 1'b1),
      .q    (lag_q)
  );

  sal_reg #(
      .WIDTH(WHEEL_W)
  ) u_slot_now (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (advance),
      .d    (slot_next),
      .q    (slot_now_q)
  );

  sal_reg u_starved (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (advance_blocked || starved_q),
      .d    (advance_blocked),
      .q    (starved_q)
  );

  assign wheel_track_slot_now = slot_now_q;

  // OCCUPIED SLOTS
  for (genvar s = 0; s < WHEEL_SLOTS; s++) begin : g_occupied
    logic set;
    logic clear;

    assign set   = command && (track_wheel_cmd.op == WHEEL_ARM) && (track_wheel_cmd.slot == slot_t'(s));
    assign clear = advance && (slot_next == slot_t'(s)) && occupied_q[s];

    sal_reg u_occupied (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (set || clear),
        .d    (set),
        .q    (occupied_q[s])
    );
  end

  // SLOT RAM
  // An arm into an empty slot writes the whole word, which clears what the
  // last drain left there, so a drain only reads.
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = slot_next;
    ram_wdata = '0;
    ram_wmask = '1;
    if (init_active_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_addr_q;
    end else if (command) begin
      ram_req   = (track_wheel_cmd.op == WHEEL_ARM) || command_hit;
      ram_we    = 1'b1;
      ram_addr  = track_wheel_cmd.slot;
      ram_wdata = (track_wheel_cmd.op == WHEEL_ARM) ? command_bit : '0;
      ram_wmask = ((track_wheel_cmd.op == WHEEL_ARM) && !command_hit) ? '1 : command_bit;
    end else if (advance) begin
      ram_req = occupied_q[slot_next];
    end
  end

  sal_ram_1p #(
      .WORDS(WHEEL_SLOTS),
      .WIDTH(RANGES)
  ) u_slot_ram (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask(ram_wmask),
      .rdata(ram_rdata)
  );

  sal_reg u_read_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((advance && occupied_q[slot_next]) || read_pending_q),
      .d    (advance && occupied_q[slot_next]),
      .q    (read_pending_q)
  );

  // ARMED SLOT PER RANGE
  // Every range keeps the slot of its last arm. The tracker forgets a
  // group's timers without a cancel when the group closes or stops, so an
  // older bit of a range may still sit in the RAM after a new arm. A slot
  // read therefore keeps only the ranges armed into that slot, and the
  // expiry takes its slot from the copy, since the pointer may have moved on
  // since the range fell due.
  for (genvar r = 0; r < RANGES; r++) begin : g_range_slot
    sal_reg_nr #(
        .WIDTH(WHEEL_W)
    ) u_slot (
        .clk(clk),
        .en (command && (track_wheel_cmd.op == WHEEL_ARM) && (command_range == RANGE_W'(r))),
        .d  (track_wheel_cmd.slot),
        .q  (range_slot_q[r])
    );

    assign slot_match[r] = range_slot_q[r] == slot_now_q;
  end

  // DUE RANGES
  // The drain word holds every range whose slot has come round and whose
  // expiry has not been shown, and each slot read is merged into it. An arm
  // or a cancel ends the range's earlier timer, so it clears the range from
  // the drain word and withdraws it from the output register, and no stale
  // expiry reaches the tracker.
  //
  // Expiries go block by block across the groups, so consecutive expiries
  // belong to different groups and the tracker takes them at full rate. The
  // first pending range is found in two levels, the first busy block row and
  // the first group in every row, each an OR tree, and its one-hot mask
  // clears the drain word without decoding the index.
  always_comb begin
    logic [WINDOW_BLOCKS-1:0][GROUPS-1:0] rows;
    logic [WINDOW_BLOCKS-1:0]             row_busy;
    logic [WINDOW_BLOCKS-1:0]             row_first;
    logic [WINDOW_BLOCKS-1:0][GROUPS-1:0] column_first;

    for (int block = 0; block < WINDOW_BLOCKS; block++) begin
      for (int group = 0; group < GROUPS; group++) begin
        rows[block][group] = drain_q[group*WINDOW_BLOCKS+block];
      end
      row_busy[block] = rows[block] != '0;
    end

    for (int block = 0; block < WINDOW_BLOCKS; block++) begin
      logic [WINDOW_BLOCKS-1:0] rows_before;
      rows_before = (WINDOW_BLOCKS'(1) << block) - 1'b1;
      row_first[block] = row_busy[block] && ((row_busy & rows_before) == '0);
      for (int group = 0; group < GROUPS; group++) begin
        logic [GROUPS-1:0] groups_before;
        groups_before = (GROUPS'(1) << group) - 1'b1;
        column_first[block][group] = rows[block][group] && ((rows[block] & groups_before) == '0);
      end
    end

    exp_first = '0;
    exp_index = '0;
    for (int block = 0; block < WINDOW_BLOCKS; block++) begin
      for (int group = 0; group < GROUPS; group++) begin
        exp_first[group*WINDOW_BLOCKS+block] = row_first[block] && column_first[block][group];
      end
    end
    for (int block = 0; block < WINDOW_BLOCKS; block++) begin
      if (row_first[block]) begin
        exp_index[BLOCK_IDX_W-1:0] = exp_index[BLOCK_IDX_W-1:0] | BLOCK_IDX_W'(block);
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      logic hit;
      hit = 1'b0;
      for (int block = 0; block < WINDOW_BLOCKS; block++) begin
        hit = hit | (row_first[block] && column_first[block][group]);
      end
      if (hit) begin
        exp_index[RANGE_W-1:BLOCK_IDX_W] = exp_index[RANGE_W-1:BLOCK_IDX_W] | GROUP_W'(group);
      end
    end
  end

  assign exp_take = exp_valid_q && track_wheel_exp_ready;
  assign command_shown = command && (exp_index_q == command_range);
  assign command_meets_load = command && (exp_index == command_range);
  assign exp_withdraw = exp_valid_q && !exp_take && command_shown;
  assign exp_load = (drain_q != '0) && !command_meets_load && (!exp_valid_q || exp_take);
  assign drain_d  = ((drain_q & ~(exp_load ? exp_first : '0))
                     | (read_pending_q ? (ram_rdata & slot_match) : '0)) & ~command_mask;

  sal_reg #(
      .WIDTH(RANGES)
  ) u_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (read_pending_q || exp_load || command),
      .d    (drain_d),
      .q    (drain_q)
  );

  // EXPIRY OUTPUT
  // The next expiry waits in a register, so the search of the drain word
  // stays off the tracker's issue paths.
  sal_reg u_exp_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (exp_load || exp_take || exp_withdraw),
      .d    (exp_load),
      .q    (exp_valid_q)
  );

  sal_reg #(
      .WIDTH(RANGE_W)
  ) u_exp_index (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (exp_load),
      .d    (exp_index),
      .q    (exp_index_q)
  );

  assign wheel_track_exp_valid = exp_valid_q;
  assign wheel_track_exp.group = exp_index_q[RANGE_W-1:BLOCK_IDX_W];
  assign wheel_track_exp.block = exp_index_q[BLOCK_IDX_W-1:0];
  assign wheel_track_exp.slot  = range_slot_q[exp_index_q];

endmodule
