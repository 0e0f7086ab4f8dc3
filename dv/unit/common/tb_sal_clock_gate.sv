// Unit test of sal_clock_gate.
module tb_sal_clock_gate;

  localparam int unsigned SEED = 29;
  localparam int unsigned CYCLES = 3000;

  logic        clk;
  logic        gate_en;
  logic        test_en;
  logic        gclk;
  int unsigned passed;
  int unsigned failed;
  int unsigned gclk_rises;
  int unsigned expected_rises;

  // DUT
  sal_clock_gate u_clock_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s at %0t", what, $time);
    end
  endfunction

  // GATED CLOCK EDGES
  // The clock rises at 5 and falls at 0 modulo 10. A gated edge at any other
  // time is a glitch or a shortened pulse.
  always @(gclk) begin
    if (gclk === 1'b1) begin
      gclk_rises++;
      check(clk === 1'b1 && ($time % 10) == 5, "gated rise off a clock rise");
    end else begin
      check(clk === 1'b0 && ($time % 10) == 0, "gated fall off a clock fall");
    end
  end

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    gclk_rises = 0;
    expected_rises = 0;
    gate_en = 1'b0;
    test_en = 1'b0;
    repeat (3) @(posedge clk);

    // Enables change just after the rising edge, as from a flop
    gclk_rises = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1;
      gate_en = $urandom_range(0, 2) == 0;
      test_en = (cycle > CYCLES / 2) && ($urandom_range(0, 3) == 0);
      if (gate_en || test_en) expected_rises++;
      @(posedge clk);
    end
    #1 gate_en = 1'b0;
    test_en = 1'b0;
    repeat (4) @(posedge clk);
    check(gclk_rises == expected_rises, $sformatf(
          "gated rises %0d, expected %0d", gclk_rises, expected_rises));

    // Enable pulses while the clock is high never pass
    gclk_rises = 0;
    for (int pulse = 0; pulse < 20; pulse++) begin
      @(posedge clk);
      #1 gate_en = 1'b1;
      #2 gate_en = 1'b0;
      #1 test_en = 1'b1;
      #0 test_en = 1'b0;
    end
    repeat (2) @(posedge clk);
    check(gclk_rises == 0, "enable glitch while the clock is high");

    // Test enable alone keeps the clock running
    @(negedge clk);
    test_en = 1'b1;
    gclk_rises = 0;
    repeat (50) @(posedge clk);
    #1 check(gclk_rises == 50, "test enable passes every edge");
    test_en = 1'b0;

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
