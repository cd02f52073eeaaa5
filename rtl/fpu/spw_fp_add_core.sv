// Dual-path FP adder

module spw_fp_add_core #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    parameter int unsigned NarrowExpW = 0,
    parameter int unsigned NarrowManW = 0,
    localparam int unsigned Width = 1 + ExpW + ManW
) (
    input logic clk_i,
    input logic enable_i,
    input logic narrow_i,
    input logic [Width-1:0] a_i,
    input logic [Width-1:0] b_i,
    input logic negate_a_i,
    input logic negate_b_i,
    input spw_fp_pkg::rm_e rm_i,
    output logic [Width-1:0] result_o,
    output spw_fp_pkg::fflags_t flags_o
);

  localparam int unsigned SigW = ManW + 1;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [Width-1:0] QuietNan = {1'b0, ExpMax, 1'b1, {(ManW - 1) {1'b0}}};

  logic sign_raw_a;
  logic sign_raw_b;
  logic [ExpW-1:0] exp_field_a;
  logic [ExpW-1:0] exp_field_b;
  logic [ManW-1:0] man_a;
  logic [ManW-1:0] man_b;
  logic [ExpW-1:0] exp_max;

  if (NarrowManW != 0) begin : g_narrow
    localparam int unsigned NarrowW = 1 + NarrowExpW + NarrowManW;
    localparam logic [ExpW-1:0] NarrowExpMax = ExpW'((1 << NarrowExpW) - 1);

    // Place a narrow operand at the top of the significand, keeping its own exponent bias
    always_comb begin
      if (narrow_i) begin
        sign_raw_a = a_i[NarrowW-1];
        sign_raw_b = b_i[NarrowW-1];
        exp_field_a = ExpW'(a_i[NarrowW-2-:NarrowExpW]);
        exp_field_b = ExpW'(b_i[NarrowW-2-:NarrowExpW]);
        man_a = {a_i[NarrowManW-1:0], {(ManW - NarrowManW) {1'b0}}};
        man_b = {b_i[NarrowManW-1:0], {(ManW - NarrowManW) {1'b0}}};
        exp_max = NarrowExpMax;
      end else begin
        {sign_raw_a, exp_field_a, man_a} = a_i;
        {sign_raw_b, exp_field_b, man_b} = b_i;
        exp_max = ExpMax;
      end
    end
  end else begin : g_native
    logic unused_narrow;
    assign unused_narrow = narrow_i;
    assign {sign_raw_a, exp_field_a, man_a} = a_i;
    assign {sign_raw_b, exp_field_b, man_b} = b_i;
    assign exp_max = ExpMax;
  end

  logic sign_a;
  logic sign_b;
  logic [ExpW-1:0] exp_a;
  logic [ExpW-1:0] exp_b;
  logic [SigW-1:0] sig_a;
  logic [SigW-1:0] sig_b;
  logic inf_a;
  logic inf_b;
  logic nan_a;
  logic nan_b;
  logic snan_a;
  logic snan_b;

  // Unpack, giving subnormals the minimum exponent and a zero hidden bit
  assign sign_a = sign_raw_a ^ negate_a_i;
  assign sign_b = sign_raw_b ^ negate_b_i;
  assign exp_a  = (exp_field_a == '0) ? ExpW'(1) : exp_field_a;
  assign exp_b  = (exp_field_b == '0) ? ExpW'(1) : exp_field_b;
  assign sig_a  = {exp_field_a != '0, man_a};
  assign sig_b  = {exp_field_b != '0, man_b};
  assign inf_a  = (exp_field_a == exp_max) && (man_a == '0);
  assign inf_b  = (exp_field_b == exp_max) && (man_b == '0);
  assign nan_a  = (exp_field_a == exp_max) && (man_a != '0);
  assign nan_b  = (exp_field_b == exp_max) && (man_b != '0);
  assign snan_a = nan_a && !man_a[ManW-1];
  assign snan_b = nan_b && !man_b[ManW-1];

  logic [SigW-1:0] sig_a_reversed;
  logic [SigW-1:0] sig_b_reversed;
  logic [$clog2(SigW+1)-1:0] trailing_zeros_a;
  logic [$clog2(SigW+1)-1:0] trailing_zeros_b;
  logic unused_zero_a;
  logic unused_zero_b;

  // Count trailing zeros before the swap, for the far-path sticky bit
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < SigW; bit_index++) begin
      sig_a_reversed[bit_index] = sig_a[SigW-1-bit_index];
      sig_b_reversed[bit_index] = sig_b[SigW-1-bit_index];
    end
  end

  spw_fp_add_lzc #(
      .Width(SigW)
  ) u_tzc_a (
      .data_i (sig_a_reversed),
      .count_o(trailing_zeros_a),
      .zero_o (unused_zero_a)
  );

  spw_fp_add_lzc #(
      .Width(SigW)
  ) u_tzc_b (
      .data_i (sig_b_reversed),
      .count_o(trailing_zeros_b),
      .zero_o (unused_zero_b)
  );

  logic [ExpW:0] diff_ab;
  logic [ExpW-1:0] diff_ba;
  logic a_big;
  logic [ExpW-1:0] exp_diff;
  logic eff_sub;
  logic use_close;

  // Order the operands by exponent
  assign diff_ab = {1'b0, exp_a} - {1'b0, exp_b};
  assign diff_ba = exp_b - exp_a;
  assign a_big = !diff_ab[ExpW];
  assign exp_diff = a_big ? diff_ab[ExpW-1:0] : diff_ba;
  assign eff_sub = sign_a ^ sign_b;
  assign use_close = eff_sub && (exp_diff <= ExpW'(1));

  logic special;
  logic invalid;

  // Resolve NaN and infinity operands
  assign special = nan_a || nan_b || inf_a || inf_b;
  assign invalid = snan_a || snan_b || (inf_a && inf_b && eff_sub);

  logic special_q;
  logic special_nan_q;
  logic special_sign_q;
  logic invalid_q;
  logic use_close_q;
  logic narrow_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      narrow_q <= narrow_i;
      special_q <= special;
      special_nan_q <= nan_a || nan_b || invalid;
      special_sign_q <= inf_a ? sign_a : sign_b;
      invalid_q <= invalid;
      use_close_q <= use_close;
    end
  end

  logic [Width-1:0] far_result;
  logic far_overflow;
  logic far_inexact;
  logic [Width-1:0] close_result;
  logic close_inexact;

  // Far path
  spw_fp_add_far #(
      .ExpW(ExpW),
      .ManW(ManW),
      .NarrowExpW(NarrowExpW),
      .NarrowManW(NarrowManW)
  ) u_far (
      .clk_i                 (clk_i),
      .enable_i              (enable_i),
      .narrow_i              (narrow_i),
      .big_sig_i             (a_big ? sig_a : sig_b),
      .small_sig_i           (a_big ? sig_b : sig_a),
      .small_trailing_zeros_i(a_big ? trailing_zeros_b : trailing_zeros_a),
      .exp_diff_i            (exp_diff),
      .big_exp_i             (a_big ? exp_a : exp_b),
      .sign_i                (a_big ? sign_a : sign_b),
      .eff_sub_i             (eff_sub),
      .rm_i                  (rm_i),
      .result_o              (far_result),
      .overflow_o            (far_overflow),
      .inexact_o             (far_inexact)
  );

  // Close path
  spw_fp_add_close #(
      .ExpW(ExpW),
      .ManW(ManW),
      .NarrowManW(NarrowManW)
  ) u_close (
      .clk_i      (clk_i),
      .enable_i   (enable_i),
      .narrow_i   (narrow_i),
      .big_sig_i  (a_big ? sig_a : sig_b),
      .small_sig_i(a_big ? sig_b : sig_a),
      .one_apart_i(exp_diff[0]),
      .big_exp_i  (a_big ? exp_a : exp_b),
      .big_sign_i (a_big ? sign_a : sign_b),
      .rm_i       (rm_i),
      .result_o   (close_result),
      .inexact_o  (close_inexact)
  );

  logic [Width-1:0] selected;

  // Select the path and collect the flags
  always_comb begin
    flags_o = '0;
    if (special_q) begin
      selected   = special_nan_q ? QuietNan : {special_sign_q, ExpMax, {ManW{1'b0}}};
      flags_o.nv = invalid_q;
    end else if (use_close_q) begin
      selected   = close_result;
      flags_o.nx = close_inexact;
    end else begin
      selected   = far_result;
      flags_o.of = far_overflow;
      flags_o.nx = far_inexact;
    end
  end

  if (NarrowManW != 0) begin : g_narrow_result
    // Repack a narrow result into the low bits. The all-ones exponent of a special value
    // repacks to the narrow all-ones exponent.
    assign result_o = narrow_q ? Width'({selected[Width-1], selected[ManW+:NarrowExpW],
                                         selected[ManW-1-:NarrowManW]}) : selected;
  end else begin : g_native_result
    logic unused_narrow_q;
    assign unused_narrow_q = narrow_q;
    assign result_o = selected;
  end

`ifndef SYNTHESIS
  // A finite result never carries the all-ones exponent unless it overflowed
  finite_result_in_range :
  assert property (@(posedge clk_i) $past(
      enable_i
  ) && !special_q && !flags_o.of |-> selected[Width-2-:ExpW] != ExpMax);
`endif

endmodule
