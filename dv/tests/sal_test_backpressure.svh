// Random backpressure on every AXI channel and on both MAC transmit ports.
localparam int unsigned BACKPRESSURE_GROUPS = 4;
localparam int unsigned BACKPRESSURE_SEGMENTS = 60;

task automatic test_backpressure();
  setup(1, 64'd3_000_000, 64'd202);
  start();

  // Host latency runs past 2 us, and every ready and valid of the memory drops at random.
  memory[0].set_backpressure(60, 0, 400);
  memory[1].set_backpressure(55, 0, 300);
  memory[0].interleave_percent = 60;
  mac_ready_percent[0] = 50;
  mac_ready_percent[1] = 40;

  for (int g = 0; g < BACKPRESSURE_GROUPS; g++) begin
    int unsigned length;
    length = g == 0 ? SEG_BYTES_MAX : random.range(1, SEG_BYTES_MAX);
    open_group(g, psn_t'(random.next32()), length, g + 1);
  end
  for (int g = 0; g < BACKPRESSURE_GROUPS; g++) stream(g, BACKPRESSURE_SEGMENTS);
  for (int g = 0; g < BACKPRESSURE_GROUPS; g++) wait_done(g, 64'd2_500_000);
  for (int g = 0; g < BACKPRESSURE_GROUPS; g++) model.final_check(g, 0);
  check(memory[0].peak_reads > 4, $sformatf("only %0d reads were open at once", memory[0].peak_reads));
  expect_clean(0);
  expect_clean(1);
  finish();
endtask
