// Integer unit netlist from reset

`timescale 1ns / 1ps

module reset_int;

  `include "reset_common.svh"

  // Codes of int_op_e and ew_e
  localparam logic [6:0] IntAdd = 7'd0;
  localparam logic [1:0] Ew8 = 2'd0;
  localparam logic [1:0] Ew64 = 2'd3;

  logic valid_i = 1'b0;
  logic ready_o;
  logic [6:0] op_i = '0;
  logic [1:0] sew_i = Ew64;
  logic [63:0] a_i = '0;
  logic [63:0] b_i = '0;
  logic valid_o;
  logic [63:0] result_o;
  logic [7:0] mask_o;
  logic [7:0] sat_o;

  // The element group input is as wide as eg_idx_t, which the netlist port gives
  spw_int_unit dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .ready_o    (ready_o),
      .op_i       (op_i),
      .sew_i      (sew_i),
      .wide_dst_i (1'b0),
      .wide_vs2_i (1'b0),
      .narrow_i   (1'b0),
      .ext_ratio_i(2'd0),
      .src_part_i (3'd0),
      .eg_i       ('0),
      .masked_i   (1'b0),
      .v0_i       (8'd0),
      .a_i        (a_i),
      .a_hi_i     (64'h0),
      .b_i        (b_i),
      .c_i        (64'h0),
      .vxrm_i     (2'd0),
      .valid_o    (valid_o),
      .result_o   (result_o),
      .mask_o     (mask_o),
      .sat_o      (sat_o)
  );

  always @(negedge clk) begin
    if (checking && is_x({valid_o, ready_o})) fail("valid_o or ready_o is X");
  end

  // Issue one addition when the unit is ready and compare the result
  task automatic add(input logic [1:0] sew, input logic [63:0] a, input logic [63:0] b, input logic [63:0] expected);
    int unsigned wait_cycles;
    valid_i = 1'b1;
    op_i = IntAdd;
    sew_i = sew;
    a_i = a;
    b_i = b;
    wait_cycles = 0;
    while (ready_o !== 1'b1 && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("ready_o before an add", ready_o, 1);
    @(negedge clk);
    valid_i = 1'b0;
    wait_cycles = 0;
    while (valid_o !== 1'b1 && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("valid_o of an add", valid_o, 1);
    expect_word("result_o of an add", result_o, expected);
    @(negedge clk);
  endtask

  initial begin
    reset_from_x("reset_int");
    repeat (8) @(negedge clk);
    expect_word("valid_o while idle", valid_o, 0);
    expect_word("ready_o while idle", ready_o, 1);
    add(Ew64, 64'd2, 64'd3, 64'd5);
    add(Ew64, 64'hffff_ffff_ffff_ffff, 64'd1, 64'd0);
    add(Ew8, 64'h0102_0304_05ff_7f80, 64'h0101_0101_0101_0180, 64'h0203_0405_0600_8000);
    repeat (8) @(negedge clk);
    expect_word("valid_o after the adds", valid_o, 0);
    finish("reset_int");
  end

endmodule
