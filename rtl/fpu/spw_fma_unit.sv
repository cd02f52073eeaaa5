// Packed fused multiply-add unit

module spw_fma_unit
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input spw_if_pkg::fma_op_e op_i,
    input spw_fp_pkg::fp_fmt_e fmt_i,
    input logic wide_dst_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,
    input logic [63:0] c_i,
    input spw_fp_pkg::rm_e rm_i,
    output logic valid_o,
    output logic [63:0] result_o,
    output spw_fp_pkg::fflags_t [3:0] flags_o
);

  localparam int unsigned Latency = 5;
  localparam int unsigned OperandW = 54;
  localparam int unsigned ArrayW = 112;
  localparam int unsigned F16Slots = 4;
  localparam int unsigned F32Slots = 2;
  localparam int unsigned F16Precision = F16_MAN_W + 1;
  localparam int unsigned F32Precision = F32_MAN_W + 1;
  localparam int unsigned F64Precision = F64_MAN_W + 1;
  localparam int unsigned F16Spacing = 14;
  localparam int unsigned F32Spacing = 28;

  // Operand roles
  fp_fmt_e array_fmt;
  logic madd_form;
  logic has_addend;
  logic negate_product;
  logic negate_addend;
  logic bf16_source;
  logic [63:0] multiplier_word;
  logic [63:0] multiplicand_word;
  logic [63:0] addend_word;

  // Run widening on the wide format, with the narrow sources converted exactly
  always_comb begin
    if (wide_dst_i) begin
      array_fmt = (fmt_i == FMT_F16) ? FMT_F32 : FMT_F64;
    end else begin
      array_fmt = fmt_i;
    end
  end

  // Multiply vd and add vs2 in the multiply-add forms. Widening has only the accumulate forms.
  assign madd_form = !wide_dst_i && (op_i inside {FMA_MADD, FMA_NMADD, FMA_MSUB, FMA_NMSUB});
  assign has_addend = (op_i != FMA_MUL);
  assign negate_product = op_i inside {FMA_NMACC, FMA_NMSAC, FMA_NMADD, FMA_NMSUB};
  assign negate_addend = op_i inside {FMA_NMACC, FMA_MSAC, FMA_NMADD, FMA_MSUB};
  assign bf16_source = (op_i == FMA_WMACC_BF16);

  assign multiplier_word = b_i;
  assign multiplicand_word = madd_form ? c_i : a_i;
  assign addend_word = madd_form ? a_i : c_i;

  // Stage valids and register enables
  logic [Latency-1:0] valid_q;
  fp_fmt_e [Latency-2:0] fmt_q;
  logic [Latency-1:0] stage_valid;
  fp_fmt_e [Latency-1:0] stage_fmt;
  logic [Latency-2:0] advance_f16;
  logic [Latency-2:0] advance_f32;
  logic [Latency-2:0] advance_f64;

  assign stage_valid = {valid_q[Latency-2:0], valid_i};
  assign stage_fmt   = {fmt_q, array_fmt};

  // Load the stage registers of the selected format only
  always_comb begin
    for (int unsigned stage = 0; stage < Latency - 1; stage++) begin
      advance_f16[stage] = stage_valid[stage] && (stage_fmt[stage] == FMT_F16);
      advance_f32[stage] = stage_valid[stage] && (stage_fmt[stage] == FMT_F32);
      advance_f64[stage] = stage_valid[stage] && (stage_fmt[stage] == FMT_F64);
    end
  end

  // Element paths
  logic [F64Precision-1:0] f64_multiplier_sig;
  logic [F64Precision-1:0] f64_multiplicand_sig;
  logic [F32Slots-1:0][F32Precision-1:0] f32_multiplier_sig;
  logic [F32Slots-1:0][F32Precision-1:0] f32_multiplicand_sig;
  logic [F16Slots-1:0][F16Precision-1:0] f16_multiplier_sig;
  logic [F16Slots-1:0][F16Precision-1:0] f16_multiplicand_sig;
  logic [2*F64Precision-1:0] product;
  logic [63:0] f64_result;
  fflags_t f64_flags;
  logic [F32Slots-1:0][31:0] f32_result;
  fflags_t [F32Slots-1:0] f32_flags;
  logic [F16Slots-1:0][15:0] f16_result;
  fflags_t [F16Slots-1:0] f16_flags;

  spw_fma_slot #(
      .Fmt(FMT_F64)
  ) u_slot_f64 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance_f64),
      .narrow_i(wide_dst_i),
      .rm_i(rm_i),
      .has_addend_i(has_addend),
      .negate_product_i(negate_product),
      .negate_addend_i(negate_addend),
      .multiplier_i(multiplier_word),
      .multiplicand_i(multiplicand_word),
      .addend_i(addend_word),
      .multiplier_significand_o(f64_multiplier_sig),
      .multiplicand_significand_o(f64_multiplicand_sig),
      .product_i(product[2*F64Precision-1:0]),
      .result_o(f64_result),
      .flags_o(f64_flags)
  );

  for (genvar slot = 0; slot < F32Slots; slot++) begin : gen_f32
    logic [31:0] multiplier_element;
    logic [31:0] multiplicand_element;

    // Take the narrow sources of slot k from element k of the low half. A BF16 element becomes
    // the upper half of its exact FP32 value here, so the slot decodes it as a native FP32.
    assign multiplier_element = bf16_source ? {multiplier_word[16*slot+:16], 16'h0} :
        wide_dst_i ? {16'h0, multiplier_word[16*slot+:16]} : multiplier_word[32*slot+:32];
    assign multiplicand_element = bf16_source ? {multiplicand_word[16*slot+:16], 16'h0} :
        wide_dst_i ? {16'h0, multiplicand_word[16*slot+:16]} : multiplicand_word[32*slot+:32];

    spw_fma_slot #(
        .Fmt(FMT_F32)
    ) u_slot (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .advance_i(advance_f32),
        .narrow_i(wide_dst_i && !bf16_source),
        .rm_i(rm_i),
        .has_addend_i(has_addend),
        .negate_product_i(negate_product),
        .negate_addend_i(negate_addend),
        .multiplier_i(multiplier_element),
        .multiplicand_i(multiplicand_element),
        .addend_i(addend_word[32*slot+:32]),
        .multiplier_significand_o(f32_multiplier_sig[slot]),
        .multiplicand_significand_o(f32_multiplicand_sig[slot]),
        .product_i(product[2*F32Spacing*slot+:2*F32Precision]),
        .result_o(f32_result[slot]),
        .flags_o(f32_flags[slot])
    );
  end

  for (genvar slot = 0; slot < F16Slots; slot++) begin : gen_f16
    spw_fma_slot #(
        .Fmt(FMT_F16)
    ) u_slot (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .advance_i(advance_f16),
        .narrow_i(1'b0),
        .rm_i(rm_i),
        .has_addend_i(has_addend),
        .negate_product_i(negate_product),
        .negate_addend_i(negate_addend),
        .multiplier_i(multiplier_word[16*slot+:16]),
        .multiplicand_i(multiplicand_word[16*slot+:16]),
        .addend_i(addend_word[16*slot+:16]),
        .multiplier_significand_o(f16_multiplier_sig[slot]),
        .multiplicand_significand_o(f16_multiplicand_sig[slot]),
        .product_i(product[2*F16Spacing*slot+:2*F16Precision]),
        .result_o(f16_result[slot]),
        .flags_o(f16_flags[slot])
    );
  end

  // Shared multiplier array
  logic [OperandW-1:0] multiplier;
  logic [OperandW-1:0] multiplicand;

  // Pack the significands of the active format with zero gaps between slots
  always_comb begin
    multiplier   = '0;
    multiplicand = '0;
    unique case (array_fmt)
      FMT_F16: begin
        for (int unsigned slot = 0; slot < F16Slots; slot++) begin
          multiplier[F16Spacing*slot+:F16Precision]   = f16_multiplier_sig[slot];
          multiplicand[F16Spacing*slot+:F16Precision] = f16_multiplicand_sig[slot];
        end
      end
      FMT_F32: begin
        for (int unsigned slot = 0; slot < F32Slots; slot++) begin
          multiplier[F32Spacing*slot+:F32Precision]   = f32_multiplier_sig[slot];
          multiplicand[F32Spacing*slot+:F32Precision] = f32_multiplicand_sig[slot];
        end
      end
      default: begin
        multiplier[F64Precision-1:0]   = f64_multiplier_sig;
        multiplicand[F64Precision-1:0] = f64_multiplicand_sig;
      end
    endcase
  end

  spw_fma_multiplier #(
      .OperandW(OperandW),
      .ArrayW  (ArrayW)
  ) u_multiplier (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (stage_valid[1:0]),
      .fmt_i         (array_fmt),
      .multiplicand_i(multiplicand),
      .multiplier_i  (multiplier),
      .product_o     (product)
  );

  // Control pipeline and result select
  logic [63:0] result_d;
  fflags_t [3:0] flags_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    fmt_q <= stage_fmt[Latency-2:0];
  end

  always_comb begin
    flags_d = '0;
    unique case (fmt_q[Latency-2])
      FMT_F16: begin
        result_d = f16_result;
        flags_d  = f16_flags;
      end
      FMT_F32: begin
        result_d = f32_result;
        flags_d[F32Slots-1:0] = f32_flags;
      end
      default: begin
        result_d   = f64_result;
        flags_d[0] = f64_flags;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    result_o <= result_d;
    flags_o  <= flags_d;
  end

  assign valid_o = valid_q[Latency-1];

`ifndef SYNTHESIS
  legal_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> fmt_i inside {FMT_F16, FMT_F32, FMT_F64});
  legal_widening :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && wide_dst_i |-> fmt_i != FMT_F64 &&
      op_i inside {FMA_MACC, FMA_NMACC, FMA_MSAC, FMA_NMSAC, FMA_MUL, FMA_WMACC_BF16});
  bf16_only_widening :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && bf16_source |-> wide_dst_i && fmt_i == FMT_F16);
  static_rounding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> rm_i inside {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM});
  known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));
  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Latency valid_o);
`endif

endmodule
