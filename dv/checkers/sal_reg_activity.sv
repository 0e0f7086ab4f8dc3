// Flop enable monitor bound to every sal_reg and sal_reg_nr.
module sal_reg_activity #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic en
);

  initial begin
    sal_activity_pkg::add_flop_bits(WIDTH);
  end

  always @(posedge clk) begin
    if (en == 1'b1) begin
      sal_activity_pkg::add_enable_bits(WIDTH);
    end
  end

endmodule
