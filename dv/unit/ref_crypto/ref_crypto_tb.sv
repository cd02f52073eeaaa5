// Crypto reference model tests

module ref_crypto_tb;

  ref_crypto_eg_tb u_eg ();

  initial begin
    int passed;
    int failed;
    u_eg.run();
    passed = u_eg.passed;
    failed = u_eg.failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ref_crypto_tb: FAILED");
    $finish;
  end

endmodule
