// Dispatch netlist from reset

`timescale 1ns / 1ps

module reset_dispatch;

  `include "reset_common.svh"

  // Fields of report_t, from the most significant end: tag, status, cause, tval, vstart,
  // result_valid and result
  localparam int unsigned ReportW = 8 + 2 + 6 + 64 + 10 + 1 + 64;

  // Instructions with rd x1 and rs1 x2
  localparam logic [31:0] VsetvliE32M1 = 32'h0101_70d7;
  localparam logic [31:0] CsrrVl = 32'hc200_20f3;
  localparam logic [31:0] CsrrVtype = 32'hc210_20f3;

  logic issue_valid_i = 1'b0;
  logic issue_ready_o;
  logic [231:0] issue_i = '0;
  logic report_valid_o;
  logic [ReportW-1:0] report_o;
  logic insn_valid_o;
  logic mem_valid_o;
  logic mem_in_dispatch_o;
  logic [3:0] stores_in_dispatch_o;
  logic [31:0] permit_o;
  logic [31:0] discard_o;
  logic err_clear_o;

  spw_dispatch dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .issue_valid_i       (issue_valid_i),
      .issue_ready_o       (issue_ready_o),
      .issue_i             (issue_i),
      .report_valid_o      (report_valid_o),
      .report_ready_i      (1'b1),
      .report_o            (report_o),
      .flush_i             (1'b0),
      .insn_valid_o        (insn_valid_o),
      .insn_ready_i        (1'b1),
      .insn_o              (),
      .mem_valid_o         (mem_valid_o),
      .mem_ready_i         (1'b1),
      .mem_o               (),
      .mem_in_dispatch_o   (mem_in_dispatch_o),
      .stores_in_dispatch_o(stores_in_dispatch_o),
      .mem_report_valid_i  (1'b0),
      .mem_report_i        ('0),
      .complete_valid_i    (1'b0),
      .complete_i          ('0),
      .scalar_valid_i      (1'b0),
      .scalar_i            ('0),
      .permit_o            (permit_o),
      .discard_o           (discard_o),
      .err_record_i        ('0),
      .err_clear_o         (err_clear_o)
  );

  always @(negedge clk) begin
    if (checking && is_x({issue_ready_o, report_valid_o, insn_valid_o, mem_valid_o, mem_in_dispatch_o,
                                stores_in_dispatch_o, permit_o, discard_o, err_clear_o})) begin
      fail("a control output is X");
    end
    if (checking && report_valid_o && is_x(report_o[ReportW-1:64])) fail("report_o status is X");
  end

  // Issue one scalar-result instruction and compare its report
  task automatic run(input logic [31:0] insn, input logic [63:0] rs1, input logic [7:0] tag,
                     input logic [63:0] expected);
    int unsigned wait_cycles;
    issue_valid_i = 1'b1;
    issue_i = {insn, rs1, 64'h0, 64'h0, tag};
    wait_cycles = 0;
    while (issue_ready_o !== 1'b1 && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("issue_ready_o", issue_ready_o, 1);
    @(negedge clk);
    issue_valid_i = 1'b0;
    wait_cycles = 0;
    while (report_valid_o !== 1'b1 && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("report_valid_o", report_valid_o, 1);
    expect_word($sformatf("report of %h", insn), report_o,
                {tag, 2'd0, 6'd0, 64'd0, 10'd0, 1'b1, expected});
    @(negedge clk);
  endtask

  initial begin
    reset_from_x("reset_dispatch");
    repeat (8) @(negedge clk);
    expect_word("issue_ready_o while idle", issue_ready_o, 1);
    expect_word("report_valid_o while idle", report_valid_o, 0);
    expect_word("insn_valid_o while idle", insn_valid_o, 0);
    expect_word("mem_valid_o while idle", mem_valid_o, 0);

    // AVL below VLMAX, AVL past twice VLMAX, then vl and vtype read back
    run(VsetvliE32M1, 64'd10, 8'h05, 64'd10);
    run(VsetvliE32M1, 64'd100, 8'h06, 64'd16);
    run(CsrrVl, 64'd0, 8'h07, 64'd16);
    run(CsrrVtype, 64'd0, 8'h08, 64'h10);
    repeat (8) @(negedge clk);
    expect_word("report_valid_o after the reports", report_valid_o, 0);
    expect_word("insn_valid_o after the reports", insn_valid_o, 0);
    finish("reset_dispatch");
  end

endmodule
