// Group 3 with 16-byte segments and group 0 with empty ones, both streamed
// with reads answered after 2 to 100 cycles. Every DATA of a group must carry
// the PSN after the one before it.
localparam int unsigned DATA_ORDER_SEGMENTS = 3000;

int unsigned data_order_swaps;

// A DATA that overtakes a lower PSN of its group fails, and the lower one is
// then passed over when it follows.
task automatic data_order_monitor(input psn_t first[2], input int unsigned groups[2]);
  psn_t expected[2];
  int unsigned index;
  index = 0;
  expected = first;
  forever begin
    while (index < network.sent_log.size()) begin
      sal_tb_frame frame;
      frame = network.sent_log[index];
      index++;
      if (frame.src_node != 0 || frame.opcode() != OPC_DATA) continue;
      for (int i = 0; i < 2; i++) begin
        if (frame.group() != groups[i]) continue;
        checks++;
        if (psn_offset(expected[i], frame.psn()) >= 32'h80_0000) continue;
        if (frame.psn() != expected[i]) begin
          data_order_swaps++;
          fail($sformatf("group %0d DATA 0x%06x leaves at cycle %0d before 0x%06x", groups[i], frame.psn(),
                         frame.ready_cycle, expected[i]));
        end
        expected[i] = frame.psn() + 1'b1;
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_data_order();
  psn_t first[2];
  int unsigned groups[2];

  setup(1, 64'd600_000, 64'd909);
  start();
  network.log_on = 1'b1;
  memory[0].set_backpressure(100, 2, 100);
  reg_write(0, REG_PARK_LIMIT, 32'h2);

  groups[0] = 3;
  groups[1] = 0;
  data_order_swaps = 0;
  for (int i = 0; i < 2; i++) first[i] = psn_t'(random.next32());
  fork
    data_order_monitor(first, groups);
  join_none
  open_group(groups[0], first[0], 16, 1);
  open_group(groups[1], first[1], 0, 1);
  for (int i = 0; i < 2; i++) stream(groups[i], DATA_ORDER_SEGMENTS);

  for (int i = 0; i < 2; i++) begin
    wait_done(groups[i], 64'd400_000);
    model.final_check(groups[i], 0);
  end
  $display("data_order: %0d DATA out of PSN order", data_order_swaps);
  finish();
endtask
