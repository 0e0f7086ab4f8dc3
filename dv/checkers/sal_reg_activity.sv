// Flop enable monitor bound to every sal_reg and sal_reg_nr.
module sal_reg_activity #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic en
);

  int unsigned site;
  int unsigned node;
  bit          gated;

  initial begin
    node = sal_activity_pkg::node_of($sformatf("%m"));
    site = sal_activity_pkg::register_flops($sformatf("%m"), node, WIDTH);
    gated = sal_activity_pkg::in_top($sformatf("%m"));
  end

`ifdef VERILATOR
  // A Verilator model of a receiver takes no wait, so the gate is sampled at every clock
  always @(posedge clk) begin
    if ((!gated || sal_activity_pkg::counting()) && en == 1'b1) begin
      sal_activity_pkg::flops_enabled(site, node, WIDTH);
    end
  end
`else
  always begin
    // A unit testbench never sets top_counting, and it never waits on it either
    // verilator lint_off WAITCONST
    if (gated) wait (sal_activity_pkg::top_counting);
    // verilator lint_on WAITCONST
    @(posedge clk);
    if (en == 1'b1) begin
      sal_activity_pkg::flops_enabled(site, node, WIDTH);
    end
  end
`endif

endmodule
