// Cycle counter for the activity monitors, bound to the time base.
module sal_cycle_activity (
    input logic clk
);

  int unsigned node;
  bit          counts;
  bit          gated;

  initial begin
    node = sal_activity_pkg::node_of($sformatf("%m"));
    counts = sal_activity_pkg::register_timebase($sformatf("%m"), node);
    gated = sal_activity_pkg::in_top($sformatf("%m"));
  end

  always begin
    // A unit testbench never sets top_counting, and it never waits on it either
    // verilator lint_off WAITCONST
    if (gated) wait (sal_activity_pkg::top_counting);
    // verilator lint_on WAITCONST
    @(posedge clk);
    sal_activity_pkg::node_cycle(node, counts);
  end

endmodule
