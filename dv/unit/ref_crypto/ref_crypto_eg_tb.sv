// Crypto element-group worked examples

module ref_crypto_eg_tb;

  import spw_if_pkg::*;
  import spw_ref_crypto_pkg::*;

  int passed;
  int failed;

  // Put the first byte of a block written as hex into bits 7:0
  function automatic logic [127:0] block(input logic [127:0] text);
    logic [127:0] result;
    for (int index = 0; index < 16; index++) result[8*index+:8] = text[127-8*index-:8];
    return result;
  endfunction

  function automatic void check(input string name, input crypto_eg_t actual,
                                input crypto_eg_t expected);
    if (actual === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %h, expected %h", name, actual, expected);
    end
  endfunction

  task automatic run();
    crypto_eg_t key[11];
    crypto_eg_t state;
    crypto_eg_t one;
    crypto_eg_t value;
    passed = 0;
    failed = 0;
    $display("ref_crypto: element-group worked examples");

    // Expand the AES-128 key of FIPS 197 appendix A.1
    key[0] = crypto_eg_t'(block(128'h2b7e1516_28aed2a6_abf71588_09cf4f3c));
    for (int round = 1; round <= 10; round++) begin
      key[round] = crypto_eg(XLN_AESKF1, 32, '0, key[round-1], '0, 5'(round));
    end
    check("vaeskf1 round 1", key[1], crypto_eg_t'(block(128'ha0fafe17_88542cb1_23a33939_2a6c7605)));
    check("vaeskf1 round 10", key[10],
          crypto_eg_t'(block(128'hd014f9a8_c9ee2589_e13f0cc8_b6630ca6)));

    // Map out-of-range vaeskf1 rounds by inverting bit 3
    check("vaeskf1 uimm 0", crypto_eg(XLN_AESKF1, 32, '0, key[7], '0, 5'd0),
          crypto_eg(XLN_AESKF1, 32, '0, key[7], '0, 5'd8));
    check("vaeskf1 uimm 11", crypto_eg(XLN_AESKF1, 32, '0, key[2], '0, 5'd11),
          key[3]);
    check("vaeskf1 uimm 31", crypto_eg(XLN_AESKF1, 32, '0, key[6], '0, 5'd31),
          key[7]);

    // Encrypt the block of FIPS 197 appendix B
    state = crypto_eg_t'(block(128'h3243f6a8_885a308d_313198a2_e0370734));
    state = crypto_eg(XLN_AESZ_VS, 32, state, key[0], '0, '0);
    for (int round = 1; round < 10; round++) begin
      state = crypto_eg(XLN_AESEM_VS, 32, state, key[round], '0, '0);
    end
    state = crypto_eg(XLN_AESEF_VV, 32, state, key[10], '0, '0);
    check("AES-128 encryption", state, crypto_eg_t'(block(128'h3925841d_02dc09fb_dc118597_196a0b32)));

    // Decrypt it again with the same round keys
    state = crypto_eg(XLN_AESZ_VS, 32, state, key[10], '0, '0);
    for (int round = 9; round >= 1; round--) begin
      state = crypto_eg(XLN_AESDM_VV, 32, state, key[round], '0, '0);
    end
    state = crypto_eg(XLN_AESDF_VS, 32, state, key[0], '0, '0);
    check("AES-128 decryption", state, crypto_eg_t'(block(128'h3243f6a8_885a308d_313198a2_e0370734)));

    // Expand the AES-256 key of FIPS 197 appendix A.3 by one step
    key[0] = crypto_eg_t'(block(128'h603deb10_15ca71be_2b73aef0_857d7781));
    key[1] = crypto_eg_t'(block(128'h1f352c07_3b6108d7_2d9810a3_0914dff4));
    key[2] = crypto_eg(XLN_AESKF2, 32, key[0], key[1], '0, 5'd2);
    check("vaeskf2 round 2", key[2], crypto_eg_t'(block(128'h9ba35411_8e6925af_a51a8b5f_2067fcde)));
    key[3] = crypto_eg(XLN_AESKF2, 32, key[1], key[2], '0, 5'd3);
    check("vaeskf2 round 3", key[3], crypto_eg_t'(block(128'ha8b09c1a_93d194cd_be49846e_b75d5b9a)));
    check("vaeskf2 uimm 17", crypto_eg(XLN_AESKF2, 32, key[1], key[2], '0, 5'd17),
          crypto_eg(XLN_AESKF2, 32, key[1], key[2], '0, 5'd9));

    // Multiply by the GHASH unit element, whose first byte is 80
    one = crypto_eg_t'(block(128'h80000000_00000000_00000000_00000000));
    value = crypto_eg_t'(block(128'h66e94bd4_ef8a2c3b_884cfa59_ca342b2e));
    check("vgmul by one", crypto_eg(XLN_GMUL, 32, value, one, '0, '0), value);
    check("vghsh by one", crypto_eg(XLN_GHSH, 32, value, one, one, '0), value ^ one);

    $display("ref_crypto: element-group examples %0d passed, %0d failed", passed, failed);
  endtask

endmodule
