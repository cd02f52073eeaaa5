// Radix-4 Booth partial products of the shared array

module spw_fma_booth
  import spw_fp_pkg::*;
#(
    parameter int unsigned OperandW = 54,
    parameter int unsigned ArrayW = 112,
    localparam int unsigned Digits = OperandW / 2,
    localparam int unsigned Rows = Digits + 1
) (
    input fp_fmt_e fmt_i,
    input logic [OperandW-1:0] multiplicand_i,
    input logic [OperandW-1:0] multiplier_i,
    output logic [Rows-1:0][ArrayW-1:0] rows_o
);

  // Slot placement per format
  localparam int unsigned F16Spacing = 14;
  localparam int unsigned F32Spacing = 28;
  localparam int unsigned F16DigitsPerSlot = F16Spacing / 2;
  localparam int unsigned F32DigitsPerSlot = F32Spacing / 2;
  localparam int unsigned FieldIndexW = OperandW + 2;

  function automatic int unsigned precision(input fp_fmt_e fmt);
    unique case (fmt)
      FMT_F16: return F16_MAN_W + 1;
      FMT_F32: return F32_MAN_W + 1;
      default: return F64_MAN_W + 1;
    endcase
  endfunction

  function automatic int unsigned slot_offset(input fp_fmt_e fmt, input int unsigned digit);
    unique case (fmt)
      FMT_F16: return (digit / F16DigitsPerSlot) * F16Spacing;
      FMT_F32: return (digit / F32DigitsPerSlot) * F32Spacing;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned region_end(input fp_fmt_e fmt, input int unsigned digit);
    return (fmt == FMT_F64) ? ArrayW : 2 * (slot_offset(fmt, digit) + slot_spacing(fmt));
  endfunction

  function automatic int unsigned slot_spacing(input fp_fmt_e fmt);
    unique case (fmt)
      FMT_F16: return F16Spacing;
      FMT_F32: return F32Spacing;
      default: return ArrayW / 2;
    endcase
  endfunction

  // Build the constant row. Each row carries a leading one in place of its sign extension, and this
  // row subtracts those ones again, modulo each slot region.
  function automatic logic [ArrayW-1:0] correction(input fp_fmt_e fmt);
    logic [ArrayW:0] region_sum;
    logic [ArrayW-1:0] result;
    int unsigned start;
    int unsigned stop;
    result = '0;
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      if (digit == 0 || slot_offset(fmt, digit) != slot_offset(fmt, digit - 1)) begin
        start = 2 * slot_offset(fmt, digit);
        stop = region_end(fmt, digit);
        region_sum = '0;
        for (int unsigned row = digit; row < Digits; row++) begin
          if (slot_offset(fmt, row) == slot_offset(fmt, digit)) begin
            region_sum = region_sum +
                ((ArrayW + 1)'(1) << (2 * row + slot_offset(fmt, row) + precision(fmt) + 1));
          end
        end
        region_sum = ((ArrayW + 1)'(1) << stop) - region_sum;
        for (int unsigned bit_index = start; bit_index < stop; bit_index++) begin
          result[bit_index] = region_sum[bit_index];
        end
      end
    end
    return result;
  endfunction

  // Multiplicand bits of every row, inverted sign position included
  function automatic logic [Digits-1:0][FieldIndexW-1:0] field_masks(input fp_fmt_e fmt);
    logic [Digits-1:0][FieldIndexW-1:0] masks;
    masks = '0;
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      for (int unsigned index = 0; index <= precision(fmt) + 1; index++) begin
        masks[digit][slot_offset(fmt, digit)+index] = 1'b1;
      end
    end
    return masks;
  endfunction

  // Position of each row's negation bit, one below the least significant bit of the next row
  function automatic logic [Digits-1:0][ArrayW-1:0] negation_masks(input fp_fmt_e fmt);
    logic [Digits-1:0][ArrayW-1:0] masks;
    masks = '0;
    for (int unsigned digit = 0; digit + 1 < Digits; digit++) begin
      masks[digit+1][2*digit+slot_offset(fmt, digit)] = 1'b1;
    end
    return masks;
  endfunction

  localparam logic [Digits-1:0][FieldIndexW-1:0] FieldF16 = field_masks(FMT_F16);
  localparam logic [Digits-1:0][FieldIndexW-1:0] FieldF32 = field_masks(FMT_F32);
  localparam logic [Digits-1:0][FieldIndexW-1:0] FieldF64 = field_masks(FMT_F64);
  localparam logic [Digits-1:0][ArrayW-1:0] NegationF16 = negation_masks(FMT_F16);
  localparam logic [Digits-1:0][ArrayW-1:0] NegationF32 = negation_masks(FMT_F32);
  localparam logic [Digits-1:0][ArrayW-1:0] NegationF64 = negation_masks(FMT_F64);
  localparam logic [ArrayW-1:0] CorrectionF16 = correction(FMT_F16);
  localparam logic [ArrayW-1:0] CorrectionF32 = correction(FMT_F32);
  localparam logic [ArrayW-1:0] CorrectionF64 = correction(FMT_F64);

  logic [Digits-1:0] one;
  logic [Digits-1:0] two;
  logic [Digits-1:0] neg;
  logic [Digits-1:0] previous_neg;
  logic [FieldIndexW-1:0] multiplicand_ext;

  assign multiplicand_ext = {2'b00, multiplicand_i};

  // Encode the multiplier digits
  always_comb begin
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      logic [2:0] triplet;
      triplet[2] = multiplier_i[2*digit+1];
      triplet[1] = multiplier_i[2*digit];
      triplet[0] = (digit == 0) ? 1'b0 : multiplier_i[2*digit-1];
      one[digit] = triplet[1] ^ triplet[0];
      two[digit] = (triplet == 3'b011) || (triplet == 3'b100);
      neg[digit] = triplet[2] && !(triplet[1] && triplet[0]);
    end
  end

  assign previous_neg = {neg[Digits-2:0], 1'b0};

  // Select partial products
  always_comb begin
    logic [Digits-1:0][FieldIndexW-1:0] fields;
    logic [Digits-1:0][ArrayW-1:0] negations;
    unique case (fmt_i)
      FMT_F16: begin
        fields = FieldF16;
        negations = NegationF16;
      end
      FMT_F32: begin
        fields = FieldF32;
        negations = NegationF32;
      end
      default: begin
        fields = FieldF64;
        negations = NegationF64;
      end
    endcase

    for (int unsigned digit = 0; digit < Digits; digit++) begin
      logic [FieldIndexW-1:0] field;
      logic [FieldIndexW-1:0] sign_position;
      logic [FieldIndexW-1:0] magnitude;
      logic [FieldIndexW-1:0] row_bits;

      sign_position = fields[digit] & ~(fields[digit] >> 1);
      field = fields[digit] & ~sign_position;
      magnitude = ({FieldIndexW{one[digit]}} & multiplicand_ext) |
          ({FieldIndexW{two[digit]}} & (multiplicand_ext << 1));
      row_bits = (field & ({FieldIndexW{neg[digit]}} ^ magnitude)) |
          (sign_position & {FieldIndexW{!neg[digit]}});
      rows_o[digit] = (ArrayW'(row_bits) << (2 * digit)) |
          (negations[digit] & {ArrayW{previous_neg[digit]}});
    end
  end

  // Constant row
  always_comb begin
    unique case (fmt_i)
      FMT_F16: rows_o[Digits] = CorrectionF16;
      FMT_F32: rows_o[Digits] = CorrectionF32;
      default: rows_o[Digits] = CorrectionF64;
    endcase
  end

endmodule
