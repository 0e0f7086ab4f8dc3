// Assertions bound to every sal_fifo.
module sal_fifo_checker #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic [  PTR_W-1:0] wr_ptr,
    input logic [  PTR_W-1:0] rd_ptr
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [PTR_W:0] PTR_LIMIT = (PTR_W + 1)'(DEPTH);

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic               checks_on = 1'b0;
  logic               fifo_push;
  logic               fifo_pop;
  logic [COUNT_W-1:0] count_next;
  logic [    PTR_W:0] wr_ptr_expected;

  // Assertions sample this flop instead of the reset, which the flops of the
  // design take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  assign fifo_push  = in_valid && in_ready;
  assign fifo_pop   = out_valid && out_ready;
  assign count_next = count + COUNT_W'(fifo_push) - COUNT_W'(fifo_pop);

  // Write pointer expected from the read pointer and the count
  always_comb begin
    wr_ptr_expected = (PTR_W + 1)'(rd_ptr) + (PTR_W + 1)'(count);
    if (wr_ptr_expected >= PTR_LIMIT) begin
      wr_ptr_expected = wr_ptr_expected - PTR_LIMIT;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // OCCUPANCY
  a_no_push_when_full :
  assert property (fifo_push |-> count < FULL_COUNT || fifo_pop);

  // The input ready follows the count alone, so a consumer's ready never
  // reaches the producer through the FIFO.
  a_ready_from_count :
  assert property (in_ready == (count < FULL_COUNT));

  a_no_pop_when_empty :
  assert property (fifo_pop |-> count != '0);

  // Constant when DEPTH fills the count width, and kept for the other depths
  // verilator lint_off CMPCONST
  a_count_bound :
  assert property (count <= FULL_COUNT);
  // verilator lint_on CMPCONST

  a_count_step :
  assert property (1'b1 |=> count == $past(count_next));

  a_valid_matches_count :
  assert property (out_valid == (count != '0));

  // ORDER
  a_pointers_in_range :
  assert property ({1'b0, wr_ptr} < PTR_LIMIT && {1'b0, rd_ptr} < PTR_LIMIT);

  a_pointers_match_count :
  assert property ({1'b0, wr_ptr} == wr_ptr_expected);

  // OUTPUT HANDSHAKE
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_known_control :
  assert property (!$isunknown({in_ready, out_valid, count}));

endmodule
