// Two-epoch held-PSN table shared by the repair holdoff and the NACK filter.
module sal_held #(
    parameter int unsigned GROUPS = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              tick_us,
    input  logic [       7:0] cfg_holdoff_us,  // microseconds per epoch, 0 acts as 1
    input  logic [GROUPS-1:0] group_clear,
    output logic              init_done,
    input  logic              req_valid,
    output logic              req_ready,
    input  logic [       3:0] req_group,
    input  logic [      23:0] req_base,
    input  logic [      63:0] req_bitmap,
    output logic              rsp_valid,       // three cycles after the accepted request
    output logic [      63:0] rsp_fresh,
    output logic [      63:0] rsp_held
);

  localparam int unsigned BLOCKS = 8;
  localparam int unsigned ENTRIES = GROUPS * BLOCKS;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned TAG_W = 18;
  localparam int unsigned BITMAP_W = 64;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [BITMAP_W-1:0] current;
    logic [BITMAP_W-1:0] previous;
  } held_entry_t;

  typedef struct packed {
    logic [INDEX_W-1:0]  index;
    logic [TAG_W-1:0]    tag;
    logic [BITMAP_W-1:0] bitmap;
  } held_req_t;

  localparam int unsigned ENTRY_W = $bits(held_entry_t);

  if (GROUPS < 2 || GROUPS > 16) begin : g_bad_groups
    $error("sal_held: GROUPS must lie between 2 and 16");
  end

  logic                       init_done_q;
  logic                       init_active;
  logic        [ INDEX_W-1:0] init_index_q;
  logic        [         7:0] holdoff_ticks_q;
  logic                       epoch_advance;
  logic        [ ENTRIES-1:0] age_current_q;
  logic        [ ENTRIES-1:0] age_previous_q;
  logic                       cancel_s2_q;
  logic                       write_s2;
  logic                       req_accept;
  held_req_t                  req_next;
  held_req_t                  req_s1;
  logic                       valid_s1_q;
  logic                       valid_s2_q;
  logic                       ram_req;
  logic                       ram_we;
  logic        [ INDEX_W-1:0] ram_addr;
  logic        [ ENTRY_W-1:0] ram_wdata;
  logic        [ ENTRY_W-1:0] ram_rdata;
  held_entry_t                entry_s2;
  held_entry_t                entry_next_s2;
  logic                       entry_hit_s2;
  logic                       tag_hit_s2;
  logic                       epoch_same_s2;
  logic                       epoch_behind_s2;
  logic        [BITMAP_W-1:0] current_s2;
  logic        [BITMAP_W-1:0] previous_s2;
  logic        [BITMAP_W-1:0] held_s2;
  logic        [BITMAP_W-1:0] fresh_s2;
  logic                       rsp_valid_q;
  logic                       unused_request_bits;

  // INIT SWEEP
  assign init_active = ~init_done_q;

  sal_reg #(
      .WIDTH(INDEX_W)
  ) u_init_index (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_active),
      .d    (init_index_q + 1'b1),
      .q    (init_index_q)
  );

  sal_reg u_init_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_active && (init_index_q == INDEX_W'(ENTRIES - 1))),
      .d    (1'b1),
      .q    (init_done_q)
  );

  assign init_done = init_done_q;

  // EPOCH COUNTER
  // Two epochs after the last write every entry has expired, so the counter
  // stops there and an idle table moves no flop.
  logic [1:0] quiet_epochs_q;
  logic       epoch_running;

  assign epoch_running = (quiet_epochs_q != 2'd2) || valid_s2_q;
  assign epoch_advance = tick_us && epoch_running &&
      ({1'b0, holdoff_ticks_q} + 9'd1 >= {1'b0, cfg_holdoff_us});

  sal_reg #(
      .WIDTH(8)
  ) u_holdoff_ticks (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tick_us && epoch_running),
      .d    (epoch_advance ? 8'd0 : holdoff_ticks_q + 8'd1),
      .q    (holdoff_ticks_q)
  );

  sal_reg #(
      .WIDTH(2),
      .RESET_VALUE(2'd2)
  ) u_quiet_epochs (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s2_q || epoch_advance),
      .d    (valid_s2_q ? 2'd0 : quiet_epochs_q + 2'd1),
      .q    (quiet_epochs_q)
  );

  // REQUEST
  // The single port reads in stage 1 and writes in stage 2, so a request is
  // taken at most every second cycle. The request register serves both
  // stages, because the next request loads it no earlier than the write.
  assign req_ready = init_done_q & ~valid_s1_q;
  assign req_accept = req_valid & req_ready;
  assign req_next.index = {req_group[GROUP_W-1:0], req_base[8:6]};
  assign req_next.tag = req_base[23:6];
  assign req_next.bitmap = req_bitmap;
  assign unused_request_bits = ^{req_group, req_base[5:0]};

  sal_reg_nr #(
      .WIDTH($bits(held_req_t))
  ) u_req_s1 (
      .clk(clk),
      .en (req_accept),
      .d  (req_next),
      .q  (req_s1)
  );

  sal_reg u_valid_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (req_accept | valid_s1_q),
      .d    (req_accept),
      .q    (valid_s1_q)
  );

  sal_reg u_valid_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1_q | valid_s2_q),
      .d    (valid_s1_q),
      .q    (valid_s2_q)
  );

  // TABLE
  assign ram_req   = init_active | valid_s1_q | write_s2;
  assign ram_we    = init_active | write_s2;
  assign ram_addr  = init_active ? init_index_q : req_s1.index;
  assign ram_wdata = init_active ? '0 : entry_next_s2;

  sal_ram_1p #(
      .WORDS(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask('1),
      .rdata(ram_rdata)
  );

  // ENTRY AGE
  // Two flops per entry say whether it was written in this epoch or the one
  // before. An epoch step moves current to previous, so an entry ages out
  // however long it then stays untouched, and the RAM word needs no epoch.
  // A cleared group loses its entries at once, together with a request of
  // that group still in the pipeline.
  assign write_s2 = valid_s2_q && !cancel_s2_q && !group_clear[req_s1.index[INDEX_W-1-:GROUP_W]];

  sal_reg u_cancel_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s1_q || cancel_s2_q),
      .d    (valid_s1_q && group_clear[req_s1.index[INDEX_W-1-:GROUP_W]]),
      .q    (cancel_s2_q)
  );

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_age
    logic       write_entry;
    logic       clear_entry;
    logic       aged;
    logic [1:0] age_d;

    assign write_entry = write_s2 && (req_s1.index == INDEX_W'(entry));
    assign clear_entry = group_clear[entry/BLOCKS];
    assign aged = age_current_q[entry] || age_previous_q[entry];

    always_comb begin
      age_d = {age_current_q[entry], age_previous_q[entry]};
      if (clear_entry) begin
        age_d = 2'b00;
      end else if (epoch_advance) begin
        age_d = {1'b0, write_entry || age_current_q[entry]};
      end else if (write_entry) begin
        age_d[1] = 1'b1;
      end
    end

    sal_reg #(
        .WIDTH(2)
    ) u_age (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write_entry || (aged && (clear_entry || epoch_advance))),
        .d    (age_d),
        .q    ({age_current_q[entry], age_previous_q[entry]})
    );
  end

  // FILTER
  assign entry_s2 = ram_rdata;
  assign epoch_same_s2 = age_current_q[req_s1.index];
  assign epoch_behind_s2 = !age_current_q[req_s1.index] && age_previous_q[req_s1.index];
  assign tag_hit_s2 = entry_s2.tag == req_s1.tag;
  assign entry_hit_s2 = (epoch_same_s2 || epoch_behind_s2) && tag_hit_s2;

  always_comb begin
    current_s2  = '0;
    previous_s2 = '0;
    if (entry_hit_s2 && epoch_same_s2) begin
      current_s2  = entry_s2.current;
      previous_s2 = entry_s2.previous;
    end else if (entry_hit_s2 && epoch_behind_s2) begin
      previous_s2 = entry_s2.current;
    end
  end

  assign held_s2 = current_s2 | previous_s2;
  assign fresh_s2 = req_s1.bitmap & ~held_s2;

  assign entry_next_s2.tag = req_s1.tag;
  assign entry_next_s2.current = current_s2 | fresh_s2;
  assign entry_next_s2.previous = previous_s2;

  // RESPONSE
  sal_reg u_rsp_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_s2_q | rsp_valid_q),
      .d    (valid_s2_q),
      .q    (rsp_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(BITMAP_W)
  ) u_rsp_fresh (
      .clk(clk),
      .en (valid_s2_q),
      .d  (fresh_s2),
      .q  (rsp_fresh)
  );

  sal_reg_nr #(
      .WIDTH(BITMAP_W)
  ) u_rsp_held (
      .clk(clk),
      .en (valid_s2_q),
      .d  (req_s1.bitmap & held_s2),
      .q  (rsp_held)
  );

  assign rsp_valid = rsp_valid_q;

endmodule
