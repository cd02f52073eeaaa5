// SHA-2 datapath of one word width

module spw_crypto_sha2_path
  import spw_crypto_pkg::*;
#(
    parameter int unsigned WordW = 32
) (
    input logic clk_i,

    input sha2_kind_e kind_i,
    input logic [3:0][WordW-1:0] vd_i,
    input logic [3:0][WordW-1:0] vs2_i,
    input logic [3:0][WordW-1:0] vs1_i,

    output logic [3:0][WordW-1:0] result_o
);

  typedef logic [WordW-1:0] word_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  function automatic word_t rotr(input word_t value, input int unsigned amount);
    return (value >> amount) | (value << (WordW - amount));
  endfunction

  function automatic word_t big_sigma0(input word_t value);
    if (WordW == 32) begin
      return rotr(value, 2) ^ rotr(value, 13) ^ rotr(value, 22);
    end
    return rotr(value, 28) ^ rotr(value, 34) ^ rotr(value, 39);
  endfunction

  function automatic word_t big_sigma1(input word_t value);
    if (WordW == 32) begin
      return rotr(value, 6) ^ rotr(value, 11) ^ rotr(value, 25);
    end
    return rotr(value, 14) ^ rotr(value, 18) ^ rotr(value, 41);
  endfunction

  function automatic word_t small_sigma0(input word_t value);
    if (WordW == 32) begin
      return rotr(value, 7) ^ rotr(value, 18) ^ (value >> 3);
    end
    return rotr(value, 1) ^ rotr(value, 8) ^ (value >> 7);
  endfunction

  function automatic word_t small_sigma1(input word_t value);
    if (WordW == 32) begin
      return rotr(value, 17) ^ rotr(value, 19) ^ (value >> 10);
    end
    return rotr(value, 19) ^ rotr(value, 61) ^ (value >> 6);
  endfunction

  function automatic word_t choose(input word_t x, input word_t y, input word_t z);
    return (x & y) ^ (~x & z);
  endfunction

  function automatic word_t majority(input word_t x, input word_t y, input word_t z);
    return (x & y) ^ (x & z) ^ (y & z);
  endfunction

  // Carry-save adders, modulo the word width
  function automatic pair_t add3(input word_t a, input word_t b, input word_t c);
    pair_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic pair_t add4(input word_t a, input word_t b, input word_t c, input word_t d);
    pair_t first;
    first = add3(a, b, c);
    return add3(first.sum, first.carry, d);
  endfunction

  function automatic pair_t add5(input word_t a, input word_t b, input word_t c, input word_t d,
                                 input word_t e);
    pair_t first;
    pair_t second;
    first  = add3(a, b, c);
    second = add3(first.sum, first.carry, d);
    return add3(second.sum, second.carry, e);
  endfunction

  function automatic pair_t add6(input word_t a, input word_t b, input word_t c, input word_t d,
                                 input word_t e, input word_t f);
    pair_t first;
    pair_t second;
    pair_t third;
    first  = add3(a, b, c);
    second = add3(d, e, f);
    third  = add3(first.sum, first.carry, second.sum);
    return add3(third.sum, third.carry, second.carry);
  endfunction

  // Register the operands
  sha2_kind_e [3:0] kind_q;
  logic [3:0][WordW-1:0] vd_q;
  logic [3:0][WordW-1:0] vs2_q;
  logic [3:0][WordW-1:0] vs1_q;

  always_ff @(posedge clk_i) begin
    kind_q[0] <= kind_i;
    vd_q <= vd_i;
    vs2_q <= vs2_i;
    vs1_q <= vs1_i;
    kind_q[3:1] <= kind_q[2:0];
  end

  // Compress the first round or the first two schedule words. The message
  // schedule keeps W[11] + sig0(W[3]) + W[2] and W[12] + sig0(W[4]) + W[3]
  // in carry-save form for the second pair of words.
  pair_t [3:0] first;
  word_t [4:0] passed;

  always_comb begin
    word_t a;
    word_t b;
    word_t c;
    word_t d;
    word_t e;
    word_t f;
    word_t g;
    word_t h;
    word_t w0;
    word_t w1;
    word_t sigma1_e;
    word_t choose_efg;
    {a, b, e, f} = vs2_q;
    {c, d, g, h} = vd_q;
    w0 = (kind_q[0] == SHA2_LOW) ? vs1_q[0] : vs1_q[2];
    w1 = (kind_q[0] == SHA2_LOW) ? vs1_q[1] : vs1_q[3];
    sigma1_e = big_sigma1(e);
    choose_efg = choose(e, f, g);
    if (kind_q[0] == SHA2_MESSAGE) begin
      first[0] = add4(small_sigma1(vs1_q[2]), vs2_q[1], small_sigma0(vd_q[1]), vd_q[0]);
      first[1] = add4(small_sigma1(vs1_q[3]), vs2_q[2], small_sigma0(vd_q[2]), vd_q[1]);
      first[2] = add3(vs2_q[3], small_sigma0(vd_q[3]), vd_q[2]);
      first[3] = add3(vs1_q[0], small_sigma0(vs2_q[0]), vd_q[3]);
    end else begin
      first[0] = add5(d, h, sigma1_e, choose_efg, w0);
      first[1] = add6(h, sigma1_e, choose_efg, w0, big_sigma0(a), majority(a, b, c));
      first[2] = '{sum: g, carry: w1};
      first[3] = '0;
    end
    passed = {a, b, c, e, f};
  end

  pair_t [3:0] first_q;
  word_t [4:0] passed_q;

  always_ff @(posedge clk_i) begin
    first_q  <= first;
    passed_q <= passed;
  end

  // Resolve e and a of the first round, or W[16] and W[17]
  word_t [1:0] resolved_q;
  pair_t [3:2] held_q;
  word_t [4:0] passed_hold_q;

  always_ff @(posedge clk_i) begin
    resolved_q[0] <= first_q[0].sum + first_q[0].carry;
    resolved_q[1] <= first_q[1].sum + first_q[1].carry;
    held_q <= first_q[3:2];
    passed_hold_q <= passed_q;
  end

  // Compress the second round or the last two schedule words
  pair_t [1:0] second;

  always_comb begin
    word_t a;
    word_t b;
    word_t c;
    word_t e;
    word_t f;
    word_t g;
    word_t w1;
    word_t e1;
    word_t a1;
    word_t sigma1_e1;
    word_t choose_e1;
    {a, b, c, e, f} = passed_hold_q;
    g = held_q[2].sum;
    w1 = held_q[2].carry;
    e1 = resolved_q[0];
    a1 = resolved_q[1];
    sigma1_e1 = big_sigma1(e1);
    choose_e1 = choose(e1, e, f);
    if (kind_q[2] == SHA2_MESSAGE) begin
      second[0] = add3(small_sigma1(resolved_q[0]), held_q[2].sum, held_q[2].carry);
      second[1] = add3(small_sigma1(resolved_q[1]), held_q[3].sum, held_q[3].carry);
    end else begin
      second[0] = add5(c, g, w1, sigma1_e1, choose_e1);
      second[1] = add6(g, w1, sigma1_e1, choose_e1, big_sigma0(a1), majority(a1, a, b));
    end
  end

  pair_t [1:0] second_q;
  word_t [1:0] resolved_hold_q;

  always_ff @(posedge clk_i) begin
    second_q <= second;
    resolved_hold_q <= resolved_q;
  end

  // Resolve the last words and place them in element order
  word_t [1:0] last;
  logic [3:0][WordW-1:0] result_q;

  assign last[0] = second_q[0].sum + second_q[0].carry;
  assign last[1] = second_q[1].sum + second_q[1].carry;

  always_ff @(posedge clk_i) begin
    result_q[0] <= resolved_hold_q[0];
    result_q[3] <= last[1];
    if (kind_q[3] == SHA2_MESSAGE) begin
      result_q[1] <= resolved_hold_q[1];
      result_q[2] <= last[0];
    end else begin
      result_q[1] <= last[0];
      result_q[2] <= resolved_hold_q[1];
    end
  end

  assign result_o = result_q;

endmodule
