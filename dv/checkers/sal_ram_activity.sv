// RAM access monitor bound to every sal_ram_1p and sal_ram_2p.
module sal_ram_activity #(
    parameter int unsigned PORTS = 1
) (
    input logic             clk,
    input logic [PORTS-1:0] access
);

  int unsigned site;
  int unsigned node;
  bit          gated;

  initial begin
    node = sal_activity_pkg::node_of($sformatf("%m"));
    site = sal_activity_pkg::register_ram($sformatf("%m"), node);
    gated = sal_activity_pkg::in_top($sformatf("%m"));
  end

`ifdef VERILATOR
  // A Verilator model of a receiver takes no wait, so the gate is sampled at every clock
  always @(posedge clk) begin
    if (!gated || sal_activity_pkg::counting()) begin
      for (int port = 0; port < PORTS; port++) begin
        if (access[port] == 1'b1) begin
          sal_activity_pkg::ram_used(site, node, 1);
        end
      end
    end
  end
`else
  always begin
    // A unit testbench never sets top_counting, and it never waits on it either
    // verilator lint_off WAITCONST
    if (gated) wait (sal_activity_pkg::top_counting);
    // verilator lint_on WAITCONST
    @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      if (access[port] == 1'b1) begin
        sal_activity_pkg::ram_used(site, node, 1);
      end
    end
  end
`endif

endmodule
