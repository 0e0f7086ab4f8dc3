// Blocks of one to four slots, any free ones, each listed in the entry of its first slot.
module sal_slot_alloc #(
    parameter  int unsigned SLOTS       = 16,
    parameter  int unsigned COUNT_W     = 2,              // slots of a block, minus one
    localparam int unsigned SLOT_W      = $clog2(SLOTS),
    localparam int unsigned BLOCK_SLOTS = 1 << COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // TAKE
    // A take of count + 1 slots is allowed only while room[count] is set,
    // which is never in the cycle after a take.
    input  logic                   take,
    input  logic [    COUNT_W-1:0] take_count,
    output logic [     SLOT_W-1:0] take_entry,
    output logic [BLOCK_SLOTS-1:0] room,        // room[k]: k + 1 slots or more free

    // FREES
    input  logic [SLOTS-1:0]                              entry_free,
    output logic [SLOTS-1:0][BLOCK_SLOTS-1:0][SLOT_W-1:0] entry_list,
    output logic [SLOTS-1:0][    COUNT_W-1:0]             entry_count,
    output logic [SLOTS-1:0]                              slot_used
);


  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BLOCK_SLOTS-1:0][SLOT_W-1:0] list_t;

  function automatic list_t first_slots();
    list_t list;
    for (int place = 0; place < BLOCK_SLOTS; place++) begin
      list[place] = slot_t'(place);
    end
    return list;
  endfunction

  localparam list_t PICK_RESET = first_slots();

  // SLOTS IN USE
  logic   [      SLOTS-1:0] used_q;
  logic   [      SLOTS-1:0] used_d;
  logic   [      SLOTS-1:0] take_mask;
  logic   [      SLOTS-1:0] free_mask;
  list_t  [      SLOTS-1:0] list_q;
  count_t [      SLOTS-1:0] count_q;
  logic                     take_q;
  logic                     state_en;

  // FREE SLOTS
  // The lowest free slots, in order, and the flags of room are registered
  // from the slots in use alone, so a take selects flops. Through the frees
  // or the take of the same cycle the rank missed 96 MHz by more than 2 ns
  // in the netlist as written. The flags therefore follow the slots in use a
  // cycle late. After a free they understate the room for a cycle, and after
  // a take they would overstate it, so they read as clear in that cycle.
  // Takes come at least four cycles apart at both users.
  list_t                    pick_q;
  list_t                    pick_d;
  logic   [BLOCK_SLOTS-1:0] room_q;
  logic   [BLOCK_SLOTS-1:0] room_d;
  logic                     changed_q;

  // TAKE AND FREE MASKS
  // A block is taken only from free slots and freed only while in use, so
  // the take and the frees of one cycle never meet on a slot.
  always_comb begin
    take_mask = '0;
    for (int place = 0; place < BLOCK_SLOTS; place++) begin
      if (take && (count_t'(place) <= take_count)) begin
        take_mask[pick_q[place]] = 1'b1;
      end
    end
  end

  always_comb begin
    free_mask = '0;
    for (int entry = 0; entry < SLOTS; entry++) begin
      for (int place = 0; place < BLOCK_SLOTS; place++) begin
        if (entry_free[entry] && (count_t'(place) <= count_q[entry])) begin
          free_mask[list_q[entry][place]] = 1'b1;
        end
      end
    end
  end

  assign used_d   = (used_q & ~free_mask) | take_mask;
  assign state_en = take || (entry_free != '0);

  sal_reg #(
      .WIDTH(SLOTS)
  ) u_used (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_en),
      .d    (used_d),
      .q    (used_q)
  );

  // The k-th pick is the free slot with k free slots below it, each rank
  // counted on its own so that no chain runs through the sixteen slots. A
  // pick with too few free slots is never taken.
  always_comb begin
    logic [SLOTS-1:0] free;
    free   = ~used_q;
    pick_d = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int place = 0; place < BLOCK_SLOTS; place++) begin
        if (free[slot] && ($countones(free & ((SLOTS'(1) << slot) - 1'b1)) == place)) begin
          pick_d[place] |= slot_t'(slot);
        end
      end
    end
    for (int place = 0; place < BLOCK_SLOTS; place++) begin
      room_d[place] = $countones(free) > place;
    end
  end

  sal_reg u_changed (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_en || changed_q),
      .d    (state_en),
      .q    (changed_q)
  );

  sal_reg u_take (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (take || take_q),
      .d    (take),
      .q    (take_q)
  );

  sal_reg #(
      .WIDTH      (BLOCK_SLOTS * SLOT_W),
      .RESET_VALUE(PICK_RESET)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (changed_q),
      .d    (pick_d),
      .q    (pick_q)
  );

  sal_reg #(
      .WIDTH      (BLOCK_SLOTS),
      .RESET_VALUE('1)
  ) u_room (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (changed_q),
      .d    (room_d),
      .q    (room_q)
  );

  // ENTRIES
  // The entry is the block's first slot, which no other block holds.
  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_entry
    sal_reg_nr #(
        .WIDTH(BLOCK_SLOTS * SLOT_W + COUNT_W)
    ) u_list (
        .clk(clk),
        .en (take && (pick_q[0] == slot_t'(entry))),
        .d  ({pick_q, take_count}),
        .q  ({list_q[entry], count_q[entry]})
    );
  end

  assign take_entry  = pick_q[0];
  assign room        = take_q ? '0 : room_q;
  assign entry_list  = list_q;
  assign entry_count = count_q;
  assign slot_used   = used_q;

endmodule
