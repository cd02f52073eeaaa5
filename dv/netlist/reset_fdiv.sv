// Divide and square root unit netlist from reset

`timescale 1ns / 1ps

module reset_fdiv;

  `include "reset_common.svh"

  // Codes of fpu_op_e and fp_fmt_e
  localparam logic [6:0] FpuDiv = 7'd48;
  localparam logic [6:0] FpuSqrt = 7'd50;
  localparam logic [1:0] FmtF32 = 2'd2;
  localparam logic [1:0] FmtF64 = 2'd3;

  logic valid_i = 1'b0;
  logic ready_o;
  logic [6:0] op_i = '0;
  logic [1:0] fmt_i = '0;
  logic [63:0] a_i = '0;
  logic [63:0] b_i = '0;
  logic valid_o;
  logic [63:0] result_o;
  logic [19:0] flags_o;

  spw_fdiv_unit dut (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .ready_o (ready_o),
      .op_i    (op_i),
      .fmt_i   (fmt_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .rm_i    (3'd0),
      .valid_o (valid_o),
      .result_o(result_o),
      .flags_o (flags_o)
  );

  always @(negedge clk) begin
    if (checking && is_x({valid_o, ready_o})) fail("valid_o or ready_o is X");
  end

  // Issue one micro-op when the unit is ready and compare the result and flags
  task automatic divide(input logic [6:0] op, input logic [1:0] fmt, input logic [63:0] a, input logic [63:0] b,
                        input logic [63:0] expected);
    int unsigned wait_cycles;
    valid_i = 1'b1;
    op_i = op;
    fmt_i = fmt;
    a_i = a;
    b_i = b;
    wait_cycles = 0;
    while (ready_o !== 1'b1 && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("ready_o before a micro-op", ready_o, 1);
    @(negedge clk);
    valid_i = 1'b0;
    wait_cycles = 0;
    while (valid_o !== 1'b1 && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("valid_o of a micro-op", valid_o, 1);
    expect_word("result_o of a micro-op", result_o, expected);
    expect_word("flags_o of an exact micro-op", flags_o, 0);
    @(negedge clk);
  endtask

  initial begin
    reset_from_x("reset_fdiv");
    repeat (8) @(negedge clk);
    expect_word("valid_o while idle", valid_o, 0);
    expect_word("ready_o while idle", ready_o, 1);
    divide(FpuDiv, FmtF64, 64'h4018_0000_0000_0000, 64'h4008_0000_0000_0000, 64'h4000_0000_0000_0000);
    divide(FpuSqrt, FmtF64, 64'h4010_0000_0000_0000, 64'h0, 64'h4000_0000_0000_0000);
    divide(FpuDiv, FmtF32, 64'h4110_0000_3f80_0000, 64'h4040_0000_3e80_0000, 64'h4040_0000_4080_0000);
    repeat (8) @(negedge clk);
    expect_word("valid_o after the micro-ops", valid_o, 0);
    finish("reset_fdiv");
  end

endmodule
