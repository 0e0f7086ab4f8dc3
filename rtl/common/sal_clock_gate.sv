// Latch-based clock gate with a test override.
module sal_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  logic gate_en;

  assign gate_en = en | test_en;

`ifdef SYNTHESIS

  sg13g2_lgcp_1 u_cell (
      .GCLK(gclk),
      .CLK (clk),
      .GATE(gate_en)
  );

`else

  logic gate_en_latched;

  always_latch begin
    if (!clk) begin
      gate_en_latched = gate_en;
    end
  end

  assign gclk = clk & gate_en_latched;

`endif

endmodule
