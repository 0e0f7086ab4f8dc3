// Top-level testbench: the environment, which runs the test named by +TEST.
module sal_tb_top #(
  parameter int unsigned RECEIVERS = sal_tb_pkg::NODES_MAX - 1
);

  sal_tb_env #(
    .RECEIVERS_BUILT(RECEIVERS)
  ) u_env ();

endmodule
