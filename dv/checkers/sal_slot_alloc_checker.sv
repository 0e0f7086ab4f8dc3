// Assertions and cover points bound to the slot allocator.
module sal_slot_alloc_checker #(
    parameter  int unsigned SLOTS       = 16,
    parameter  int unsigned COUNT_W     = 2,
    localparam int unsigned SLOT_W      = $clog2(SLOTS),
    localparam int unsigned BLOCK_SLOTS = 1 << COUNT_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                take,
    input logic [    COUNT_W-1:0]                              take_count,
    input logic [     SLOT_W-1:0]                              take_entry,
    input logic [BLOCK_SLOTS-1:0]                              room,
    input logic [      SLOTS-1:0]                              entry_free,
    input logic [      SLOTS-1:0][BLOCK_SLOTS-1:0][SLOT_W-1:0] entry_list,
    input logic [      SLOTS-1:0][    COUNT_W-1:0]             entry_count,
    input logic [      SLOTS-1:0]                              slot_used,
    input logic [BLOCK_SLOTS-1:0][     SLOT_W-1:0]             pick
);

  localparam int unsigned FREE_W = $clog2(SLOTS + 1);

  typedef logic [FREE_W-1:0] free_t;

  // LIVE ENTRIES
  // An entry is live from the cycle after its take until the cycle after its
  // free, the same cycles in which its slots show in slot_used.
  logic  [      SLOTS-1:0]             live_q;
  logic                                last_take;
  logic  [     SLOT_W-1:0]             last_entry;
  logic  [BLOCK_SLOTS-1:0][SLOT_W-1:0] last_pick;
  logic  [    COUNT_W-1:0]             last_count;
  logic                                last_take_kept;
  free_t                               live_slots_set;
  logic  [      SLOTS-1:0]             live_slots;
  free_t                               live_slot_count;
  free_t                               free_count;
  logic  [BLOCK_SLOTS-1:0]             room_expected;
  logic  [      SLOTS-1:0]             last_used;
  free_t                               last_free_count;
  logic                                picks_ok;
  logic                                block_scattered;
  logic                                single_between;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= '0;
      last_take <= 1'b0;
      last_used <= '0;
    end else begin
      live_q    <= (live_q & ~entry_free) | (take ? (SLOTS'(1) << take_entry) : '0);
      last_take <= take;
      last_used <= slot_used;
    end
  end

  // The entry of a take keeps its picks and count from the next cycle.
  always_ff @(posedge clk) begin
    if (take) begin
      last_entry <= take_entry;
      last_pick  <= pick;
      last_count <= take_count;
    end
  end

  assign last_take_kept = (entry_list[last_entry] == last_pick)
      && (entry_count[last_entry] == last_count);

  always_comb begin
    live_slots = '0;
    live_slot_count = '0;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (live_q[entry]) begin
        for (int place = 0; place < BLOCK_SLOTS; place++) begin
          if (place <= int'(entry_count[entry])) begin
            live_slots[entry_list[entry][place]] = 1'b1;
            live_slot_count = live_slot_count + 1'b1;
          end
        end
      end
    end
    live_slots_set = free_t'($countones(live_slots));
    free_count = free_t'(SLOTS - $countones(slot_used));
    last_free_count = free_t'(SLOTS - $countones(last_used));
    for (int place = 0; place < BLOCK_SLOTS; place++) begin
      room_expected[place] = last_free_count > free_t'(place);
    end
  end

  // PICKS OF A TAKE
  // The slots of a take are free and distinct. A block is scattered when two
  // of its slots in list order are not neighbours.
  always_comb begin
    picks_ok = 1'b1;
    block_scattered = 1'b0;
    single_between = 1'b0;
    for (int place = 0; place <= int'(take_count); place++) begin
      picks_ok &= !slot_used[pick[place]];
      for (int other = 0; other < place; other++) begin
        picks_ok &= pick[other] != pick[place];
      end
      if (place > 0) begin
        block_scattered |= int'(pick[place]) != int'(pick[place-1]) + 1;
      end
    end
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (live_q[entry] && (entry_count[entry] == '0)) begin
        single_between |= (entry_list[entry][0] > pick[0])
            && (entry_list[entry][0] < pick[BLOCK_SLOTS-1]);
      end
    end
  end

  // TAKES
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {take, room, entry_free, slot_used}
  ));

  a_take_known :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !$isunknown(
      {take_count, take_entry}
  ));

  a_take_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> free_count > free_t'(take_count));

  // The flags count the free slots of the cycle before, and read clear in
  // the cycle after a take.
  a_room_is_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) room == (last_take ? '0 : room_expected));

  a_no_take_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) last_take |-> !take);

  a_picks_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> picks_ok);

  a_entry_first_pick :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_entry == pick[0]);

  a_entry_keeps_take :
  assert property (@(posedge clk) disable iff (!rst_n) last_take |-> last_take_kept);

  // FREES
  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_free & ~live_q) == '0);

  a_take_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !live_q[take_entry]);

  // SLOTS IN USE
  // Equal counts with an equal union hold the live lists disjoint.
  a_used_is_live_lists :
  assert property (@(posedge clk) disable iff (!rst_n) slot_used == live_slots);

  a_live_lists_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) live_slot_count == live_slots_set);

  // COVER
  c_block_scattered :
  cover property (@(posedge clk) disable iff (!rst_n) take && (take_count != '0) && block_scattered);

  c_four_around_singles :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && (take_count == COUNT_W'(BLOCK_SLOTS - 1)) && single_between);

endmodule
