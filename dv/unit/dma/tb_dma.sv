// Host DMA unit test, one build for both builds' tests chosen by +TEST.
module tb_dma;

  tb_sal_dma_source u_source ();
  tb_sal_dma_receiver u_receiver ();

  initial begin
    string test_name;
    test_name = "";
    void'($value$plusargs("TEST=%s", test_name));
    if (test_name != "source" && test_name != "receiver") begin
      $error("unknown test '%s', run with +TEST=source or +TEST=receiver", test_name);
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
