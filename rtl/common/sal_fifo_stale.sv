// Flop FIFO of records tagged with a group's tracker epoch, each marked stale once that epoch moves.
module sal_fifo_stale
  import sal_pkg::*;
#(
    parameter  type         ENTRY_T = place_done_t,  // a record with the fields group and epoch
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ GROUPS-1:0] epoch_low,  // low bit of every group's epoch
    input  logic               in_valid,
    output logic               in_ready,
    input  ENTRY_T             in_data,
    input  logic               in_stale,
    output logic               out_valid,
    input  logic               out_ready,
    output ENTRY_T             out_data,
    output logic               out_stale,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  logic               fifo_push;
  logic               fifo_pop;
  logic               fifo_full;
  logic               in_moved;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  ENTRY_T             slot_data_q [DEPTH];
  logic [  DEPTH-1:0] slot_stale_q;

  // HANDSHAKE
  assign fifo_full = count_q == COUNT_W'(DEPTH);
  assign in_ready  = ~fifo_full;
  assign out_valid = count_q != '0;
  assign fifo_push = in_valid & in_ready;
  assign fifo_pop  = out_valid & out_ready;
  assign out_data  = slot_data_q[rd_ptr_q];
  assign out_stale = slot_stale_q[rd_ptr_q];
  assign count     = count_q;

  // STORAGE
  // The epoch only ever steps by one, so its low bit flips at every step.
  // Each entry compares that bit with its own in every cycle it is held, so
  // it sees every step, however many follow, and keeps the mark once set.
  assign in_moved = in_data.epoch[0] != epoch_low[in_data.group];

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic write;
    logic moved;

    assign write = fifo_push && (wr_ptr_q == PTR_W'(unsigned'(slot)));
    assign moved = slot_data_q[slot].epoch[0] != epoch_low[slot_data_q[slot].group];

    sal_reg_nr #(
        .WIDTH($bits(ENTRY_T))
    ) u_data (
        .clk(clk),
        .en (write),
        .d  (in_data),
        .q  (slot_data_q[slot])
    );

    sal_reg u_stale (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write || (moved && !slot_stale_q[slot])),
        .d    (!write || in_stale || in_moved),
        .q    (slot_stale_q[slot])
    );
  end

  // POINTERS AND COUNT
  sal_reg #(
      .WIDTH(PTR_W)
  ) u_wr_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (fifo_push),
      .d    ((wr_ptr_q == LAST_SLOT) ? '0 : wr_ptr_q + 1'b1),
      .q    (wr_ptr_q)
  );

  sal_reg #(
      .WIDTH(PTR_W)
  ) u_rd_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (fifo_pop),
      .d    ((rd_ptr_q == LAST_SLOT) ? '0 : rd_ptr_q + 1'b1),
      .q    (rd_ptr_q)
  );

  sal_reg #(
      .WIDTH(COUNT_W)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (fifo_push ^ fifo_pop),
      .d    (fifo_push ? count_q + 1'b1 : count_q - 1'b1),
      .q    (count_q)
  );

endmodule
