// Assertions bound to every sal_fifo_stale.
module sal_fifo_stale_checker
  import sal_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [GROUPS-1:0] epoch_low,
    input logic              in_valid,
    input logic              in_ready,
    input group_t            in_group,
    input logic              in_mark,   // low bit of the entry's epoch
    input logic              in_stale,
    input logic              out_valid,
    input logic              out_stale,
    input logic [ PTR_W-1:0] wr_ptr,
    input logic [ PTR_W-1:0] rd_ptr
);

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic checks_on = 1'b0;

  // Assertions sample this flop instead of the reset, which the flops of the
  // design take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // EPOCH MODEL
  // Each entry keeps its group and the low bit of its epoch. An entry that
  // came in stale, or whose group's low epoch bit differed from its own in
  // any cycle since it was written, has seen its epoch move.
  group_t [DEPTH-1:0] group_q;
  logic   [DEPTH-1:0] mark_q;
  logic   [DEPTH-1:0] moved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (in_valid && in_ready && (wr_ptr == PTR_W'(slot))) begin
          moved_q[slot] <= in_stale || (in_mark != epoch_low[in_group]);
        end else if (mark_q[slot] != epoch_low[group_q[slot]]) begin
          moved_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (in_valid && in_ready && (wr_ptr == PTR_W'(slot))) begin
        group_q[slot] <= in_group;
        mark_q[slot]  <= in_mark;
      end
    end
  end

  // An entry once stale leaves stale, and one whose epoch never moved leaves
  // current.
  a_stale_head :
  assert property (@(posedge clk) disable iff (!checks_on) out_valid |-> out_stale == moved_q[rd_ptr]);

  a_known_stale :
  assert property (@(posedge clk) disable iff (!checks_on) out_valid |-> !$isunknown(out_stale));

endmodule
