// Register block unit test top, one build chosen by +TEST=<name>.
module tb_sal_regs_top;
  import sal_pkg::*;

  bit    run_source = 1'b0;
  bit    run_receiver = 1'b0;
  string test;

  initial begin
    if (!$value$plusargs("TEST=%s", test)) begin
      $fatal(1, "no test chosen, give +TEST=<name>");
    end
    case (test)
      "source":   run_source = 1'b1;
      "receiver": run_receiver = 1'b1;
      default:    $fatal(1, "unknown test %s", test);
    endcase
  end

  tb_sal_regs #(
      .BUILD(BUILD_SOURCE),
      .SEED (1)
  ) u_source (
      .run(run_source)
  );

  tb_sal_regs #(
      .BUILD(BUILD_RECEIVER),
      .SEED (2)
  ) u_receiver (
      .run(run_receiver)
  );

endmodule
