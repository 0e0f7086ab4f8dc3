// Synchronous first-word-fall-through FIFO in flops.
module sal_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  logic               fifo_push;
  logic               fifo_pop;
  logic               fifo_full;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [  WIDTH-1:0] slot_data_q[DEPTH];

  // HANDSHAKE
  // The input ready comes from the count alone, so a full FIFO refuses a push
  // even in a cycle it pops. No ready passes through from the consumer.
  assign fifo_full = count_q == COUNT_W'(DEPTH);
  assign in_ready  = ~fifo_full;
  assign out_valid = count_q != '0;
  assign fifo_push = in_valid & in_ready;
  assign fifo_pop  = out_valid & out_ready;
  assign out_data  = slot_data_q[rd_ptr_q];
  assign count     = count_q;

  // STORAGE
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    sal_reg_nr #(
        .WIDTH(WIDTH)
    ) u_data (
        .clk(clk),
        .en (fifo_push && (wr_ptr_q == PTR_W'(unsigned'(slot)))),
        .d  (in_data),
        .q  (slot_data_q[slot])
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
