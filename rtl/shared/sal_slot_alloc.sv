// Blocks of one, two or four aligned slots in a buffer of sixteen slots.
module sal_slot_alloc #(
    parameter  int unsigned SLOTS  = 16,
    parameter  int unsigned SIZE_W = 2,              // log2 of the slots of a block
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned SIZES  = 3
) (
    input logic clk,
    input logic rst_n,

    // TAKE
    input  logic              take,
    input  logic [SIZE_W-1:0] take_size,
    output logic [SLOT_W-1:0] take_slot,
    output logic [ SIZES-1:0] fits,

    // FREES
    input  logic [SLOTS-1:0]             entry_free,
    output logic [SLOTS-1:0][SIZE_W-1:0] entry_size,
    output logic [SLOTS-1:0]             slot_used
);

  localparam int unsigned QUAD_SLOTS = 4;
  localparam int unsigned PAIR_SLOTS = 2;
  localparam int unsigned QUADS = SLOTS / QUAD_SLOTS;
  localparam int unsigned PAIRS = SLOTS / PAIR_SLOTS;
  localparam int unsigned QUAD_W = $clog2(QUADS);
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam logic [SIZE_W-1:0] SIZE_PAIR = SIZE_W'(1);
  localparam logic [SIZE_W-1:0] SIZE_QUAD = SIZE_W'(2);
  localparam int unsigned FIT_ONE = 0;
  localparam int unsigned FIT_PAIR = 1;
  localparam int unsigned FIT_QUAD = 2;

  typedef logic [SIZE_W-1:0] size_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [2:0] free_count_t;

  // SLOTS IN USE
  logic        [SLOTS-1:0] used_q;
  logic        [SLOTS-1:0] used_d;
  logic        [SLOTS-1:0] take_mask;
  logic        [SLOTS-1:0] free_mask;
  size_t       [SLOTS-1:0] entry_size_q;
  logic        [SIZES-1:0] fit_q;
  logic        [SIZES-1:0] fit_d;

  // FREE BLOCKS
  logic        [QUADS-1:0] quad_empty;
  logic        [PAIRS-1:0] pair_free;
  free_count_t [QUADS-1:0] quad_free_count;
  slot_t                   one_slot;
  slot_t                   pair_slot;
  slot_t                   quad_slot;

  always_comb begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_empty[quad] = used_q[QUAD_SLOTS*quad+:QUAD_SLOTS] == '0;
      quad_free_count[quad] = '0;
      for (int offset = 0; offset < QUAD_SLOTS; offset++) begin
        quad_free_count[quad] += free_count_t'(!used_q[QUAD_SLOTS*quad+offset]);
      end
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_free[pair] = used_q[PAIR_SLOTS*pair+:PAIR_SLOTS] == '0;
    end
  end

  // One slot: the first free slot of the first quad with the fewest free
  // slots, so small blocks fill quads that are already broken up.
  always_comb begin
    logic [QUAD_W-1:0] quad_pick;
    quad_pick = '0;
    for (int count = QUAD_SLOTS; count >= 1; count--) begin
      for (int quad = QUADS - 1; quad >= 0; quad--) begin
        if (quad_free_count[quad] == free_count_t'(count)) begin
          quad_pick = QUAD_W'(quad);
        end
      end
    end
    one_slot = {quad_pick, 2'b00};
    for (int offset = QUAD_SLOTS - 1; offset >= 0; offset--) begin
      if (!used_q[{quad_pick, 2'(offset)}]) begin
        one_slot = {quad_pick, 2'(offset)};
      end
    end
  end

  // Pair: the first free pair whose partner pair is in use, and otherwise the
  // first free pair, which then starts an empty quad.
  always_comb begin
    logic [PAIR_W-1:0] pair_pick;
    pair_pick = '0;
    for (int pair = PAIRS - 1; pair >= 0; pair--) begin
      if (pair_free[pair]) begin
        pair_pick = PAIR_W'(pair);
      end
    end
    for (int pair = PAIRS - 1; pair >= 0; pair--) begin
      if (pair_free[pair] && !pair_free[pair^1]) begin
        pair_pick = PAIR_W'(pair);
      end
    end
    pair_slot = {pair_pick, 1'b0};
  end

  always_comb begin
    quad_slot = '0;
    for (int quad = QUADS - 1; quad >= 0; quad--) begin
      if (quad_empty[quad]) begin
        quad_slot = {QUAD_W'(quad), 2'b00};
      end
    end
  end

  always_comb begin
    case (take_size)
      SIZE_PAIR: take_slot = pair_slot;
      SIZE_QUAD: take_slot = quad_slot;
      default:   take_slot = one_slot;
    endcase
  end

  // NEXT STATE
  // A block is taken only from free slots and freed only while in use, so
  // the take and the frees of one cycle never meet on a slot.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_t pair_entry;
      slot_t quad_entry;
      pair_entry = slot_t'(slot) & ~slot_t'(1);
      quad_entry = slot_t'(slot) & ~slot_t'(3);
      take_mask[slot] = take && ((slot_t'(slot) & ~((slot_t'(1) << take_size) - 1'b1)) == take_slot);
      free_mask[slot] = entry_free[slot]
          || (entry_free[pair_entry] && (entry_size_q[pair_entry] == SIZE_PAIR))
          || (entry_free[quad_entry] && (entry_size_q[quad_entry] == SIZE_QUAD));
    end
  end

  assign used_d = (used_q & ~free_mask) | take_mask;

  sal_reg #(
      .WIDTH(SLOTS)
  ) u_used (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (take || (entry_free != '0)),
      .d    (used_d),
      .q    (used_q)
  );

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_entry
    sal_reg #(
        .WIDTH(SIZE_W)
    ) u_size (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (take && (take_slot == slot_t'(slot))),
        .d    (take_size),
        .q    (entry_size_q[slot])
    );
  end

  // The flags of free blocks follow the next state, so a block freed in one
  // cycle can be taken in the next.
  always_comb begin
    fit_d = '0;
    for (int quad = 0; quad < QUADS; quad++) begin
      fit_d[FIT_QUAD] |= used_d[QUAD_SLOTS*quad+:QUAD_SLOTS] == '0;
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      fit_d[FIT_PAIR] |= used_d[PAIR_SLOTS*pair+:PAIR_SLOTS] == '0;
    end
    fit_d[FIT_ONE] = !(&used_d);
  end

  sal_reg #(
      .WIDTH      (SIZES),
      .RESET_VALUE('1)
  ) u_fit (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (take || (entry_free != '0)),
      .d    (fit_d),
      .q    (fit_q)
  );

  assign fits       = fit_q;
  assign entry_size = entry_size_q;
  assign slot_used  = used_q;

endmodule
