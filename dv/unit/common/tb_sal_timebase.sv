// Unit test of sal_timebase and of the flop activity monitor on it.
module tb_sal_timebase;

  localparam int unsigned SEED = 43;
  localparam logic [6:0] PRESCALE_96MHZ = 7'd95;

  logic               clk;
  logic               rst_n;
  logic        [ 6:0] cfg_prescale;
  logic               tick_us;
  logic        [15:0] now_us;

  int unsigned        passed;
  int unsigned        failed;
  int unsigned        edges_since_release;
  int unsigned        ticks_seen;

  // DUT
  sal_timebase u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_prescale(cfg_prescale),
      .tick_us     (tick_us),
      .now_us      (now_us)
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

  task automatic apply_reset();
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    edges_since_release = 0;
    ticks_seen = 0;
  endtask

  // Runs with a fixed prescale from reset, checking every edge. A tick is due
  // at the edges numbered 1 + k * (prescale + 1) after the first, and the
  // count equals the ticks seen before the edge.
  task automatic run_from_reset(input logic [6:0] prescale, input int unsigned edges);
    int unsigned period;

    period = 32'(prescale) + 1;
    cfg_prescale = prescale;
    apply_reset();
    repeat (edges) begin
      @(posedge clk);
      edges_since_release++;
      check(tick_us == (edges_since_release >= 2 && (edges_since_release - 1) % period == 0),
            $sformatf("tick at edge %0d, prescale %0d", edges_since_release, prescale));
      check(now_us == 16'(ticks_seen), "microsecond count");
      if (tick_us) ticks_seen++;
    end
  endtask

  // Gap in edges between two ticks
  task automatic measure_period(output int unsigned gap);
    gap = 0;
    do begin
      @(posedge clk);
      gap++;
    end while (!tick_us && gap < 1000);
  endtask

  initial begin
    int unsigned gap;

    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    edges_since_release = 0;
    ticks_seen = 0;
    cfg_prescale = PRESCALE_96MHZ;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;

    // FIXED PRESCALES
    run_from_reset(PRESCALE_96MHZ, 3000);
    run_from_reset(7'd0, 300);
    run_from_reset(7'd1, 300);
    run_from_reset(7'd127, 1000);
    for (int trial = 0; trial < 8; trial++) begin
      run_from_reset(7'($urandom_range(2, 126)), 800);
    end

    // Reset in mid-period restarts the prescaler
    run_from_reset(7'd9, 37);
    run_from_reset(7'd9, 200);

    // COUNT WRAP
    run_from_reset(7'd0, 65540);
    @(negedge clk);
    check(now_us == 16'd3 && ticks_seen == 65539, "microsecond count wraps at 2^16");

    // PRESCALE CHANGES
    // Lowered below the running count, the prescaler wraps at once.
    cfg_prescale = PRESCALE_96MHZ;
    apply_reset();
    repeat (50) @(posedge clk);
    @(negedge clk);
    cfg_prescale = 7'd3;
    measure_period(gap);
    check(gap == 2, $sformatf("tick %0d edges after lowering the prescale", gap));
    repeat (5) begin
      measure_period(gap);
      check(gap == 4, "period after lowering the prescale");
    end

    // Raised, the running period stretches and the next ones are exact.
    @(negedge clk);
    cfg_prescale = PRESCALE_96MHZ;
    measure_period(gap);
    check(gap <= 96, "period while raising the prescale");
    repeat (5) begin
      measure_period(gap);
      check(gap == 96, "period after raising the prescale");
    end

    // IDLE ACTIVITY
    // Over ten whole periods the prescaler enables 7 bits every cycle, the
    // tick flop 1 bit twice a period and the count 16 bits once a period.
    @(negedge clk);
    sal_activity_pkg::reset_counts();
    repeat (960) @(posedge clk);
    @(negedge clk);
    check(sal_activity_pkg::read_cycles() == 960, "activity cycles");
    check(sal_activity_pkg::read_total_bits() == 24, "activity flop inventory");
    check(sal_activity_pkg::read_enable_bits() == 7 * 960 + 2 * 10 + 16 * 10, $sformatf(
          "activity enable bits %0d", sal_activity_pkg::read_enable_bits()));
    check(sal_activity_pkg::read_ram_accesses() == 0, "activity RAM accesses");
    $display("timebase enable share at 96 MHz: %0.4f", sal_activity_pkg::enable_share());

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
