// Trap controller netlist from reset

`timescale 1ns / 1ps

module reset_trap_ctrl;

  `include "reset_common.svh"

  // Fields of mem_report_t and err_record_t, from the most significant end
  function automatic logic [96:0] mem_report(input logic [4:0] iid, input logic trap, input logic [5:0] cause,
                                             input logic [63:0] tval, input logic [9:0] vstart, input logic trim,
                                             input logic [9:0] new_vl);
    return {iid, trap, cause, tval, vstart, trim, new_vl};
  endfunction

  logic lsu_report_valid_i = 1'b0;
  logic [96:0] lsu_report_i = '0;
  logic report_valid_o;
  logic [96:0] report_o;
  logic err_valid_i = 1'b0;
  logic [68:0] err_i = '0;
  logic [68:0] err_record_o;
  logic err_clear_i = 1'b0;
  logic err_irq_o;
  logic lsu_idle_i = 1'b0;
  logic mem_in_dispatch_i = 1'b0;
  logic [3:0] stores_in_dispatch_i = '0;
  logic drain_req_i = 1'b0;
  logic drain_ack_o;
  logic [5:0] store_count_i = '0;
  logic [5:0] store_count_o;

  spw_trap_ctrl dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .lsu_report_valid_i  (lsu_report_valid_i),
      .lsu_report_i        (lsu_report_i),
      .report_valid_o      (report_valid_o),
      .report_o            (report_o),
      .err_valid_i         (err_valid_i),
      .err_i               (err_i),
      .err_record_o        (err_record_o),
      .err_clear_i         (err_clear_i),
      .err_irq_o           (err_irq_o),
      .lsu_idle_i          (lsu_idle_i),
      .mem_in_dispatch_i   (mem_in_dispatch_i),
      .stores_in_dispatch_i(stores_in_dispatch_i),
      .drain_req_i         (drain_req_i),
      .drain_ack_o         (drain_ack_o),
      .store_count_i       (store_count_i),
      .store_count_o       (store_count_o)
  );

  // Check every output, all of which are registered with reset
  always @(negedge clk) begin
    if (checking && is_x({report_valid_o, report_o, err_record_o, err_irq_o, drain_ack_o, store_count_o})) begin
      fail("an output is X");
    end
  end

  initial begin
    reset_from_x("reset_trap_ctrl");
    repeat (4) @(negedge clk);
    expect_word("report_valid_o after reset", report_valid_o, 0);
    expect_word("err_irq_o after reset", err_irq_o, 0);
    expect_word("store_count_o after reset", store_count_o, 0);

    // Pass a trap report through
    lsu_report_valid_i = 1'b1;
    lsu_report_i = mem_report(5'd3, 1'b1, 6'd13, 64'h8000_1000, 10'd0, 1'b0, 10'd0);
    @(negedge clk);
    lsu_report_valid_i = 1'b0;
    expect_word("report_valid_o of a trap", report_valid_o, 1);
    expect_word("report_o of a trap", report_o, mem_report(5'd3, 1'b1, 6'd13, 64'h8000_1000, 10'd0, 1'b0, 10'd0));

    // Turn a fault-only-first trap past element 0 into a clean trim to vl 7
    lsu_report_valid_i = 1'b1;
    lsu_report_i = mem_report(5'd4, 1'b1, 6'd13, 64'h8000_2000, 10'd7, 1'b1, 10'd0);
    @(negedge clk);
    lsu_report_valid_i = 1'b0;
    expect_word("report_valid_o of a trim", report_valid_o, 1);
    expect_word("report_o of a trim", report_o, mem_report(5'd4, 1'b0, 6'd0, 64'd0, 10'd0, 1'b1, 10'd7));
    @(negedge clk);
    expect_word("report_valid_o after the reports", report_valid_o, 0);

    // Record a bus error and clear it
    err_valid_i = 1'b1;
    err_i = {1'b0, 1'b0, 1'b1, 2'b10, 8'h21, 56'h40_0000};
    @(negedge clk);
    err_valid_i = 1'b0;
    expect_word("err_irq_o after an error", err_irq_o, 1);
    expect_word("err_record_o after an error", err_record_o, {1'b1, 1'b0, 1'b1, 2'b10, 8'h21, 56'h40_0000});
    err_clear_i = 1'b1;
    @(negedge clk);
    err_clear_i = 1'b0;
    expect_word("err_irq_o after the clear", err_irq_o, 0);

    // Drain with an idle LSU and count the stores
    drain_req_i = 1'b1;
    lsu_idle_i = 1'b1;
    store_count_i = 6'd5;
    stores_in_dispatch_i = 4'd2;
    mem_in_dispatch_i = 1'b1;
    @(negedge clk);
    expect_word("drain_ack_o with a memory instruction in dispatch", drain_ack_o, 0);
    expect_word("store_count_o", store_count_o, 7);
    mem_in_dispatch_i = 1'b0;
    stores_in_dispatch_i = 4'd0;
    @(negedge clk);
    expect_word("drain_ack_o when idle", drain_ack_o, 1);
    drain_req_i = 1'b0;
    @(negedge clk);
    expect_word("drain_ack_o after the request", drain_ack_o, 0);
    repeat (4) @(negedge clk);
    finish("reset_trap_ctrl");
  end

endmodule
