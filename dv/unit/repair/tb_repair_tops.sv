// Test tops of the repair engine unit test.

module tb_repair_directed;
  tb_repair #(.TEST(0)) u_test ();
endmodule

module tb_repair_random;
  tb_repair #(.TEST(1)) u_test ();
endmodule
