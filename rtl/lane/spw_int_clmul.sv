// Carry-less multiplier

module spw_int_clmul
  import spw_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input int_op_e op_i,
    input lane_word_t a_i,
    input lane_word_t b_i,

    output logic valid_o,
    output lane_word_t result_o
);

  function automatic lane_word_t reverse_bits(input lane_word_t source);
    lane_word_t result;
    for (int unsigned p = 0; p < LANE_WORD_W; p++) begin
      result[p] = source[LANE_WORD_W-1-p];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1, operand order
  // ---------------------------------------------------------------------------

  logic high;

  // The high half of a x b is the low half of reverse(a) x reverse(b), reversed and moved down
  // by one bit, so one 64-bit triangle of partial products serves both operations
  assign high = op_i == INT_CLMULH;

  logic s1_valid_q;
  logic s1_high_q;
  lane_word_t s1_x_q;
  lane_word_t s1_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_high_q <= high;
      s1_x_q <= high ? reverse_bits(a_i) : a_i;
      s1_y_q <= high ? reverse_bits(b_i) : b_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, low half of the product
  // ---------------------------------------------------------------------------

  lane_word_t low_product;

  // XOR the partial products of each bit, a tree six gates deep
  always_comb begin
    for (int unsigned i = 0; i < LANE_WORD_W; i++) begin
      logic [LANE_WORD_W-1:0] terms;
      terms = '0;
      for (int unsigned j = 0; j <= i; j++) begin
        terms[j] = s1_x_q[j] & s1_y_q[i-j];
      end
      low_product[i] = ^terms;
    end
  end

  logic s2_valid_q;
  logic s2_high_q;
  lane_word_t s2_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_high_q <= s1_high_q;
      s2_product_q <= low_product;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, bit order of the high half
  // ---------------------------------------------------------------------------

  lane_word_t result;

  // Take bit 62 - k of the reversed product as bit k, bit 63 of the high half is always zero
  always_comb begin
    result = s2_product_q;
    if (s2_high_q) begin
      result = reverse_bits(s2_product_q) >> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      result_o <= result;
    end
  end

`ifndef SYNTHESIS
  carry_less_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> (op_i == INT_CLMUL) || (op_i == INT_CLMULH));
`endif

endmodule
