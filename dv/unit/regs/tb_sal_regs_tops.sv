// Test tops of the register block unit test.

module tb_sal_regs_source;
  tb_sal_regs #(
      .BUILD(sal_pkg::BUILD_SOURCE),
      .SEED (1)
  ) u_test ();
endmodule

module tb_sal_regs_receiver;
  tb_sal_regs #(
      .BUILD(sal_pkg::BUILD_RECEIVER),
      .SEED (2)
  ) u_test ();
endmodule
