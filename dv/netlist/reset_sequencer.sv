// Sequencer netlist from reset

`timescale 1ns / 1ps

module reset_sequencer;

  `include "reset_common.svh"
  `include "encodings.svh"

  logic insn_valid_i = 1'b0;
  logic insn_ready_o;
  logic [`SEQ_VINSN_W-1:0] insn_i = '0;
  logic [`IID_MASK_W-1:0] permit_i = '0;
  logic complete_valid_o;
  logic [`SEQ_COMPLETE_W-1:0] complete_o;
  logic fma_uop_valid_o;
  logic fpu_uop_valid_o;
  logic int_uop_valid_o;
  logic [`SEQ_UOP_W-1:0] int_uop_o;
  logic [`NUM_LANES*`SEQ_LANE_REPORT_W-1:0] lane_report_i = '0;
  logic ldw_valid_o;
  logic lsu_rd_valid_o;
  logic xln_valid_o;

  spw_sequencer dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .insn_valid_i      (insn_valid_i),
      .insn_ready_o      (insn_ready_o),
      .insn_i            (insn_i),
      .permit_i          (permit_i),
      .discard_i         ({`IID_MASK_W{1'b0}}),
      .complete_valid_o  (complete_valid_o),
      .complete_o        (complete_o),
      .fma_uop_valid_o   (fma_uop_valid_o),
      .fma_uop_o         (),
      .fpu_uop_valid_o   (fpu_uop_valid_o),
      .fpu_uop_o         (),
      .int_uop_valid_o   (int_uop_valid_o),
      .int_uop_o         (int_uop_o),
      .lane_report_i     (lane_report_i),
      .ldw_count_i       ({`SEQ_LDW_COUNT_W{1'b0}}),
      .ldw_valid_o       (ldw_valid_o),
      .ldw_ready_i       (1'b1),
      .ldw_o             (),
      .lsu_rd_valid_o    (lsu_rd_valid_o),
      .lsu_rd_ready_i    (1'b1),
      .lsu_rd_o          (),
      .store_done_valid_i(1'b0),
      .store_done_iid_i  ({`IID_W{1'b0}}),
      .xln_valid_o       (xln_valid_o),
      .xln_ready_i       (1'b1),
      .xln_o             (),
      .xln_done_valid_i  (1'b0),
      .xln_done_iid_i    ({`IID_W{1'b0}}),
      .xln_done_words_i  ({(`EG_IDX_W + 1) {1'b0}}),
      .xln_done_fflags_i ({`FFLAGS_W{1'b0}})
  );

  `include "sequencer_flops.svh"

  always @(negedge clk) begin
    if (checking) begin
      if (is_x(insn_ready_o)) fail("insn_ready_o is X");
      if (is_x(complete_valid_o)) fail("complete_valid_o is X");
      if (is_x({fma_uop_valid_o, fpu_uop_valid_o, int_uop_valid_o})) fail("a micro-op valid is X");
      if (is_x({ldw_valid_o, lsu_rd_valid_o, xln_valid_o})) fail("an LSU or permute valid is X");
    end
    if (checking && int_uop_valid_o && is_x(int_uop_o & `SEQ_UOP_MASK))
      fail("int_uop_o iid or op is X");
    if (checking && complete_valid_o && is_x(complete_o)) fail("complete_o is X");
  end

  `include "reset_wait.svh"

  initial begin
    reset_from_x("reset_sequencer");
    repeat (8) @(negedge clk);
    expect_word("insn_ready_o while idle", insn_ready_o, 1);
    expect_word("int_uop_valid_o while idle", int_uop_valid_o, 0);
    expect_word("complete_valid_o while idle", complete_valid_o, 0);

    // Send vadd.vv at e32 with vl 4, which is one element group and one integer micro-op
    permit_i = '1;
    insn_valid_i = 1'b1;
    insn_i = `SEQ_VADD;
    @(negedge clk);
    insn_valid_i = 1'b0;
    `WAIT_FOR(int_uop_valid_o)
    expect_word("int_uop_o iid, op and SEW", int_uop_o & `SEQ_UOP_MASK, `SEQ_UOP_VADD);
    @(negedge clk);
    expect_word("int_uop_valid_o after one element group", int_uop_valid_o, 0);

    // Report the read and then the write of every lane, which completes the vadd with clear flags
    lane_report_i = {`NUM_LANES{`SEQ_LANE_INT_READ}};
    @(negedge clk);
    lane_report_i = {`NUM_LANES{`SEQ_LANE_INT_WRITE}};
    @(negedge clk);
    lane_report_i = '0;
    `WAIT_FOR(complete_valid_o)
    expect_word("complete_o of the vadd", complete_o & `SEQ_COMPLETE_MASK, `SEQ_COMPLETE_VADD);
    @(negedge clk);
    expect_word("complete_valid_o after the vadd", complete_valid_o, 0);
    repeat (4) @(negedge clk);
    finish("reset_sequencer");
  end

endmodule
