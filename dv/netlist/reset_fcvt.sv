// Conversion unit netlist from reset

`timescale 1ns / 1ps

module reset_fcvt;

  `include "reset_common.svh"

  // Codes of fpu_op_e and ew_e
  localparam logic [6:0] FpuCvtXuF = 7'd32;
  localparam logic [6:0] FpuCvtFX = 7'd37;
  localparam logic [1:0] Ew32 = 2'd2;
  localparam logic [1:0] Ew64 = 2'd3;

  logic valid_i = 1'b0;
  logic [6:0] op_i = '0;
  logic [1:0] sew_i = Ew64;
  logic [63:0] a_i = '0;
  logic valid_o;
  logic [63:0] result_o;
  logic [39:0] flags_o;

  spw_fcvt_unit dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .op_i      (op_i),
      .sew_i     (sew_i),
      .wide_dst_i(1'b0),
      .narrow_i  (1'b0),
      .a_i       (a_i),
      .a_hi_i    (64'h0),
      .rm_i      (3'd0),
      .valid_o   (valid_o),
      .result_o  (result_o),
      .flags_o   (flags_o)
  );

  always @(negedge clk) begin
    if (checking && is_x(valid_o)) fail("valid_o is X");
  end

  // Issue one conversion and compare the result and flags
  task automatic convert(input logic [6:0] op, input logic [1:0] sew, input logic [63:0] a,
                         input logic [63:0] expected);
    int unsigned wait_cycles;
    valid_i = 1'b1;
    op_i = op;
    sew_i = sew;
    a_i = a;
    @(negedge clk);
    valid_i = 1'b0;
    wait_cycles = 0;
    while (valid_o !== 1'b1 && wait_cycles < 20) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("valid_o of a conversion", valid_o, 1);
    expect_word("result_o of a conversion", result_o, expected);
    expect_word("flags_o of an exact conversion", flags_o, 0);
    @(negedge clk);
  endtask

  initial begin
    reset_from_x("reset_fcvt");
    repeat (8) @(negedge clk);
    expect_word("valid_o while idle", valid_o, 0);
    convert(FpuCvtFX, Ew64, 64'd3, 64'h4008_0000_0000_0000);
    convert(FpuCvtXuF, Ew64, 64'h4008_0000_0000_0000, 64'd3);
    convert(FpuCvtFX, Ew32, 64'hffff_ffff_0000_0005, 64'hbf80_0000_40a0_0000);
    repeat (8) @(negedge clk);
    expect_word("valid_o after the conversions", valid_o, 0);
    finish("reset_fcvt");
  end

endmodule
