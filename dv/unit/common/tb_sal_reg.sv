// Unit test of sal_reg and sal_reg_nr.
module tb_sal_reg;

  localparam int unsigned SEED = 11;
  localparam int unsigned CYCLES = 4000;
  localparam logic [7:0] RESET_8 = 8'ha5;
  localparam logic [69:0] RESET_70 = 70'h2a_5a5a_0f0f_3c3c_1234;

  logic               clk;
  logic               rst_n;
  logic               en_1;
  logic               en_8;
  logic               en_70;
  logic               en_nr;
  logic               d_1;
  logic        [ 7:0] d_8;
  logic        [69:0] d_70;
  logic        [15:0] d_nr;
  logic               q_1;
  logic        [ 7:0] q_8;
  logic        [69:0] q_70;
  logic        [15:0] q_nr;

  logic               expected_1;
  logic        [ 7:0] expected_8;
  logic        [69:0] expected_70;
  logic        [15:0] expected_nr;
  logic               known_nr;
  int unsigned        passed;
  int unsigned        failed;

  // DUTS
  sal_reg u_reg_1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en_1),
      .d    (d_1),
      .q    (q_1)
  );

  sal_reg #(
      .WIDTH      (8),
      .RESET_VALUE(RESET_8)
  ) u_reg_8 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en_8),
      .d    (d_8),
      .q    (q_8)
  );

  sal_reg #(
      .WIDTH      (70),
      .RESET_VALUE(RESET_70)
  ) u_reg_70 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en_70),
      .d    (d_70),
      .q    (q_70)
  );

  sal_reg_nr #(
      .WIDTH(16)
  ) u_reg_nr (
      .clk(clk),
      .en (en_nr),
      .d  (d_nr),
      .q  (q_nr)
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

  function automatic void check_outputs();
    check(q_1 == expected_1, "sal_reg width 1");
    check(q_8 == expected_8, "sal_reg width 8");
    check(q_70 == expected_70, "sal_reg width 70");
    if (known_nr) begin
      check(q_nr == expected_nr, "sal_reg_nr width 16");
    end
  endfunction

  function automatic void load_reset_values();
    expected_1  = 1'b0;
    expected_8  = RESET_8;
    expected_70 = RESET_70;
  endfunction

  // MODEL
  function automatic void update_model();
    if (rst_n) begin
      if (en_1) expected_1 = d_1;
      if (en_8) expected_8 = d_8;
      if (en_70) expected_70 = d_70;
    end
    if (en_nr) begin
      expected_nr = d_nr;
      known_nr    = 1'b1;
    end
  endfunction

  // STIMULUS
  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    known_nr = 1'b0;
    expected_nr = '0;
    {en_1, en_8, en_70, en_nr} = '0;
    {d_1, d_8, d_70, d_nr} = '0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    load_reset_values();
    #1 check_outputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit reset_pulse;

      @(negedge clk);
      check_outputs();
      rst_n = 1'b1;
      en_1 = $urandom_range(0, 3) == 0;
      en_8 = $urandom_range(0, 1) == 0;
      en_70 = $urandom_range(0, 4) != 0;
      en_nr = $urandom_range(0, 2) == 0;
      d_1 = 1'($urandom);
      d_8 = 8'($urandom);
      d_70 = {6'($urandom), $urandom, $urandom};
      d_nr = 16'($urandom);

      // Reset pulse in mid-cycle, checked before the next edge
      reset_pulse = $urandom_range(0, 199) == 0;
      if (reset_pulse) begin
        #2 rst_n = 1'b0;
        load_reset_values();
        #1 check_outputs();
      end

      @(posedge clk);
      update_model();
    end

    @(negedge clk);
    check_outputs();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
