// Random backpressure on every AXI channel and on both MAC transmit ports.
module sal_test_backpressure;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  localparam int unsigned GROUPS_USED = 4;
  localparam int unsigned SEGMENTS = 60;

  sal_tb_env #(
    .RECEIVERS      (1),
    .NAME           ("backpressure"),
    .WATCHDOG_CYCLES(64'd3_000_000),
    .SEED           (64'd202)
  ) env ();

  initial begin
    env.start();

    // Host latency runs past 2 us, and every ready and valid of the memory drops at random.
    memory[0].set_backpressure(60, 0, 400);
    memory[1].set_backpressure(55, 0, 300);
    memory[0].interleave_percent = 60;
    mac_ready_percent[0] = 50;
    mac_ready_percent[1] = 40;

    for (int g = 0; g < GROUPS_USED; g++) begin
      int unsigned length;
      length = g == 0 ? SEG_BYTES_MAX : env.random.range(1, SEG_BYTES_MAX);
      env.open_group(g, psn_t'(env.random.next32()), length, g + 1);
    end
    for (int g = 0; g < GROUPS_USED; g++) env.stream(g, SEGMENTS);
    for (int g = 0; g < GROUPS_USED; g++) env.wait_done(g, 64'd2_500_000);
    for (int g = 0; g < GROUPS_USED; g++) model.final_check(g, 0);
    check(memory[0].peak_reads > 4, $sformatf("only %0d reads were open at once", memory[0].peak_reads));
    env.expect_clean(0);
    env.expect_clean(1);
    env.finish();
  end

endmodule
