// Instruction ids, reports, permission and discard

module spw_report_queue
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_dispatch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation in program order
    input logic alloc_valid_i,
    input rq_entry_t alloc_i,
    output logic alloc_ready_o,
    output iid_t alloc_iid_o,

    // Core report port
    output logic report_valid_o,
    input logic report_ready_i,
    output report_t report_o,
    input logic flush_i,

    // Results from the units
    input logic mem_report_valid_i,
    input mem_report_t mem_report_i,
    input logic scalar_valid_i,
    input scalar_result_t scalar_i,
    input logic complete_valid_i,
    // The flags of a completion are accrued in the CSR file
    /* verilator lint_off UNUSEDSIGNAL */
    input complete_t complete_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic accrue_valid_o,

    // Window control
    output iid_mask_t permit_o,
    output iid_mask_t discard_o,
    output logic drop_o,
    output logic all_reported_o,
    output logic all_complete_o,
    output logic full_o,

    // Commit of vector state and layout tags
    output logic commit_valid_o,
    output rq_commit_t commit_o,
    output logic tag_commit_valid_o,
    output vreg_t tag_commit_base_o,
    output logic [3:0] tag_commit_regs_o,
    output layout_e tag_commit_layout_o
);

  localparam int unsigned Depth = WINDOW_DEPTH;
  localparam int unsigned PtrW = IID_W + 1;

  typedef logic [PtrW-1:0] ptr_t;

  ptr_t alloc_ptr_q;
  ptr_t report_ptr_q;
  ptr_t free_ptr_q;
  ptr_t commit_ptr_q;
  logic drop_q;
  logic discard_q;

  // Entry control flags
  logic [Depth-1:0] ready_q;
  logic [Depth-1:0] internal_q;
  logic [Depth-1:0] complete_q;
  logic [Depth-1:0] wait_mem_q;
  logic [Depth-1:0] wait_scalar_q;

  // Entry contents, not reset
  rq_entry_t entry_q[Depth];
  report_status_e status_q[Depth];
  logic [5:0] cause_q[Depth];
  xlen_t value_q[Depth];
  logic result_valid_q[Depth];
  vl_t vstart_q[Depth];
  logic trim_q[Depth];
  vl_t new_vl_q[Depth];

  iid_t report_idx;
  iid_t free_idx;
  iid_t commit_idx;
  logic [PtrW-1:0] report_offset;
  logic [PtrW-1:0] alloc_offset;
  logic [PtrW-1:0] commit_offset;
  logic [Depth-1:0] in_window;
  logic head_valid;
  logic skip_internal;
  logic report_fire;
  logic trap_fire;
  logic alloc_fire;
  logic free_fire;
  logic commit_fire;
  logic mem_accept;
  logic scalar_accept;
  logic complete_accept;

  assign report_idx = report_ptr_q[IID_W-1:0];
  assign free_idx = free_ptr_q[IID_W-1:0];
  assign commit_idx = commit_ptr_q[IID_W-1:0];
  assign report_offset = report_ptr_q - free_ptr_q;
  assign alloc_offset = alloc_ptr_q - free_ptr_q;
  assign commit_offset = commit_ptr_q - free_ptr_q;

  // Window membership and permission per iid
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      iid_t distance;
      logic [PtrW-1:0] offset;
      distance = iid_t'(i) - free_idx;
      offset = PtrW'(distance);
      in_window[i] = offset < alloc_offset;
      permit_o[i] = (offset < report_offset)
                    || (offset == report_offset && in_window[i] && !drop_q);
      discard_o[i] = discard_q && in_window[i] && (offset >= report_offset);
    end
  end

  // Report the head entry, skipping internal ones
  assign head_valid = (report_ptr_q != alloc_ptr_q) && !drop_q;
  assign skip_internal = head_valid && internal_q[report_idx];
  assign report_valid_o = head_valid && !internal_q[report_idx] && ready_q[report_idx];
  assign report_fire = report_valid_o && report_ready_i;
  assign trap_fire = report_fire && (status_q[report_idx] != RPT_DONE);

  always_comb begin
    report_o = '0;
    report_o.tag = entry_q[report_idx].tag;
    report_o.status = status_q[report_idx];
    report_o.cause = cause_q[report_idx];
    if (status_q[report_idx] == RPT_MEM_TRAP) begin
      report_o.vstart = vstart_q[report_idx];
    end
    if (status_q[report_idx] != RPT_DONE) begin
      report_o.tval = value_q[report_idx];
    end else if (result_valid_q[report_idx]) begin
      report_o.result_valid = 1'b1;
      report_o.result = value_q[report_idx];
    end
  end

  // Hand the committed state change to the CSR file
  always_comb begin
    commit_valid_o = report_fire;
    commit_o = '0;
    commit_o.vset = entry_q[report_idx].is_vset;
    commit_o.vtype = entry_q[report_idx].vtype;
    commit_o.vl = vl_t'(value_q[report_idx]);
    commit_o.trim = trim_q[report_idx] && (status_q[report_idx] == RPT_DONE);
    commit_o.new_vl = new_vl_q[report_idx];
    if (status_q[report_idx] == RPT_MEM_TRAP) begin
      commit_o.vstart_valid = 1'b1;
      commit_o.vstart = vstart_q[report_idx];
    end else if (status_q[report_idx] == RPT_DONE) begin
      commit_o.vstart_valid = entry_q[report_idx].clears_vstart;
    end
  end

  assign drop_o = drop_q;
  assign all_reported_o = (report_ptr_q == alloc_ptr_q);
  assign all_complete_o = (free_ptr_q == alloc_ptr_q);

  // Allocate, free and commit
  // Reuse the entry being freed in the same cycle. The register stage after allocation costs a
  // cycle before the sequencer sees an iid again, and this wins it back.
  assign full_o = (alloc_offset == PtrW'(Depth)) && !free_fire;
  assign alloc_ready_o = !full_o && !drop_q;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign alloc_iid_o = alloc_ptr_q[IID_W-1:0];
  assign free_fire = (free_ptr_q != report_ptr_q) && complete_q[free_idx];
  assign commit_fire = (commit_ptr_q != alloc_ptr_q)
                       && ((commit_offset < report_offset) || (commit_offset == report_offset
                       && !drop_q));
  assign tag_commit_valid_o = commit_fire && entry_q[commit_idx].dst_valid;
  assign tag_commit_base_o = entry_q[commit_idx].dst_base;
  assign tag_commit_regs_o = entry_q[commit_idx].dst_regs;
  assign tag_commit_layout_o = entry_q[commit_idx].dst_layout;

  // Accept unit results only for entries that wait for them
  assign mem_accept = mem_report_valid_i && wait_mem_q[mem_report_i.iid]
                      && in_window[mem_report_i.iid];
  assign scalar_accept = scalar_valid_i && wait_scalar_q[scalar_i.iid] && in_window[scalar_i.iid];

  // A completion in the cycle of the discard pulse can belong to a discarded entry, so drop it
  assign complete_accept = complete_valid_i && in_window[complete_i.iid]
                           && !complete_q[complete_i.iid] && !discard_o[complete_i.iid];
  assign accrue_valid_o = complete_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      report_ptr_q <= '0;
      free_ptr_q <= '0;
      commit_ptr_q <= '0;
      drop_q <= 1'b0;
      discard_q <= 1'b0;
      ready_q <= '0;
      internal_q <= '0;
      complete_q <= '0;
      wait_mem_q <= '0;
      wait_scalar_q <= '0;
    end else begin
      discard_q <= trap_fire;

      // Enter drop mode on a trap report and leave it on a later flush
      if (trap_fire) begin
        drop_q <= 1'b1;
      end else if (flush_i && drop_q) begin
        drop_q <= 1'b0;
      end

      if (report_fire || skip_internal) begin
        report_ptr_q <= report_ptr_q + 1'b1;
      end

      if (free_fire) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end

      if (commit_fire) begin
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end

      // Give back the iids of discarded entries
      if (discard_q) begin
        alloc_ptr_q <= report_ptr_q;
        wait_mem_q <= wait_mem_q & ~discard_o;
        wait_scalar_q <= wait_scalar_q & ~discard_o;
      end else if (alloc_fire) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        ready_q[alloc_iid_o] <= !alloc_i.wait_mem && !alloc_i.wait_scalar;
        internal_q[alloc_iid_o] <= alloc_i.internal;
        complete_q[alloc_iid_o] <= alloc_i.complete;
        wait_mem_q[alloc_iid_o] <= alloc_i.wait_mem;
        wait_scalar_q[alloc_iid_o] <= alloc_i.wait_scalar;
      end

      if (mem_accept) begin
        ready_q[mem_report_i.iid] <= 1'b1;
        wait_mem_q[mem_report_i.iid] <= 1'b0;
      end

      if (scalar_accept) begin
        ready_q[scalar_i.iid] <= 1'b1;
        wait_scalar_q[scalar_i.iid] <= 1'b0;
      end

      if (complete_accept) begin
        complete_q[complete_i.iid] <= 1'b1;
      end
    end
  end

  // Entry contents
  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      entry_q[alloc_iid_o] <= alloc_i;
      status_q[alloc_iid_o] <= alloc_i.status;
      cause_q[alloc_iid_o] <= (alloc_i.status == RPT_ILLEGAL) ? CAUSE_ILLEGAL_INSN : '0;
      value_q[alloc_iid_o] <= alloc_i.value;
      result_valid_q[alloc_iid_o] <= alloc_i.result_valid;
      trim_q[alloc_iid_o] <= 1'b0;
    end
    if (mem_accept) begin
      status_q[mem_report_i.iid] <= mem_report_i.trap ? RPT_MEM_TRAP : RPT_DONE;
      cause_q[mem_report_i.iid]  <= mem_report_i.trap ? mem_report_i.cause : '0;
      value_q[mem_report_i.iid]  <= mem_report_i.tval;
      vstart_q[mem_report_i.iid] <= mem_report_i.trap ? mem_report_i.vstart : '0;
      trim_q[mem_report_i.iid]   <= mem_report_i.trim;
      new_vl_q[mem_report_i.iid] <= mem_report_i.new_vl;
    end
    if (scalar_accept) begin
      value_q[scalar_i.iid] <= scalar_i.value;
      result_valid_q[scalar_i.iid] <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_offset <= alloc_offset && commit_offset <= alloc_offset);
  commit_before_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_fire |-> commit_offset != '0);
  report_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_valid_o && !report_ready_i |=> report_valid_o && $stable(
      report_o
  ));
  vstart_only_on_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_valid_o && report_o.status != RPT_MEM_TRAP |-> report_o.vstart == '0);
  no_alloc_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !full_o);
  discard_without_permit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (discard_o & permit_o) == '0);
`endif

endmodule
