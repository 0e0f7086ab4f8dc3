// Cycle counter for the activity monitors, bound to the time base.
module sal_cycle_activity (
    input logic clk
);

  always @(posedge clk) begin
    sal_activity_pkg::add_cycle();
  end

endmodule
