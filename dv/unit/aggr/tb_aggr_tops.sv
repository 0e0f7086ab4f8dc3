// Top of the aggregator unit test, run as +TEST=directed or +TEST=random.
module tb_aggr;
  tb_aggr_bench u_test ();
endmodule
