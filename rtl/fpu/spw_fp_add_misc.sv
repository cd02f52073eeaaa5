// FP compare, min/max, classify and sign injection

module spw_fp_add_misc #(
    parameter  int unsigned ExpW  = 11,
    parameter  int unsigned ManW  = 52,
    localparam int unsigned Width = 1 + ExpW + ManW
) (
    input spw_if_pkg::fpu_op_e op_i,
    input logic [Width-1:0] a_i,
    input logic [Width-1:0] b_i,
    output logic [Width-1:0] result_o,
    output spw_fp_pkg::fflags_t flags_o,
    output logic cmp_o
);

  import spw_if_pkg::*;
  import spw_fp_pkg::*;

  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [Width-1:0] QuietNan = {1'b0, ExpMax, 1'b1, {(ManW - 1) {1'b0}}};

  logic sign_a;
  logic sign_b;
  logic [ExpW-1:0] exp_a;
  logic [ExpW-1:0] exp_b;
  logic [ManW-1:0] man_a;
  logic [ManW-1:0] man_b;
  logic nan_a;
  logic nan_b;
  logic snan_a;
  logic snan_b;
  logic zero_a;
  logic zero_b;

  assign {sign_a, exp_a, man_a} = a_i;
  assign {sign_b, exp_b, man_b} = b_i;
  assign nan_a = (exp_a == ExpMax) && (man_a != '0);
  assign nan_b = (exp_b == ExpMax) && (man_b != '0);
  assign snan_a = nan_a && !man_a[ManW-1];
  assign snan_b = nan_b && !man_b[ManW-1];
  assign zero_a = (exp_a == '0) && (man_a == '0);
  assign zero_b = (exp_b == '0) && (man_b == '0);

  logic magnitude_less;
  logic ordered;
  logic both_zero;
  logic equal;
  logic less;
  logic less_signed_zero;

  // Compare magnitudes, then apply the signs
  assign magnitude_less = a_i[Width-2:0] < b_i[Width-2:0];
  assign ordered = !nan_a && !nan_b;
  assign both_zero = zero_a && zero_b;
  assign equal = ordered && ((a_i == b_i) || both_zero);

  always_comb begin
    unique case ({
      sign_a, sign_b
    })
      2'b00:   less = magnitude_less;
      2'b01:   less = 1'b0;
      2'b10:   less = !both_zero;
      default: less = !magnitude_less && (a_i != b_i);
    endcase
    less = less && ordered;
  end

  // Order -0 below +0 for min and max
  assign less_signed_zero = less || (both_zero && sign_a && !sign_b);

  logic [9:0] class_mask;

  // Classify a
  always_comb begin
    class_mask = '0;
    if (exp_a == ExpMax) begin
      if (man_a == '0) begin
        class_mask[sign_a?CLASS_NEG_INF : CLASS_POS_INF] = 1'b1;
      end else begin
        class_mask[snan_a?CLASS_SNAN : CLASS_QNAN] = 1'b1;
      end
    end else if (exp_a == '0) begin
      if (man_a == '0) begin
        class_mask[sign_a?CLASS_NEG_ZERO : CLASS_POS_ZERO] = 1'b1;
      end else begin
        class_mask[sign_a?CLASS_NEG_SUB : CLASS_POS_SUB] = 1'b1;
      end
    end else begin
      class_mask[sign_a?CLASS_NEG_NORM : CLASS_POS_NORM] = 1'b1;
    end
  end

  // Select the result of the operation
  always_comb begin
    result_o = '0;
    flags_o = '0;
    cmp_o = 1'b0;
    unique case (op_i)
      FPU_MIN, FPU_MAX: begin
        flags_o.nv = snan_a || snan_b;
        if (nan_a && nan_b) begin
          result_o = QuietNan;
        end else if (nan_a) begin
          result_o = b_i;
        end else if (nan_b) begin
          result_o = a_i;
        end else if (less_signed_zero == (op_i == FPU_MIN)) begin
          result_o = a_i;
        end else begin
          result_o = b_i;
        end
      end
      FPU_MFEQ: begin
        flags_o.nv = snan_a || snan_b;
        cmp_o = equal;
      end
      FPU_MFNE: begin
        flags_o.nv = snan_a || snan_b;
        cmp_o = !equal;
      end
      FPU_MFLT: begin
        flags_o.nv = !ordered;
        cmp_o = less;
      end
      FPU_MFLE: begin
        flags_o.nv = !ordered;
        cmp_o = less || equal;
      end
      FPU_MFGT: begin
        flags_o.nv = !ordered;
        cmp_o = ordered && !less && !equal;
      end
      FPU_MFGE: begin
        flags_o.nv = !ordered;
        cmp_o = ordered && !less;
      end
      FPU_CLASS: result_o = Width'(class_mask);
      FPU_SGNJ: result_o = {sign_b, a_i[Width-2:0]};
      FPU_SGNJN: result_o = {!sign_b, a_i[Width-2:0]};
      FPU_SGNJX: result_o = {sign_a ^ sign_b, a_i[Width-2:0]};
      FPU_MERGE, FPU_MV: result_o = b_i;
      default: ;
    endcase
  end

endmodule
