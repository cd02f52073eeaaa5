// GHASH multiply core

module spw_crypto_ghash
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
    // verilator lint_off UNUSEDSIGNAL
    // GHASH groups are 128 bits wide and take no immediate
    input req_t req_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic valid_o,
    output eg_t  result_o
);

  localparam int unsigned Stages = CRYPTO_GHASH_LATENCY;
  localparam int unsigned FieldW = 128;
  localparam int unsigned HalfW = FieldW / 2;
  localparam int unsigned InnerLevels = 2;
  localparam int unsigned HalfProductW = FieldW - 1;
  localparam int unsigned ProductW = 2 * FieldW - 1;
  localparam logic [7:0] Polynomial = 8'h87;

  typedef logic [FieldW-1:0] field_t;
  typedef logic [HalfProductW-1:0] half_product_t;
  typedef logic [ProductW-1:0] product_t;

  // Reverse the bits of every byte
  function automatic field_t reverse_bytes(input field_t value);
    field_t result;
    for (int i = 0; i < FieldW; i++) begin
      result[i] = value[(i&~7)+7-(i&7)];
    end
    return result;
  endfunction

  // Fold the product back modulo x^128 + x^7 + x^2 + x + 1
  function automatic field_t reduce(input product_t value);
    product_t folded;
    folded = value;
    for (int i = ProductW - 1; i >= FieldW; i--) begin
      folded[i-FieldW+:8] = folded[i-FieldW+:8] ^ (Polynomial & {8{folded[i]}});
    end
    return folded[FieldW-1:0];
  endfunction

  // Form the multiplier and the multiplicand in polynomial bit order
  field_t multiplier;
  field_t multiplicand;

  assign multiplier = reverse_bytes(
      (req_i.op == XLN_GHSH) ? req_i.vd[FieldW-1:0] ^ req_i.vs1[FieldW-1:0] : req_i.vd[FieldW-1:0]
  );
  assign multiplicand = reverse_bytes(req_i.vs2[FieldW-1:0]);

  logic [Stages-1:0] valid_q;
  field_t multiplier_q;
  field_t multiplicand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    multiplier_q   <= multiplier;
    multiplicand_q <= multiplicand;
  end

  // Multiply the halves and their sums (the first Karatsuba level)
  half_product_t low;
  half_product_t high;
  half_product_t middle_product;
  half_product_t low_q;
  half_product_t high_q;
  half_product_t middle_q;

  spw_crypto_clmul #(
      .Width(HalfW),
      .KaratsubaLevels(InnerLevels)
  ) u_low (
      .a_i      (multiplier_q[HalfW-1:0]),
      .b_i      (multiplicand_q[HalfW-1:0]),
      .product_o(low)
  );

  spw_crypto_clmul #(
      .Width(HalfW),
      .KaratsubaLevels(InnerLevels)
  ) u_high (
      .a_i      (multiplier_q[FieldW-1:HalfW]),
      .b_i      (multiplicand_q[FieldW-1:HalfW]),
      .product_o(high)
  );

  spw_crypto_clmul #(
      .Width(HalfW),
      .KaratsubaLevels(InnerLevels)
  ) u_middle (
      .a_i      (multiplier_q[HalfW-1:0] ^ multiplier_q[FieldW-1:HalfW]),
      .b_i      (multiplicand_q[HalfW-1:0] ^ multiplicand_q[FieldW-1:HalfW]),
      .product_o(middle_product)
  );

  always_ff @(posedge clk_i) begin
    low_q <= low;
    high_q <= high;
    middle_q <= middle_product;
  end

  // Combine, reduce and return to byte order
  half_product_t middle;
  product_t product;
  field_t result_q;

  assign middle  = middle_q ^ low_q ^ high_q;
  assign product = {high_q, 1'b0, low_q} ^ (product_t'(middle) << HalfW);

  always_ff @(posedge clk_i) begin
    result_q <= reverse_bytes(reduce(product));
  end

  assign valid_o  = valid_q[Stages-1];
  assign result_o = eg_t'(result_q);

`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));
  ghash_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      req_i.op inside {XLN_GHSH, XLN_GMUL});
  element_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> req_i.sew == EW32);
`endif

endmodule
