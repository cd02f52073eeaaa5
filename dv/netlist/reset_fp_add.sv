// FP add unit netlist from reset

`timescale 1ns / 1ps

module reset_fp_add;

  `include "reset_common.svh"

  // Codes of fpu_op_e and fp_fmt_e
  localparam logic [6:0] FpuAdd = 7'd0;
  localparam logic [1:0] FmtF16 = 2'd1;
  localparam logic [1:0] FmtF32 = 2'd2;
  localparam logic [1:0] FmtF64 = 2'd3;

  logic valid_i = 1'b0;
  logic [6:0] op_i = '0;
  logic [1:0] fmt_i = '0;
  logic [63:0] a_i = '0;
  logic [63:0] b_i = '0;
  logic valid_o;
  logic [63:0] result_o;
  logic [19:0] flags_o;
  logic [3:0] cmp_o;

  spw_fp_add_unit dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .op_i      (op_i),
      .fmt_i     (fmt_i),
      .wide_dst_i(1'b0),
      .wide_vs2_i(1'b0),
      .a_i       (a_i),
      .b_i       (b_i),
      .rm_i      (3'd0),
      .valid_o   (valid_o),
      .result_o  (result_o),
      .flags_o   (flags_o),
      .cmp_o     (cmp_o)
  );

  always @(negedge clk) begin
    if (checking && is_x(valid_o)) fail("valid_o is X");
  end

  // Issue one addition and compare the result and flags
  task automatic add(input logic [1:0] fmt, input logic [63:0] a, input logic [63:0] b,
                     input logic [63:0] expected);
    int unsigned wait_cycles;
    valid_i = 1'b1;
    op_i = FpuAdd;
    fmt_i = fmt;
    a_i = a;
    b_i = b;
    @(negedge clk);
    valid_i = 1'b0;
    wait_cycles = 0;
    while (valid_o !== 1'b1 && wait_cycles < 20) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("valid_o of an add", valid_o, 1);
    expect_word("result_o of an add", result_o, expected);
    expect_word("flags_o of an exact add", flags_o, 0);
    @(negedge clk);
  endtask

  initial begin
    reset_from_x("reset_fp_add");
    repeat (8) @(negedge clk);
    expect_word("valid_o while idle", valid_o, 0);
    add(FmtF64, 64'h3ff0_0000_0000_0000, 64'h4000_0000_0000_0000, 64'h4008_0000_0000_0000);
    add(FmtF32, 64'h4020_0000_3f80_0000, 64'h3f00_0000_4000_0000, 64'h4040_0000_4040_0000);
    add(FmtF16, 64'h3c00_4000_3c00_4200, 64'h4000_3c00_c000_bc00, 64'h4200_4200_bc00_4000);
    repeat (8) @(negedge clk);
    expect_word("valid_o after the adds", valid_o, 0);
    finish("reset_fp_add");
  end

endmodule
