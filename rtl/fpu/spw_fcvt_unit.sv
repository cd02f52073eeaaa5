// FP conversion and estimate unit

module spw_fcvt_unit
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input fpu_op_e op_i,
    input ew_e sew_i,
    input logic wide_dst_i,
    input logic narrow_i,
    input lane_word_t a_i,
    input lane_word_t a_hi_i,
    input rm_e rm_i,
    output logic valid_o,
    output lane_word_t result_o,
    output fflags_t [7:0] flags_o
);

  localparam int unsigned WordW = LANE_WORD_W;
  localparam int unsigned SetCount = 4;

  // Decode the operation

  logic dst_int;
  logic dst_signed;
  logic src_int;
  logic src_signed;
  logic rod;
  logic estimate;
  logic rsqrt;
  logic bf16;
  rm_e  rm;
  ew_e  dst_ew;

  assign dst_int = op_i inside {FPU_CVT_XU_F, FPU_CVT_X_F, FPU_CVT_RTZ_XU_F, FPU_CVT_RTZ_X_F};
  assign dst_signed = op_i inside {FPU_CVT_X_F, FPU_CVT_RTZ_X_F};
  assign src_int = op_i inside {FPU_CVT_F_XU, FPU_CVT_F_X};
  assign src_signed = (op_i == FPU_CVT_F_X);
  assign rod = (op_i == FPU_CVT_ROD_F_F);
  assign estimate = op_i inside {FPU_REC7, FPU_RSQRT7};
  assign rsqrt = (op_i == FPU_RSQRT7);
  assign bf16 = (op_i == FPU_CVT_BF16);
  assign dst_ew = wide_dst_i ? ew_e'(sew_i + 2'd1) : sew_i;

  // Force truncation for the rtz and round-to-odd forms
  assign rm = (op_i inside {FPU_CVT_RTZ_XU_F, FPU_CVT_RTZ_X_F} || rod) ? RM_RTZ : rm_i;

  logic [2*WordW-1:0] pair;

  assign pair = {a_hi_i, a_i};

  // Track the micro-op through the stages

  logic valid_q1;
  logic valid_q2;
  ew_e  dst_ew_q1;
  ew_e  dst_ew_q2;
  logic estimate_q1;
  logic estimate_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_o  <= 1'b0;
    end else begin
      valid_q1 <= valid_i;
      valid_q2 <= valid_q1;
      valid_o  <= valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      dst_ew_q1   <= dst_ew;
      estimate_q1 <= estimate;
    end
    if (valid_q1) begin
      dst_ew_q2   <= dst_ew_q1;
      estimate_q2 <= estimate_q1;
    end
  end

  // Conversion slots, one set per destination width

  logic [SetCount-1:0][WordW-1:0] cvt_result;
  fflags_t [SetCount-1:0][7:0] cvt_flags;

  for (genvar set = 0; set < SetCount; set++) begin : g_cvt
    localparam ew_e SetEw = ew_e'(3 - set);
    localparam int unsigned DstW = 64 >> set;
    localparam int unsigned SrcW = (2 * DstW > 64) ? 64 : 2 * DstW;
    localparam int unsigned Slots = WordW / DstW;

    logic load;
    logic advance;

    // Clock only the set that the destination width selects
    assign load = valid_i && !estimate && (dst_ew == SetEw);
    assign advance = valid_q1 && !estimate_q1 && (dst_ew_q1 == SetEw);

    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      logic [SrcW-1:0] source;

      // Pick the source element of this slot
      always_comb begin
        source = '0;
        if (narrow_i) begin
          if (2 * DstW <= 64) source = SrcW'(pair[slot*2*DstW+:2*DstW]);
        end else if (wide_dst_i) begin
          if (DstW >= 16) source = SrcW'(a_i[slot*(DstW/2)+:DstW/2]);

          // Widen a BF16 source exactly by appending zeros
          if (DstW == 32 && bf16) source = SrcW'({a_i[slot*(DstW/2)+:DstW/2], 16'h0});
        end else begin
          source = SrcW'(a_i[slot*DstW+:DstW]);
        end
      end

      spw_fcvt_slot #(
          .DstW(DstW)
      ) u_slot (
          .clk_i       (clk_i),
          .load_i      (load),
          .advance_i   (advance),
          .source_i    (source),
          .src_int_i   (src_int),
          .src_signed_i(src_signed),
          .src_half_i  (wide_dst_i),
          .src_double_i(narrow_i),
          .dst_int_i   (dst_int),
          .dst_signed_i(dst_signed),
          .rm_i        (rm),
          .rod_i       (rod),
          .bf16_i      (bf16),
          .result_o    (cvt_result[set][slot*DstW+:DstW]),
          .flags_o     (cvt_flags[set][slot])
      );
    end

    for (genvar slot = Slots; slot < 8; slot++) begin : g_unused
      assign cvt_flags[set][slot] = '0;
    end
  end

  // Estimate slots, one set per FP format

  logic [SetCount-2:0][WordW-1:0] est_result;
  fflags_t [SetCount-2:0][3:0] est_flags;

  for (genvar set = 0; set < SetCount - 1; set++) begin : g_est
    localparam ew_e SetEw = ew_e'(3 - set);
    localparam int unsigned Width = 64 >> set;
    localparam int unsigned ExpW = (Width == 64) ? F64_EXP_W : (Width == 32) ? F32_EXP_W : F16_EXP_W;
    localparam int unsigned Slots = WordW / Width;

    logic load;
    logic advance;

    assign load = valid_i && estimate && (sew_i == SetEw);
    assign advance = valid_q1 && estimate_q1 && (dst_ew_q1 == SetEw);

    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      spw_fcvt_estimate #(
          .ExpW(ExpW),
          .ManW(Width - 1 - ExpW)
      ) u_estimate (
          .clk_i    (clk_i),
          .load_i   (load),
          .advance_i(advance),
          .operand_i(a_i[slot*Width+:Width]),
          .rsqrt_i  (rsqrt),
          .rm_i     (rm_i),
          .result_o (est_result[set][slot*Width+:Width]),
          .flags_o  (est_flags[set][slot])
      );
    end

    for (genvar slot = Slots; slot < 4; slot++) begin : g_unused
      assign est_flags[set][slot] = '0;
    end
  end

  // Select the result of the active set

  lane_word_t result_d;
  fflags_t [7:0] flags_d;

  always_comb begin
    logic [1:0] set;
    set = 2'd3 - 2'(dst_ew_q2);
    if (estimate_q2 && set != 2'd3) begin
      result_d = est_result[set];
      flags_d = '0;
      flags_d[3:0] = est_flags[set];
    end else begin
      result_d = cvt_result[set];
      flags_d  = cvt_flags[set];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q2) begin
      result_o <= result_d;
      flags_o  <= flags_d;
    end
  end

`ifndef SYNTHESIS
  logic rounds;

  assign rounds = op_i inside {FPU_CVT_XU_F, FPU_CVT_X_F, FPU_REC7} ||
      (op_i inside {FPU_CVT_F_XU, FPU_CVT_F_X} && !wide_dst_i) ||
      (op_i inside {FPU_CVT_F_F, FPU_CVT_BF16} && narrow_i);

  // Operations that round need a static rounding mode
  static_rounding_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && rounds |-> rm_i inside {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM});

  // Only conversions and estimates come to this unit
  known_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> op_i inside {[FPU_CVT_XU_F : FPU_RSQRT7], FPU_CVT_BF16});

  // A micro-op either widens, narrows or keeps its width
  one_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !(wide_dst_i && narrow_i));

  // Widths outside the formats never arrive
  legal_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (wide_dst_i || narrow_i) ? (sew_i != EW64) : (sew_i != EW8));

  // Eight-bit elements appear only as integers beside FP16
  legal_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && sew_i == EW8 |-> (wide_dst_i && src_int) || (narrow_i && dst_int));

  // FP-to-FP conversions change the width, and round to odd only when narrowing
  legal_fp_fp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && op_i inside {FPU_CVT_F_F, FPU_CVT_ROD_F_F} |-> narrow_i || (wide_dst_i && !rod));

  // BF16 conversions run only between 16-bit and 32-bit elements
  legal_bf16 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && bf16 |-> sew_i == EW16 && (wide_dst_i || narrow_i));

  // Estimates keep the element width
  legal_estimate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && estimate |-> !wide_dst_i && !narrow_i);

  // Exactly three cycles from input to output
  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> ##1 valid_q2 ##1 valid_o);

  latency_matches_package :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> fpu_latency(
      uop_code_t'(op_i), sew_i
  ) == 3);
`endif

endmodule
