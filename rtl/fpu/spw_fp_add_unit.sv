// FP add, compare and sign unit

module spw_fp_add_unit (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input spw_if_pkg::fpu_op_e op_i,
    input spw_fp_pkg::fp_fmt_e fmt_i,
    input logic wide_dst_i,
    input logic wide_vs2_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,
    input spw_fp_pkg::rm_e rm_i,
    output logic valid_o,
    output logic [63:0] result_o,
    output spw_fp_pkg::fflags_t [3:0] flags_o,
    output logic [3:0] cmp_o
);

  import spw_if_pkg::*;
  import spw_fp_pkg::*;

  localparam int unsigned F16W = 1 + F16_EXP_W + F16_MAN_W;
  localparam int unsigned F32W = 1 + F32_EXP_W + F32_MAN_W;
  localparam int unsigned F64W = 1 + F64_EXP_W + F64_MAN_W;

  logic is_add;
  logic use_f64_adder;
  logic use_f32_adder;
  logic use_f16_adder;
  logic widen_a;

  // Decode the operation and the adder width
  assign is_add = valid_i && (op_i inside {FPU_ADD, FPU_SUB, FPU_RSUB});
  assign use_f64_adder = (fmt_i == FMT_F64 && !wide_dst_i) || (fmt_i == FMT_F32 && wide_dst_i);
  assign use_f32_adder = (fmt_i == FMT_F32 && !wide_dst_i) || (fmt_i == FMT_F16 && wide_dst_i);
  assign use_f16_adder = (fmt_i == FMT_F16 && !wide_dst_i);
  assign widen_a = wide_dst_i && !wide_vs2_i;

  logic [F64W-1:0] a_to_f64;
  logic [F64W-1:0] b_to_f64;
  logic [1:0][F32W-1:0] a_to_f32;
  logic [1:0][F32W-1:0] b_to_f32;

  // Widen narrow sources exactly
  spw_fp_add_widen #(
      .SrcExpW(F32_EXP_W),
      .SrcManW(F32_MAN_W),
      .DstExpW(F64_EXP_W),
      .DstManW(F64_MAN_W)
  ) u_widen_a_f64 (
      .narrow_i(a_i[F32W-1:0]),
      .wide_o  (a_to_f64)
  );

  spw_fp_add_widen #(
      .SrcExpW(F32_EXP_W),
      .SrcManW(F32_MAN_W),
      .DstExpW(F64_EXP_W),
      .DstManW(F64_MAN_W)
  ) u_widen_b_f64 (
      .narrow_i(b_i[F32W-1:0]),
      .wide_o  (b_to_f64)
  );

  for (genvar slot = 0; slot < 2; slot++) begin : g_widen_f32
    spw_fp_add_widen #(
        .SrcExpW(F16_EXP_W),
        .SrcManW(F16_MAN_W),
        .DstExpW(F32_EXP_W),
        .DstManW(F32_MAN_W)
    ) u_widen_a (
        .narrow_i(a_i[slot*F16W+:F16W]),
        .wide_o  (a_to_f32[slot])
    );

    spw_fp_add_widen #(
        .SrcExpW(F16_EXP_W),
        .SrcManW(F16_MAN_W),
        .DstExpW(F32_EXP_W),
        .DstManW(F32_MAN_W)
    ) u_widen_b (
        .narrow_i(b_i[slot*F16W+:F16W]),
        .wide_o  (b_to_f32[slot])
    );
  end

  logic [F64W-1:0] sum_f64;
  fflags_t flags_f64;
  logic [1:0][F32W-1:0] sum_f32;
  fflags_t [1:0] flags_f32;
  logic [1:0][F16W-1:0] sum_f16;
  fflags_t [1:0] flags_f16;

  // One f64 adder, also used by the f32 widening forms
  spw_fp_add_core #(
      .ExpW(F64_EXP_W),
      .ManW(F64_MAN_W)
  ) u_add_f64 (
      .clk_i     (clk_i),
      .enable_i  (is_add && use_f64_adder),
      .narrow_i  (1'b0),
      .a_i       (widen_a ? a_to_f64 : a_i),
      .b_i       (wide_dst_i ? b_to_f64 : b_i),
      .negate_a_i(op_i == FPU_RSUB),
      .negate_b_i(op_i == FPU_SUB),
      .rm_i      (rm_i),
      .result_o  (sum_f64),
      .flags_o   (flags_f64)
  );

  // Two f32 adders, which also take the f16 widening forms and f16 slots 0 and 2
  for (genvar slot = 0; slot < 2; slot++) begin : g_add_f32
    spw_fp_add_core #(
        .ExpW(F32_EXP_W),
        .ManW(F32_MAN_W),
        .NarrowExpW(F16_EXP_W),
        .NarrowManW(F16_MAN_W)
    ) u_add (
        .clk_i     (clk_i),
        .enable_i  (is_add && (use_f32_adder || use_f16_adder)),
        .narrow_i  (use_f16_adder),
        .a_i       (widen_a ? a_to_f32[slot] : a_i[slot*F32W+:F32W]),
        .b_i       (wide_dst_i ? b_to_f32[slot] : b_i[slot*F32W+:F32W]),
        .negate_a_i(op_i == FPU_RSUB),
        .negate_b_i(op_i == FPU_SUB),
        .rm_i      (rm_i),
        .result_o  (sum_f32[slot]),
        .flags_o   (flags_f32[slot])
    );
  end

  // Two f16 adders for slots 1 and 3
  for (genvar slot = 0; slot < 2; slot++) begin : g_add_f16
    spw_fp_add_core #(
        .ExpW(F16_EXP_W),
        .ManW(F16_MAN_W)
    ) u_add (
        .clk_i     (clk_i),
        .enable_i  (is_add && use_f16_adder),
        .narrow_i  (1'b0),
        .a_i       (a_i[(2*slot+1)*F16W+:F16W]),
        .b_i       (b_i[(2*slot+1)*F16W+:F16W]),
        .negate_a_i(op_i == FPU_RSUB),
        .negate_b_i(op_i == FPU_SUB),
        .rm_i      (rm_i),
        .result_o  (sum_f16[slot]),
        .flags_o   (flags_f16[slot])
    );
  end

  logic valid_q;
  fpu_op_e op_q;
  fp_fmt_e fmt_q;
  logic wide_dst_q;
  logic [63:0] a_q;
  logic [63:0] b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      op_q <= op_i;
      fmt_q <= fmt_i;
      wide_dst_q <= wide_dst_i;
      a_q <= a_i;
      b_q <= b_i;
    end
  end

  // Stage 2

  logic [F64W-1:0] misc_f64;
  fflags_t misc_flags_f64;
  logic misc_cmp_f64;
  logic [1:0][F32W-1:0] misc_f32;
  fflags_t [1:0] misc_flags_f32;
  logic [1:0] misc_cmp_f32;
  logic [3:0][F16W-1:0] misc_f16;
  fflags_t [3:0] misc_flags_f16;
  logic [3:0] misc_cmp_f16;

  // Compare, min/max, classify and sign injection per slot
  spw_fp_add_misc #(
      .ExpW(F64_EXP_W),
      .ManW(F64_MAN_W)
  ) u_misc_f64 (
      .op_i    (op_q),
      .a_i     (a_q),
      .b_i     (b_q),
      .result_o(misc_f64),
      .flags_o (misc_flags_f64),
      .cmp_o   (misc_cmp_f64)
  );

  for (genvar slot = 0; slot < 2; slot++) begin : g_misc_f32
    spw_fp_add_misc #(
        .ExpW(F32_EXP_W),
        .ManW(F32_MAN_W)
    ) u_misc (
        .op_i    (op_q),
        .a_i     (a_q[slot*F32W+:F32W]),
        .b_i     (b_q[slot*F32W+:F32W]),
        .result_o(misc_f32[slot]),
        .flags_o (misc_flags_f32[slot]),
        .cmp_o   (misc_cmp_f32[slot])
    );
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_misc_f16
    spw_fp_add_misc #(
        .ExpW(F16_EXP_W),
        .ManW(F16_MAN_W)
    ) u_misc (
        .op_i    (op_q),
        .a_i     (a_q[slot*F16W+:F16W]),
        .b_i     (b_q[slot*F16W+:F16W]),
        .result_o(misc_f16[slot]),
        .flags_o (misc_flags_f16[slot]),
        .cmp_o   (misc_cmp_f16[slot])
    );
  end

  logic [63:0] result_d;
  fflags_t [3:0] flags_d;
  logic [3:0] cmp_d;

  // Select the result by operation and format
  always_comb begin
    result_d = '0;
    flags_d = '0;
    cmp_d = '0;
    if (op_q inside {FPU_ADD, FPU_SUB, FPU_RSUB}) begin
      if ((fmt_q == FMT_F64 && !wide_dst_q) || (fmt_q == FMT_F32 && wide_dst_q)) begin
        result_d   = sum_f64;
        flags_d[0] = flags_f64;
      end else if ((fmt_q == FMT_F32 && !wide_dst_q) || (fmt_q == FMT_F16 && wide_dst_q)) begin
        result_d = sum_f32;
        flags_d[1:0] = flags_f32;
      end else if (fmt_q == FMT_F16) begin
        result_d = {sum_f16[1], sum_f32[1][F16W-1:0], sum_f16[0], sum_f32[0][F16W-1:0]};
        flags_d  = {flags_f16[1], flags_f32[1], flags_f16[0], flags_f32[0]};
      end
    end else if (op_q <= FPU_MV) begin
      unique case (fmt_q)
        FMT_F64: begin
          result_d   = misc_f64;
          flags_d[0] = misc_flags_f64;
          cmp_d[0]   = misc_cmp_f64;
        end
        FMT_F32: begin
          result_d = misc_f32;
          flags_d[1:0] = misc_flags_f32;
          cmp_d[1:0] = misc_cmp_f32;
        end
        FMT_F16: begin
          result_d = misc_f16;
          flags_d = misc_flags_f16;
          cmp_d = misc_cmp_f16;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      result_o <= result_d;
      flags_o <= flags_d;
      cmp_o <= cmp_d;
    end
  end

`ifndef SYNTHESIS
  // Arithmetic is rounded in a static mode
  static_rounding_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_add |-> rm_i inside {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM});

  // Operations of this unit name a lane word format, while conversions may arrive at 8 bits
  known_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && op_i <= FPU_MV |-> fmt_i inside {FMT_F16, FMT_F32, FMT_F64});

  // Widening additions need a source narrower than f64
  widening_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_add && wide_dst_i |-> fmt_i != FMT_F64);

  // Exactly two cycles from input to output
  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> ##1 valid_o);
`endif

endmodule
