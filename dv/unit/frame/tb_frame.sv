// Frame engine unit test top, one bench chosen by +TEST=<name>.
module tb_frame;
  import sal_pkg::*;

  bit    run_tx_source = 1'b0;
  bit    run_tx_receiver = 1'b0;
  bit    run_rx_receiver = 1'b0;
  bit    run_rx_source = 1'b0;
  bit    run_loop = 1'b0;
  string test;

  initial begin
    if (!$value$plusargs("TEST=%s", test)) begin
      $fatal(1, "no test chosen, give +TEST=<name>");
    end
    case (test)
      "tx_source":   run_tx_source = 1'b1;
      "tx_receiver": run_tx_receiver = 1'b1;
      "rx_receiver": run_rx_receiver = 1'b1;
      "rx_source":   run_rx_source = 1'b1;
      "loop":        run_loop = 1'b1;
      default:       $fatal(1, "unknown test %s", test);
    endcase
  end

  // Source build: segments, control frames and the pacer
  tb_frame_tx #(
      .BUILD(BUILD_SOURCE)
  ) u_tx_source (
      .run(run_tx_source)
  );

  // Receiver build: unpaced control frames only
  tb_frame_tx #(
      .BUILD(BUILD_RECEIVER)
  ) u_tx_receiver (
      .run(run_tx_receiver)
  );

  // Receiver build: segments into the buffer, all six opcodes
  tb_frame_rx #(
      .BUILD(BUILD_RECEIVER)
  ) u_rx_receiver (
      .run(run_rx_receiver)
  );

  // Source build: only ACK and NACK are taken
  tb_frame_rx #(
      .BUILD(BUILD_SOURCE)
  ) u_rx_source (
      .run(run_rx_source)
  );

  tb_frame_loop u_loop (.run(run_loop));

endmodule
