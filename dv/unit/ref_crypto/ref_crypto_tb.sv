// Crypto reference model tests

module ref_crypto_tb;

  ref_crypto_eg_tb u_eg ();
  ref_crypto_insn_tb u_insn ();
  ref_crypto_kat_tb u_kat ();

  initial begin
    string kat_dir;
    int passed;
    int failed;
    if (!$value$plusargs("kat_dir=%s", kat_dir)) begin
      $display("ref_crypto_tb: +kat_dir is not given, so the known-answer programs cannot run");
      $fatal(1, "ref_crypto_tb: FAILED");
    end
    u_eg.run();
    u_insn.run();
    u_kat.run(kat_dir);
    passed = u_eg.passed + u_insn.passed + u_kat.passed;
    failed = u_eg.failed + u_insn.failed + u_kat.failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ref_crypto_tb: FAILED");
    $finish;
  end

endmodule
