// Shared significand multiplier array

module spw_fma_multiplier
  import spw_fp_pkg::*;
#(
    parameter int unsigned OperandW = 54,
    parameter int unsigned ArrayW = 112,
    localparam int unsigned Rows = OperandW / 2 + 1,
    localparam int unsigned ProductW = 2 * (OperandW - 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] advance_i,
    input fp_fmt_e fmt_i,
    input logic [OperandW-1:0] multiplicand_i,
    input logic [OperandW-1:0] multiplier_i,
    output logic [ProductW-1:0] product_o
);

  localparam int unsigned StageRows = 4;
  localparam int unsigned SegmentW = ArrayW / 4;

  // Mark the first bit of every slot region, where carries are dropped
  function automatic logic [ArrayW-1:0] carry_kill(input fp_fmt_e fmt);
    logic [ArrayW-1:0] mask;
    mask = '0;
    unique case (fmt)
      FMT_F16: begin
        mask[SegmentW]   = 1'b1;
        mask[2*SegmentW] = 1'b1;
        mask[3*SegmentW] = 1'b1;
      end
      FMT_F32: mask[2*SegmentW] = 1'b1;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  logic [Rows-1:0][ArrayW-1:0] partial_rows;
  logic [StageRows-1:0][ArrayW-1:0] stage_rows;
  logic [StageRows-1:0][ArrayW-1:0] stage_rows_q;
  logic [1:0][ArrayW-1:0] final_rows;
  fp_fmt_e fmt_q;
  logic [ArrayW-1:0] product;
  logic [ArrayW-ProductW+2:0] unused_total;

  // Stage 1, Booth rows and the first tree levels
  spw_fma_booth #(
      .OperandW(OperandW),
      .ArrayW  (ArrayW)
  ) u_booth (
      .fmt_i         (fmt_i),
      .multiplicand_i(multiplicand_i),
      .multiplier_i  (multiplier_i),
      .rows_o        (partial_rows)
  );

  spw_fma_csa_tree #(
      .Width  (ArrayW),
      .InRows (Rows),
      .OutRows(StageRows)
  ) u_tree_upper (
      .rows_i      (partial_rows),
      .carry_kill_i(carry_kill(fmt_i)),
      .rows_o      (stage_rows)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i[0]) begin
      stage_rows_q <= stage_rows;
      fmt_q <= fmt_i;
    end
  end

  // Stage 2, last tree levels and the segmented add
  spw_fma_csa_tree #(
      .Width  (ArrayW),
      .InRows (StageRows),
      .OutRows(2)
  ) u_tree_lower (
      .rows_i      (stage_rows_q),
      .carry_kill_i(carry_kill(fmt_q)),
      .rows_o      (final_rows)
  );

  // Add with a spacer bit at each segment boundary. A spacer of one passes the carry on, a spacer of
  // zero absorbs it, so one adder serves every packing.
  logic [ArrayW-1:0] kill;
  logic [ArrayW+2:0] sum_spaced;
  logic [ArrayW+2:0] carry_spaced;
  logic [ArrayW+2:0] total;

  assign kill = carry_kill(fmt_q);
  assign sum_spaced = {
    final_rows[0][4*SegmentW-1:3*SegmentW],
    !kill[3*SegmentW],
    final_rows[0][3*SegmentW-1:2*SegmentW],
    !kill[2*SegmentW],
    final_rows[0][2*SegmentW-1:SegmentW],
    !kill[SegmentW],
    final_rows[0][SegmentW-1:0]
  };
  assign carry_spaced = {
    final_rows[1][4*SegmentW-1:3*SegmentW],
    1'b0,
    final_rows[1][3*SegmentW-1:2*SegmentW],
    1'b0,
    final_rows[1][2*SegmentW-1:SegmentW],
    1'b0,
    final_rows[1][SegmentW-1:0]
  };

  spw_fma_adder #(
      .Width(ArrayW + 3)
  ) u_adder (
      .a_i(sum_spaced),
      .b_i(carry_spaced),
      .carry_i(1'b0),
      .sum_o(total)
  );

  assign product = {
    total[4*SegmentW+2:3*SegmentW+3],
    total[3*SegmentW+1:2*SegmentW+2],
    total[2*SegmentW:SegmentW+1],
    total[SegmentW-1:0]
  };
  assign unused_total = {
    product[ArrayW-1:ProductW], total[3*SegmentW+2], total[2*SegmentW+1], total[SegmentW]
  };

  always_ff @(posedge clk_i) begin
    if (advance_i[1]) begin
      product_o <= product[ProductW-1:0];
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned F16Spacing = 14;
  localparam int unsigned F32Spacing = 28;

  logic [OperandW-1:0] check_multiplicand_q[2];
  logic [OperandW-1:0] check_multiplier_q[2];
  fp_fmt_e check_fmt_q;
  logic check_q;

  // Multiply every packed element on its own for comparison
  function automatic logic [ProductW-1:0] packed_product(
      input fp_fmt_e fmt, input logic [OperandW-1:0] x, input logic [OperandW-1:0] y);
    logic [ProductW-1:0] result;
    result = '0;
    unique case (fmt)
      FMT_F16: begin
        for (int unsigned f16_slot = 0; f16_slot < 4; f16_slot++) begin
          result[2*F16Spacing*f16_slot+:22] =
              22'(x[F16Spacing*f16_slot+:11]) * 22'(y[F16Spacing*f16_slot+:11]);
        end
      end
      FMT_F32: begin
        for (int unsigned f32_slot = 0; f32_slot < 2; f32_slot++) begin
          result[2*F32Spacing*f32_slot+:48] =
              48'(x[F32Spacing*f32_slot+:24]) * 48'(y[F32Spacing*f32_slot+:24]);
        end
      end
      default: result = ProductW'(x[52:0]) * ProductW'(y[52:0]);
    endcase
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    if (advance_i[0]) begin
      check_multiplicand_q[0] <= multiplicand_i;
      check_multiplier_q[0]   <= multiplier_i;
    end
    if (advance_i[1]) begin
      check_multiplicand_q[1] <= check_multiplicand_q[0];
      check_multiplier_q[1] <= check_multiplier_q[0];
      check_fmt_q <= fmt_q;
    end
    check_q <= advance_i[1];
  end

  exact_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_q |-> product_o == packed_product(
      check_fmt_q, check_multiplicand_q[1], check_multiplier_q[1]
  ));
`endif

endmodule
