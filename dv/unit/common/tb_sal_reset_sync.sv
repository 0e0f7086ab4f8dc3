// Unit test of sal_reset_sync.
module tb_sal_reset_sync;

  localparam int unsigned SEED = 23;
  localparam int unsigned TRIALS = 60;

  logic        clk;
  logic        rst_n_in;
  logic        rst_n_out;
  int unsigned passed;
  int unsigned failed;

  // DUT
  sal_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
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

  // Offsets of 1 to 4 keep both reset edges clear of the clock's rising edge
  task automatic reset_release_test(input int unsigned low_cycles, input int unsigned offset);
    int unsigned edges;

    // Assertion is asynchronous
    @(negedge clk);
    repeat (offset) #1;
    rst_n_in = 1'b0;
    #1 check(rst_n_out === 1'b0, "output low right after assertion");
    repeat (low_cycles) @(posedge clk);
    #1 check(rst_n_out === 1'b0, "output low during reset");

    // Release takes exactly two clock edges
    @(negedge clk);
    repeat (offset) #1;
    rst_n_in = 1'b1;
    edges = 0;
    while (rst_n_out !== 1'b1 && edges < 10) begin
      @(posedge clk);
      #1 edges++;
    end
    check(edges == 2, $sformatf("release after %0d edges", edges));

    // Output stays high while the input does
    repeat ($urandom_range(
        1, 6
    )) begin
      @(posedge clk);
      #1 check(rst_n_out === 1'b1, "output high after release");
    end
  endtask

  initial begin
    void'($urandom(SEED));
    passed   = 0;
    failed   = 0;
    rst_n_in = 1'b1;

    for (int trial = 0; trial < TRIALS; trial++) begin
      reset_release_test($urandom_range(1, 5), $urandom_range(1, 4));
    end

    // Short pulse between two edges still resets
    @(posedge clk);
    #2 rst_n_in = 1'b0;
    #1 check(rst_n_out === 1'b0, "output low on a short pulse");
    #1 rst_n_in = 1'b1;
    @(posedge clk);
    #1 check(rst_n_out === 1'b0, "output low one edge after a short pulse");
    @(posedge clk);
    #1 check(rst_n_out === 1'b1, "output high two edges after a short pulse");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
