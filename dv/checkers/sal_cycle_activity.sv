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

`ifdef VERILATOR
  // A Verilator model of a receiver takes no wait, so the gate is sampled at
  // every clock. The store's flag is copied first, for the monitors of this model.
  always @(posedge clk) begin
    sal_activity_pkg::shared_counting = sal_activity_pkg::sal_activity_counting() != 0;
    if (!gated || sal_activity_pkg::counting()) sal_activity_pkg::node_cycle(node, counts);
  end
`else
  always begin
    // A unit testbench never sets top_counting, and it never waits on it either
    // verilator lint_off WAITCONST
    if (gated) wait (sal_activity_pkg::top_counting);
    // verilator lint_on WAITCONST
    @(posedge clk);
    sal_activity_pkg::node_cycle(node, counts);
  end
`endif

  // GATE TO THE STORE
  // Only the model that runs the test sees top_counting move. When it falls,
  // that model takes its copy of the per-node counts for the test to read.
  always @(sal_activity_pkg::top_counting) begin
    sal_activity_pkg::sal_activity_set_counting(int'(sal_activity_pkg::top_counting));
    if (!sal_activity_pkg::top_counting) sal_activity_pkg::collect();
  end

endmodule
