// SM3 message expansion and compression core

module spw_crypto_sm3
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_crypto_pkg::*;
#(
    parameter type req_t = crypto_req_t,
    parameter type eg_t  = crypto_eg_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input req_t req_i,

    output logic valid_o,
    output eg_t  result_o
);

  localparam int unsigned Stages = CRYPTO_SM3_LATENCY;
  localparam int unsigned Words = 8;
  localparam logic [31:0] ConstantLow = 32'h79CC4519;
  localparam logic [31:0] ConstantHigh = 32'h7A879D8A;

  typedef logic [31:0] word_t;
  typedef word_t [Words-1:0] group_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  function automatic pair_t add3(input word_t a, input word_t b, input word_t c);
    pair_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic word_t permute0(input word_t value);
    return value ^ rol32(value, 9) ^ rol32(value, 17);
  endfunction

  function automatic word_t permute1(input word_t value);
    return value ^ rol32(value, 15) ^ rol32(value, 23);
  endfunction

  function automatic word_t boolean_ff(input logic low, input word_t x, input word_t y,
                                       input word_t z);
    return low ? (x ^ y ^ z) : ((x & y) | (x & z) | (y & z));
  endfunction

  function automatic word_t boolean_gg(input logic low, input word_t x, input word_t y,
                                       input word_t z);
    return low ? (x ^ y ^ z) : ((x & y) | (~x & z));
  endfunction

  // Swap every word between the big-endian register image and arithmetic order
  function automatic group_t swap_words(input group_t value);
    group_t result;
    for (int i = 0; i < Words; i++) begin
      result[i] = byte_swap32(value[i]);
    end
    return result;
  endfunction

  // Expand eight message words from the sixteen before them
  function automatic group_t expand(input group_t low_words, input group_t high_words);
    word_t [23:0] w;
    w[7:0]  = swap_words(low_words);
    w[15:8] = swap_words(high_words);
    for (int j = 16; j < 24; j++) begin
      w[j] = permute1(w[j-16] ^ w[j-9] ^ rol32(w[j-3], 15)) ^ rol32(w[j-13], 7) ^ w[j-6];
    end
    return swap_words(w[23:16]);
  endfunction

  // Rotate the round constants by their round numbers, ahead of the input
  // register, because they depend on the immediate alone
  logic  low_rounds;
  word_t first_constant;
  word_t second_constant;

  assign low_rounds = (req_i.uimm < 5'd8);
  assign first_constant = rol32(low_rounds ? ConstantLow : ConstantHigh, {req_i.uimm[3:0], 1'b0});
  assign second_constant = rol32(low_rounds ? ConstantLow : ConstantHigh, {req_i.uimm[3:0], 1'b1});

  // Register the operands
  logic [Stages-1:0] valid_q;
  logic [Stages-2:0] expand_q;
  logic low_q;
  word_t first_constant_q;
  group_t state_q;
  group_t message_q;
  group_t extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    expand_q[0] <= (req_i.op == XLN_SM3ME);
    low_q <= low_rounds;
    first_constant_q <= first_constant;
    state_q <= swap_words(req_i.vd);
    message_q <= req_i.vs2;
    extra_q <= req_i.vs1;
    expand_q[Stages-2:1] <= expand_q[Stages-3:0];
  end

  // Start the first round, or expand the message
  typedef struct packed {
    logic  low;
    word_t second_constant;
    word_t a;
    word_t b;
    word_t c;
    word_t e;
    word_t f;
    word_t g;
    word_t w1;
    word_t x1;
  } carry_t;

  word_t [3:0] message;
  word_t ss1;
  pair_t tt1_pair;
  pair_t tt2_pair;
  carry_t carried;
  word_t second_constant_q;

  always_ff @(posedge clk_i) begin
    second_constant_q <= second_constant;
  end

  always_comb begin
    word_t a;
    word_t b;
    word_t c;
    word_t d;
    word_t e;
    word_t f;
    word_t g;
    word_t h;
    pair_t ss1_pair;
    message[0] = byte_swap32(message_q[0]);
    message[1] = byte_swap32(message_q[1]);
    message[2] = byte_swap32(message_q[4]);
    message[3] = byte_swap32(message_q[5]);
    {h, g, f, e, d, c, b, a} = state_q;
    ss1_pair = add3(rol32(a, 12), e, first_constant_q);
    ss1 = rol32(ss1_pair.sum + ss1_pair.carry, 7);
    tt1_pair = add3(boolean_ff(low_q, a, b, c), d, message[0] ^ message[2]);
    tt2_pair = add3(boolean_gg(low_q, e, f, g), h, message[0]);
    carried = '{
        low: low_q,
        second_constant: second_constant_q,
        a: a,
        b: b,
        c: c,
        e: e,
        f: f,
        g: g,
        w1: message[1],
        x1: message[1] ^ message[3]
    };
  end

  word_t ss1_q;
  pair_t tt1_pair_q;
  pair_t tt2_pair_q;
  carry_t carried_q;
  group_t [Stages-2:1] expanded_q;

  always_ff @(posedge clk_i) begin
    ss1_q <= ss1;
    tt1_pair_q <= tt1_pair;
    tt2_pair_q <= tt2_pair;
    carried_q <= carried;
    expanded_q[1] <= expand(extra_q, message_q);
    expanded_q[Stages-2:2] <= expanded_q[Stages-3:1];
  end

  // Finish the first round
  word_t a1;
  word_t e1;

  always_comb begin
    pair_t tt1_sum;
    pair_t tt2_sum;
    tt1_sum = add3(tt1_pair_q.sum, tt1_pair_q.carry, ss1_q ^ rol32(carried_q.a, 12));
    tt2_sum = add3(tt2_pair_q.sum, tt2_pair_q.carry, ss1_q);
    a1 = tt1_sum.sum + tt1_sum.carry;
    e1 = permute0(tt2_sum.sum + tt2_sum.carry);
  end

  word_t  a1_q;
  word_t  e1_q;
  carry_t round_q;

  always_ff @(posedge clk_i) begin
    a1_q <= a1;
    e1_q <= e1;
    round_q <= carried_q;
  end

  // Start the second round
  word_t c1;
  word_t g1;
  word_t ss1_second;
  pair_t tt1_second;
  pair_t tt2_second;

  always_comb begin
    pair_t ss1_pair;
    c1 = rol32(round_q.b, 9);
    g1 = rol32(round_q.f, 19);
    ss1_pair = add3(rol32(a1_q, 12), e1_q, round_q.second_constant);
    ss1_second = rol32(ss1_pair.sum + ss1_pair.carry, 7);
    tt1_second = add3(boolean_ff(round_q.low, a1_q, round_q.a, c1), round_q.c, round_q.x1);
    tt2_second = add3(boolean_gg(round_q.low, e1_q, round_q.e, g1), round_q.g, round_q.w1);
  end

  word_t ss1_second_q;
  pair_t tt1_second_q;
  pair_t tt2_second_q;
  word_t a1_hold_q;
  word_t e1_hold_q;
  word_t c1_q;
  word_t g1_q;
  word_t a_q;
  word_t e_q;

  always_ff @(posedge clk_i) begin
    ss1_second_q <= ss1_second;
    tt1_second_q <= tt1_second;
    tt2_second_q <= tt2_second;
    a1_hold_q <= a1_q;
    e1_hold_q <= e1_q;
    c1_q <= c1;
    g1_q <= g1;
    a_q <= round_q.a;
    e_q <= round_q.e;
  end

  // Finish the second round and write the state back in register order
  group_t compressed;

  always_comb begin
    pair_t tt1_sum;
    pair_t tt2_sum;
    word_t a2;
    word_t e2;
    tt1_sum = add3(tt1_second_q.sum, tt1_second_q.carry, ss1_second_q ^ rol32(a1_hold_q, 12));
    tt2_sum = add3(tt2_second_q.sum, tt2_second_q.carry, ss1_second_q);
    a2 = tt1_sum.sum + tt1_sum.carry;
    e2 = permute0(tt2_sum.sum + tt2_sum.carry);
    compressed =
        swap_words({g1_q, rol32(e_q, 19), e1_hold_q, e2, c1_q, rol32(a_q, 9), a1_hold_q, a2});
  end

  group_t result_q;

  always_ff @(posedge clk_i) begin
    result_q <= expand_q[Stages-2] ? expanded_q[Stages-2] : compressed;
  end

  assign valid_o  = valid_q[Stages-1];
  assign result_o = result_q;

`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));
  sm3_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      req_i.op inside {XLN_SM3ME, XLN_SM3C});
  element_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> req_i.sew == EW32);
`endif

endmodule
