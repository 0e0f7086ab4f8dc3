// Assertions bound to every sal_reset_sync.
module sal_reset_sync_checker (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  logic       reset_seen;
  logic [1:0] edges_since_release;
  logic       release_due;

  // The input reset is used only as an asynchronous reset here, so the
  // checker samples no asynchronous net. Checks start at the first reset,
  // because the flops power up unknown.
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      reset_seen          <= 1'b1;
      edges_since_release <= '0;
    end else if (edges_since_release != 2'd3) begin
      edges_since_release <= edges_since_release + 2'd1;
    end
  end

  assign release_due = edges_since_release >= 2'd2;

  default clocking @(posedge clk);
  endclocking

  a_release_after_two_edges :
  assert property (reset_seen === 1'b1 |-> rst_n_out == release_due);

endmodule
