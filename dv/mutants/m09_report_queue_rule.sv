// Report queue behind the dispatch allocation rule

module m09_report_queue_rule
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_dispatch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input rq_entry_t alloc_i,
    output logic alloc_ready_o,
    output iid_t alloc_iid_o,
    output logic report_valid_o,
    input logic report_ready_i,
    output report_t report_o,
    input logic flush_i,
    input logic mem_report_valid_i,
    input mem_report_t mem_report_i,
    input logic scalar_valid_i,
    input scalar_result_t scalar_i,
    input logic complete_valid_i,
    input complete_t complete_i,
    output logic accrue_valid_o,
    output iid_mask_t permit_o,
    output iid_mask_t discard_o,
    output logic drop_o,
    output logic all_reported_o,
    output logic all_complete_o,
    output logic full_o,
    output logic commit_valid_o,
    output rq_commit_t commit_o,
    output logic tag_commit_valid_o,
    output vreg_t tag_commit_base_o,
    output logic [3:0] tag_commit_regs_o,
    output layout_e tag_commit_layout_o
);

  logic first_q;

  // Mark the first clock edge after reset, at which the dispatch unit never allocates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
    end
  end

  spw_report_queue u_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (alloc_valid_i && !first_q),
      .alloc_i            (alloc_i),
      .alloc_ready_o      (alloc_ready_o),
      .alloc_iid_o        (alloc_iid_o),
      .report_valid_o     (report_valid_o),
      .report_ready_i     (report_ready_i),
      .report_o           (report_o),
      .flush_i            (flush_i),
      .mem_report_valid_i (mem_report_valid_i),
      .mem_report_i       (mem_report_i),
      .scalar_valid_i     (scalar_valid_i),
      .scalar_i           (scalar_i),
      .complete_valid_i   (complete_valid_i),
      .complete_i         (complete_i),
      .accrue_valid_o     (accrue_valid_o),
      .permit_o           (permit_o),
      .discard_o          (discard_o),
      .drop_o             (drop_o),
      .all_reported_o     (all_reported_o),
      .all_complete_o     (all_complete_o),
      .full_o             (full_o),
      .commit_valid_o     (commit_valid_o),
      .commit_o           (commit_o),
      .tag_commit_valid_o (tag_commit_valid_o),
      .tag_commit_base_o  (tag_commit_base_o),
      .tag_commit_regs_o  (tag_commit_regs_o),
      .tag_commit_layout_o(tag_commit_layout_o)
  );

endmodule
