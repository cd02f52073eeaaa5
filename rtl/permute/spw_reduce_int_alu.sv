// Packed integer combine for reductions

module spw_reduce_int_alu
  import spw_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input xlane_op_e op_i,
    input ew_e ew_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,
    output logic valid_o,
    output logic [63:0] result_o
);

  logic valid_q;
  xlane_op_e op_q;
  ew_e ew_q;
  logic [63:0] a_q;
  logic [63:0] b_q;

  // Register the operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= valid_i;
      valid_o <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      op_q <= op_i;
      ew_q <= ew_i;
      a_q  <= a_i;
      b_q  <= b_i;
    end
  end

  // Combine one slot
  function automatic logic [63:0] combine(input xlane_op_e op, input logic [63:0] a,
                                          input logic [63:0] b, input int unsigned width);
    logic [63:0] sum;
    logic a_below;
    logic signed_compare;
    logic a_sign;
    logic b_sign;
    logic a_lower;
    sum = a + b;
    signed_compare = (op == XLN_RED_MIN) || (op == XLN_RED_MAX);
    a_sign = a[width-1];
    b_sign = b[width-1];
    a_lower = (a < b);
    a_below = (signed_compare && a_sign != b_sign) ? a_sign : a_lower;
    unique case (op)
      XLN_RED_AND: return a & b;
      XLN_RED_OR: return a | b;
      XLN_RED_XOR: return a ^ b;
      XLN_RED_MINU, XLN_RED_MIN: return a_below ? a : b;
      XLN_RED_MAXU, XLN_RED_MAX: return a_below ? b : a;
      default: return sum;
    endcase
  endfunction

  // Apply the operation to every slot of the width
  logic [63:0] result_d;

  always_comb begin
    logic [63:0] slot;
    result_d = '0;
    unique case (ew_q)
      EW8: begin
        for (int s = 0; s < 8; s++) begin
          slot = combine(op_q, 64'(a_q[s*8+:8]), 64'(b_q[s*8+:8]), 8);
          result_d[s*8+:8] = slot[7:0];
        end
      end
      EW16: begin
        for (int s = 0; s < 4; s++) begin
          slot = combine(op_q, 64'(a_q[s*16+:16]), 64'(b_q[s*16+:16]), 16);
          result_d[s*16+:16] = slot[15:0];
        end
      end
      EW32: begin
        for (int s = 0; s < 2; s++) begin
          slot = combine(op_q, 64'(a_q[s*32+:32]), 64'(b_q[s*32+:32]), 32);
          result_d[s*32+:32] = slot[31:0];
        end
      end
      default: begin
        slot = combine(op_q, a_q, b_q, 64);
        result_d = slot;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      result_o <= result_d;
    end
  end

endmodule
