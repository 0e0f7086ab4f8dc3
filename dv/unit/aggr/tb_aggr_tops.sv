// Test tops of the aggregator unit test.

module tb_aggr_directed;
  tb_aggr #(.TEST(0)) u_test ();
endmodule

module tb_aggr_random;
  tb_aggr #(.TEST(1)) u_test ();
endmodule
