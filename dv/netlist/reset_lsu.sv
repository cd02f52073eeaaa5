// Load-store unit netlist from reset

`timescale 1ns / 1ps

module reset_lsu;

  `include "reset_common.svh"
  `include "encodings.svh"

  logic mem_valid_i = 1'b0;
  logic mem_ready_o;
  logic [`LSU_MEM_INSN_W-1:0] mem_i = '0;
  logic report_valid_o;
  logic [`LSU_REPORT_W-1:0] report_o;
  logic [`IID_MASK_W-1:0] permit_i = '0;
  logic tlb_req_valid_o;
  logic [`LSU_TLB_REQ_W-1:0] tlb_req_o;
  logic tlb_resp_valid_i = 1'b0;
  logic [`LSU_TLB_RESP_W-1:0] tlb_resp_i = '0;
  logic [`LSU_AXI_REQ_W-1:0] axi_req_o;
  logic [`SEQ_LDW_COUNT_W-1:0] ldw_count_o;
  logic ldw_ready_o;
  logic rd_ready_o;
  logic lane_rd_valid_o;
  logic lane_wr_valid_o;
  logic store_done_valid_o;
  logic err_valid_o;
  logic idle_o;
  logic [5:0] store_count_o;

  spw_lsu dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .mem_valid_i         (mem_valid_i),
      .mem_ready_o         (mem_ready_o),
      .mem_i               (mem_i),
      .report_valid_o      (report_valid_o),
      .report_o            (report_o),
      .permit_i            (permit_i),
      .discard_i           ({`IID_MASK_W{1'b0}}),
      .tlb_req_valid_o     (tlb_req_valid_o),
      .tlb_req_ready_i     (1'b1),
      .tlb_req_o           (tlb_req_o),
      .tlb_resp_valid_i    (tlb_resp_valid_i),
      .tlb_resp_i          (tlb_resp_i),
      .axi_req_o           (axi_req_o),
      .axi_resp_i          (`LSU_AXI_READY),
      .ldw_count_o         (ldw_count_o),
      .ldw_valid_i         (1'b0),
      .ldw_ready_o         (ldw_ready_o),
      .ldw_i               ({`SEQ_LDW_GRANT_W{1'b0}}),
      .rd_valid_i          (1'b0),
      .rd_ready_o          (rd_ready_o),
      .rd_i                ({`SEQ_LSU_RD_W{1'b0}}),
      .lane_rd_valid_o     (lane_rd_valid_o),
      .lane_rd_o           (),
      .lane_rd_data_valid_i({`NUM_LANES{1'b0}}),
      .lane_rd_data_i      ({(`NUM_LANES * `LSU_LANE_WORD_W) {1'b0}}),
      .lane_wr_valid_o     (lane_wr_valid_o),
      .lane_wr_o           (),
      .lane_report_i       ({(`NUM_LANES * `SEQ_LANE_REPORT_W) {1'b0}}),
      .store_done_valid_o  (store_done_valid_o),
      .store_done_iid_o    (),
      .err_valid_o         (err_valid_o),
      .err_o               (),
      .idle_o              (idle_o),
      .store_count_o       (store_count_o)
  );

  `include "lsu_flops.svh"
  `include "reset_wait.svh"

  // Control outputs, the AXI valids and readies among them
  always @(negedge clk) begin
    if (checking && is_x(
            {mem_ready_o, report_valid_o, tlb_req_valid_o, ldw_ready_o, rd_ready_o, lane_rd_valid_o,
                          lane_wr_valid_o, store_done_valid_o, err_valid_o, idle_o, store_count_o}
        )) begin
      fail("a control output is X");
    end
    if (checking && is_x(axi_req_o & `LSU_AXI_CONTROL_MASK)) fail("an AXI valid or ready is X");
    if (checking && is_x(ldw_count_o)) fail("ldw_count_o is X");
  end

  // Catch the translation report and the read request whichever comes first
  int unsigned reports = 0;
  int unsigned reads = 0;
  logic [`LSU_REPORT_W-1:0] report_seen = '0;
  logic [`LSU_AXI_REQ_W-1:0] read_seen = '0;

  always @(negedge clk) begin
    if (checking && report_valid_o === 1'b1) begin
      reports++;
      report_seen = report_o;
    end
    if (checking && (axi_req_o & `LSU_AXI_AR_VALID) !== '0) begin
      if (reads == 0) read_seen = axi_req_o;
      reads++;
    end
  end

  initial begin
    reset_from_x("reset_lsu");
    repeat (8) @(negedge clk);
    expect_word("idle_o while idle", idle_o, 1);
    expect_word("store_count_o while idle", store_count_o, 0);
    expect_word("tlb_req_valid_o while idle", tlb_req_valid_o, 0);
    expect_word("report_valid_o while idle", report_valid_o, 0);
    expect_word("mem_ready_o while idle", mem_ready_o, 1);

    // Send vle32.v of 16 elements at 0x8000_1000, one page and two 32-byte beats
    permit_i = '1;
    mem_valid_i = 1'b1;
    mem_i = `LSU_VLE32;
    @(negedge clk);
    mem_valid_i = 1'b0;
    `WAIT_FOR(tlb_req_valid_o)
    expect_word("tlb_req_o of the load", tlb_req_o, `LSU_TLB_REQ);

    // Answer the lookup a cycle later with page 0x12345
    @(negedge clk);
    tlb_resp_valid_i = 1'b1;
    tlb_resp_i = `LSU_TLB_RESP;
    @(negedge clk);
    tlb_resp_valid_i = 1'b0;
    repeat (60) @(negedge clk);
    expect_word("translation reports of the load", reports, 1);
    expect_word("report_o of the load", report_seen & `LSU_REPORT_MASK, `LSU_REPORT_CLEAN);
    expect_word("read requests of the load", reads >= 1, 1);
    expect_word("first read address", read_seen & `LSU_AXI_AR_MASK, `LSU_AXI_AR);
    finish("reset_lsu");
  end

endmodule
