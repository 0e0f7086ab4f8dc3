// RAM access monitor bound to every sal_ram_1p and sal_ram_2p.
module sal_ram_activity #(
    parameter int unsigned PORTS = 1
) (
    input logic             clk,
    input logic [PORTS-1:0] access
);

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (access[port] == 1'b1) begin
        sal_activity_pkg::add_ram_accesses(1);
      end
    end
  end

endmodule
