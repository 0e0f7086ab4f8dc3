// Test tops of the slot scheduler unit test.

module tb_sched_shares;
  tb_sched #(.TEST(0)) u_test ();
endmodule

module tb_sched_directed;
  tb_sched #(.TEST(1)) u_test ();
endmodule

module tb_sched_random;
  tb_sched #(.TEST(2)) u_test ();
endmodule
