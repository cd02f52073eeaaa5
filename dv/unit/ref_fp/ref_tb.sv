// Reference model unit tests

module ref_tb;

  ref_fp_tb u_fp ();
  ref_directed_tb u_directed ();

  initial begin
    int passed;
    int failed;
    u_fp.run();
    u_directed.run();
    passed = u_fp.passed + u_directed.passed;
    failed = u_fp.failed + u_directed.failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ref_tb: FAILED");
    $finish;
  end

endmodule
