// Sparwood-VPU top level

module spw_vpu
  import spw_pkg::*;
  import spw_if_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    parameter type axi_req_t = spw_if_pkg::axi_req_t,
    parameter type axi_resp_t = spw_if_pkg::axi_resp_t,
    parameter type tlb_req_t = spw_if_pkg::tlb_req_t,
    parameter type tlb_resp_t = spw_if_pkg::tlb_resp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue
    input  logic   issue_valid_i,
    output logic   issue_ready_o,
    input  issue_t issue_i,

    // Report
    output logic report_valid_o,
    input logic report_ready_i,
    output report_t report_o,

    // Trap acknowledgment
    input logic flush_i,

    // Translation
    output logic tlb_req_valid_o,
    input logic tlb_req_ready_i,
    output tlb_req_t tlb_req_o,
    input logic tlb_resp_valid_i,
    input tlb_resp_t tlb_resp_i,

    // AXI4 manager
    output axi_req_t  axi_req_o,
    input  axi_resp_t axi_resp_i,

    // Drain, store count and error interrupt
    input logic drain_req_i,
    output logic drain_ack_o,
    output logic [5:0] store_count_o,
    output logic err_irq_o
);

  // Reset synchronizer
  logic rst_sync_n;

  spw_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Dispatch to sequencer and LSU
  logic insn_valid;
  logic insn_ready;
  vinsn_t insn;
  logic mem_valid;
  logic mem_ready;
  mem_insn_t mem_insn;
  iid_mask_t permit;
  iid_mask_t discard;

  // Completion and results
  logic complete_valid;
  complete_t complete;
  logic scalar_valid;
  scalar_result_t scalar;
  logic lsu_report_valid;
  mem_report_t lsu_report;
  logic mem_report_valid;
  mem_report_t mem_report;

  // Error record
  err_record_t err_record;
  logic err_clear;
  logic lsu_err_valid;
  err_record_t lsu_err;
  logic lsu_idle;
  logic [5:0] lsu_store_count;
  logic mem_in_dispatch;
  logic [3:0] stores_in_dispatch;

  // Sequencer to lanes
  logic fma_uop_valid;
  uop_t fma_uop;
  logic fpu_uop_valid;
  uop_t fpu_uop;
  logic int_uop_valid;
  uop_t int_uop;
  lane_report_t [NUM_LANES-1:0] lane_report;

  // Sequencer to LSU and permute unit
  ldw_count_t [WINDOW_DEPTH-1:0] ldw_count;
  logic ldw_valid;
  logic ldw_ready;
  ldw_grant_t ldw;
  logic lsu_rd_valid;
  logic lsu_rd_ready;
  lsu_rd_req_t lsu_rd;
  logic store_done_valid;
  iid_t store_done_iid;
  logic xln_valid;
  logic xln_ready;
  vinsn_t xln_insn;
  logic xln_done_valid;
  iid_t xln_done_iid;
  logic [EG_IDX_W:0] xln_done_words;
  spw_fp_pkg::fflags_t xln_done_fflags;

  // LSU lane ports
  logic lane_lsu_rd_valid;
  raw_rd_t lane_lsu_rd;
  logic [NUM_LANES-1:0] lane_lsu_rd_data_valid;
  lane_word_t [NUM_LANES-1:0] lane_lsu_rd_data;
  logic lane_lsu_wr_valid;
  raw_wr_t [NUM_LANES-1:0] lane_lsu_wr;

  // Cross-lane ports
  logic lane_xln_rd_valid;
  raw_rd_t lane_xln_rd;
  logic [NUM_LANES-1:0] lane_xln_rd_data_valid;
  lane_word_t [NUM_LANES-1:0] lane_xln_rd_data;
  logic lane_xln_wr_valid;
  raw_wr_t [NUM_LANES-1:0] lane_xln_wr;

  spw_dispatch u_dispatch (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .issue_valid_i(issue_valid_i),
      .issue_ready_o(issue_ready_o),
      .issue_i(issue_i),
      .report_valid_o(report_valid_o),
      .report_ready_i(report_ready_i),
      .report_o(report_o),
      .flush_i(flush_i),
      .insn_valid_o(insn_valid),
      .insn_ready_i(insn_ready),
      .insn_o(insn),
      .mem_valid_o(mem_valid),
      .mem_ready_i(mem_ready),
      .mem_o(mem_insn),
      .mem_in_dispatch_o(mem_in_dispatch),
      .stores_in_dispatch_o(stores_in_dispatch),
      .mem_report_valid_i(mem_report_valid),
      .mem_report_i(mem_report),
      .complete_valid_i(complete_valid),
      .complete_i(complete),
      .scalar_valid_i(scalar_valid),
      .scalar_i(scalar),
      .permit_o(permit),
      .discard_o(discard),
      .err_record_i(err_record),
      .err_clear_o(err_clear)
  );

  spw_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .insn_valid_i(insn_valid),
      .insn_ready_o(insn_ready),
      .insn_i(insn),
      .permit_i(permit),
      .discard_i(discard),
      .complete_valid_o(complete_valid),
      .complete_o(complete),
      .fma_uop_valid_o(fma_uop_valid),
      .fma_uop_o(fma_uop),
      .fpu_uop_valid_o(fpu_uop_valid),
      .fpu_uop_o(fpu_uop),
      .int_uop_valid_o(int_uop_valid),
      .int_uop_o(int_uop),
      .lane_report_i(lane_report),
      .ldw_count_i(ldw_count),
      .ldw_valid_o(ldw_valid),
      .ldw_ready_i(ldw_ready),
      .ldw_o(ldw),
      .lsu_rd_valid_o(lsu_rd_valid),
      .lsu_rd_ready_i(lsu_rd_ready),
      .lsu_rd_o(lsu_rd),
      .store_done_valid_i(store_done_valid),
      .store_done_iid_i(store_done_iid),
      .xln_valid_o(xln_valid),
      .xln_ready_i(xln_ready),
      .xln_o(xln_insn),
      .xln_done_valid_i(xln_done_valid),
      .xln_done_iid_i(xln_done_iid),
      .xln_done_words_i(xln_done_words),
      .xln_done_fflags_i(xln_done_fflags)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    spw_lane #(
        .LaneId(lane)
    ) u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_sync_n),
        .fma_uop_valid_i(fma_uop_valid),
        .fma_uop_i(fma_uop),
        .fpu_uop_valid_i(fpu_uop_valid),
        .fpu_uop_i(fpu_uop),
        .int_uop_valid_i(int_uop_valid),
        .int_uop_i(int_uop),
        .lsu_rd_valid_i(lane_lsu_rd_valid),
        .lsu_rd_i(lane_lsu_rd),
        .lsu_rd_data_valid_o(lane_lsu_rd_data_valid[lane]),
        .lsu_rd_data_o(lane_lsu_rd_data[lane]),
        .lsu_wr_valid_i(lane_lsu_wr_valid),
        .lsu_wr_i(lane_lsu_wr[lane]),
        .xln_rd_valid_i(lane_xln_rd_valid),
        .xln_rd_i(lane_xln_rd),
        .xln_rd_data_valid_o(lane_xln_rd_data_valid[lane]),
        .xln_rd_data_o(lane_xln_rd_data[lane]),
        .xln_wr_valid_i(lane_xln_wr_valid),
        .xln_wr_i(lane_xln_wr[lane]),
        .report_o(lane_report[lane])
    );
  end

  spw_lsu #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_resp_t(axi_resp_t),
      .tlb_req_t(tlb_req_t),
      .tlb_resp_t(tlb_resp_t)
  ) u_lsu (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .mem_valid_i(mem_valid),
      .mem_ready_o(mem_ready),
      .mem_i(mem_insn),
      .report_valid_o(lsu_report_valid),
      .report_o(lsu_report),
      .permit_i(permit),
      .discard_i(discard),
      .tlb_req_valid_o(tlb_req_valid_o),
      .tlb_req_ready_i(tlb_req_ready_i),
      .tlb_req_o(tlb_req_o),
      .tlb_resp_valid_i(tlb_resp_valid_i),
      .tlb_resp_i(tlb_resp_i),
      .axi_req_o(axi_req_o),
      .axi_resp_i(axi_resp_i),
      .ldw_count_o(ldw_count),
      .ldw_valid_i(ldw_valid),
      .ldw_ready_o(ldw_ready),
      .ldw_i(ldw),
      .rd_valid_i(lsu_rd_valid),
      .rd_ready_o(lsu_rd_ready),
      .rd_i(lsu_rd),
      .lane_rd_valid_o(lane_lsu_rd_valid),
      .lane_rd_o(lane_lsu_rd),
      .lane_rd_data_valid_i(lane_lsu_rd_data_valid),
      .lane_rd_data_i(lane_lsu_rd_data),
      .lane_wr_valid_o(lane_lsu_wr_valid),
      .lane_wr_o(lane_lsu_wr),
      .lane_report_i(lane_report),
      .store_done_valid_o(store_done_valid),
      .store_done_iid_o(store_done_iid),
      .err_valid_o(lsu_err_valid),
      .err_o(lsu_err),
      .idle_o(lsu_idle),
      .store_count_o(lsu_store_count)
  );

  spw_trap_ctrl u_trap_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .lsu_report_valid_i(lsu_report_valid),
      .lsu_report_i(lsu_report),
      .report_valid_o(mem_report_valid),
      .report_o(mem_report),
      .err_valid_i(lsu_err_valid),
      .err_i(lsu_err),
      .err_record_o(err_record),
      .err_clear_i(err_clear),
      .err_irq_o(err_irq_o),
      .lsu_idle_i(lsu_idle),
      .mem_in_dispatch_i(mem_in_dispatch),
      .stores_in_dispatch_i(stores_in_dispatch),
      .drain_req_i(drain_req_i),
      .drain_ack_o(drain_ack_o),
      .store_count_i(lsu_store_count),
      .store_count_o(store_count_o)
  );

  spw_permute_unit u_permute (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .insn_valid_i(xln_valid),
      .insn_ready_o(xln_ready),
      .insn_i(xln_insn),
      .done_valid_o(xln_done_valid),
      .done_iid_o(xln_done_iid),
      .done_words_o(xln_done_words),
      .done_fflags_o(xln_done_fflags),
      .scalar_valid_o(scalar_valid),
      .scalar_o(scalar),
      .lane_rd_valid_o(lane_xln_rd_valid),
      .lane_rd_o(lane_xln_rd),
      .lane_rd_data_valid_i(lane_xln_rd_data_valid),
      .lane_rd_data_i(lane_xln_rd_data),
      .lane_wr_valid_o(lane_xln_wr_valid),
      .lane_wr_o(lane_xln_wr),
      .lane_report_i(lane_report)
  );

endmodule
