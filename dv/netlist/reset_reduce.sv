// Reduction unit netlist from reset

`timescale 1ns / 1ps

module reset_reduce;

  `include "reset_common.svh"

  logic start_i = 1'b0;
  logic rd_valid_o;
  logic data_pop_o;
  logic wr_valid_o;
  logic done_o;
  logic [4:0] done_fflags_o;

  // An all-zero vinsn_t has vl 0, which the specification defines as no operation
  spw_reduce_unit dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .insn_i       ('0),
      .rd_valid_o   (rd_valid_o),
      .rd_word_o    (),
      .rd_ready_i   (1'b1),
      .data_valid_i (1'b0),
      .data_i       ('0),
      .data_pop_o   (data_pop_o),
      .wr_valid_o   (wr_valid_o),
      .wr_o         (),
      .wr_ready_i   (1'b1),
      .done_o       (done_o),
      .done_fflags_o(done_fflags_o)
  );

  bit started = 1'b0;

  always @(negedge clk) begin
    if (checking && is_x({rd_valid_o, data_pop_o, wr_valid_o, done_o})) fail("a control output is X");
    if (checking && done_o && is_x(done_fflags_o)) fail("done_fflags_o is X at done_o");
    if (started && (rd_valid_o || wr_valid_o)) fail("a reduction with vl 0 reads or writes");
  end

  // Start a reduction with vl 0 and wait for its end
  task automatic start_empty();
    int unsigned wait_cycles;
    start_i = 1'b1;
    started = 1'b1;
    @(negedge clk);
    start_i = 1'b0;
    wait_cycles = 0;
    while (done_o !== 1'b1 && wait_cycles < 50) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_word("done_o of a reduction with vl 0", done_o, 1);
    expect_word("done_fflags_o of a reduction with vl 0", done_fflags_o, 0);
    @(negedge clk);
  endtask

  initial begin
    reset_from_x("reset_reduce");
    repeat (8) @(negedge clk);
    expect_word("rd_valid_o while idle", rd_valid_o, 0);
    expect_word("wr_valid_o while idle", wr_valid_o, 0);
    expect_word("done_o while idle", done_o, 0);
    start_empty();
    start_empty();
    repeat (8) @(negedge clk);
    finish("reset_reduce");
  end

endmodule
