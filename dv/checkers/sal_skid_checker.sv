// Assertions bound to every sal_skid.
module sal_skid_checker #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             spare_valid,
    input logic [WIDTH-1:0] spare_data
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

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // REGISTERED READY
  a_ready_tracks_spare :
  assert property (in_ready == !spare_valid);

  a_spare_behind_output :
  assert property (spare_valid |-> out_valid);

  // SPARE ENTRY
  // The word taken while the output stalls stays put, then moves out first
  a_spare_kept :
  assert property (spare_valid && !out_ready |=> spare_valid && $stable(spare_data));

  a_spare_drains :
  assert property (spare_valid && out_ready |=> out_valid && out_data == $past(spare_data));

  a_spare_empties :
  assert property (spare_valid && out_ready |=> !spare_valid);

  // OUTPUT HANDSHAKE
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_known_control :
  assert property (!$isunknown({in_ready, out_valid}));

endmodule
