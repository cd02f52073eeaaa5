// Dispatch and CSRs

module spw_dispatch
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_fp_pkg::*;
  import spw_isa_pkg::*;
  import spw_dispatch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core issue and report
    input logic issue_valid_i,
    output logic issue_ready_o,
    input issue_t issue_i,
    output logic report_valid_o,
    input logic report_ready_i,
    output report_t report_o,
    input logic flush_i,

    // Sequencer and LSU
    output logic insn_valid_o,
    input logic insn_ready_i,
    output vinsn_t insn_o,
    output logic mem_valid_o,
    input logic mem_ready_i,
    output mem_insn_t mem_o,
    output logic mem_in_dispatch_o,
    output logic [3:0] stores_in_dispatch_o,

    // Results
    input logic mem_report_valid_i,
    input mem_report_t mem_report_i,
    input logic complete_valid_i,
    input complete_t complete_i,
    input logic scalar_valid_i,
    input scalar_result_t scalar_i,

    // Window control
    output iid_mask_t permit_o,
    output iid_mask_t discard_o,

    // Error record
    input err_record_t err_record_i,
    output logic err_clear_o
);

  // Issue FIFO, whose head register is the decode stage
  logic issue_ready_q;
  logic issue_push;
  logic head_free;
  logic tail_push;
  logic tail_pop;
  logic tail_full;
  logic tail_empty;
  issue_t tail_head;
  logic [ISSUE_FILL_W-2:0] tail_count;
  logic [ISSUE_FILL_W-1:0] issue_fill;
  logic trap_fire;
  logic drop_next;

  // Decode stage
  logic dec_valid_q;
  issue_t dec_q;
  dec_insn_t decoded;
  logic dec_legal;
  logic dec_supported;
  logic dec_is_system;
  logic dec_move;
  logic csr_go;
  logic issue_fire;

  // Tag stage
  logic exe_valid_q;
  dec_insn_t exe_q;
  logic exe_free;
  logic exe_fire;
  logic exe_seq;
  logic send_copy;
  logic send_reshuffle;
  logic send_fold;
  logic send_insn;
  logic tag_send;
  send_entry_t send_entry;

  // Register stage to the sequencer and LSU
  logic send_push;
  logic send_pop;
  logic send_full;
  logic send_empty;
  send_entry_t send_head;
  logic [SEND_FILL_W-1:0] send_count;

  // Reduction folds and fault-only-first loads
  logic fold_valid;
  logic fold_sent_q;
  logic acc_sel_q;
  logic exe_fof;
  logic fof_wait_q;

  // Copies into scratch registers
  logic [COPY_COUNT_W-1:0] copy_sent_q;
  logic copy_valid;
  logic copy_slot;
  logic [COPY_COUNT_W-1:0] copy_index;
  vreg_t copy_reg;
  preg_t copy_scratch;
  copy_req_t copy;

  // Speculative and CSR state
  vtype_t spec_vtype;
  vl_t spec_vl;
  vl_t spec_vstart;
  rm_e frm;
  logic [1:0] vxrm;
  csr_access_t csr_access;
  logic csr_legal;
  logic csr_waits_complete;
  xlen_t csr_rdata;

  // Report queue
  logic alloc_valid;
  rq_entry_t alloc_entry;
  logic alloc_ready;
  iid_t alloc_iid;
  logic accrue_valid;
  logic drop;
  logic all_reported;
  logic all_complete;
  logic queue_full;
  logic commit_valid;
  rq_commit_t commit;
  logic tag_commit_valid;
  vreg_t tag_commit_base;
  logic [3:0] tag_commit_regs;
  layout_e tag_commit_layout;

  // Layout tags
  logic reshuffle_valid;
  vreg_t reshuffle_reg;
  layout_e reshuffle_from;
  layout_e reshuffle_to;
  layout_table_t spec_tags;
  layout_e dst_layout;

  // Raise ready from the fill one cycle ahead. The last entry stays in reserve for the
  // instruction accepted in the cycle ready falls, so decode never enters this path.
  assign trap_fire  = report_valid_o && report_ready_i && (report_o.status != RPT_DONE);
  assign drop_next  = trap_fire || (drop && !flush_i);
  assign issue_fill = ISSUE_FILL_W'(dec_valid_q) + ISSUE_FILL_W'(tail_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ready_q <= 1'b0;
    end else begin
      issue_ready_q <= drop_next || (issue_fill <= ISSUE_FILL_W'(ISSUE_DEPTH - 2));
    end
  end

  assign issue_ready_o = issue_ready_q;
  assign issue_fire = issue_valid_i && issue_ready_o;

  // Accept into decode directly when the head frees and nothing waits, else into the tail.
  // Instructions behind a trap are accepted and dropped.
  assign issue_push = issue_fire && !drop;
  assign head_free = !dec_valid_q || dec_move;
  assign tail_pop = head_free && !tail_empty;
  assign tail_push = issue_push && !(head_free && tail_empty);

  spw_fifo #(
      .data_t(issue_t),
      .Depth (ISSUE_DEPTH - 1)
  ) u_issue_tail (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(drop),
      .push_i (tail_push),
      .data_i (issue_i),
      .full_o (tail_full),
      .pop_i  (tail_pop),
      .data_o (tail_head),
      .empty_o(tail_empty),
      .count_o(tail_count)
  );

  spw_decode_stage u_decode_stage (
      .issue_i(dec_q),
      .vtype_i(spec_vtype),
      .vl_i(spec_vl),
      .vstart_i(spec_vstart),
      .frm_i(frm),
      .vxrm_i(vxrm),
      .csr_o(csr_access),
      .csr_legal_i(csr_legal),
      .csr_rdata_i(csr_rdata),
      .legal_o(dec_legal),
      .supported_o(dec_supported),
      .decoded_o(decoded)
  );

  // Hold a CSR access until every older instruction is reported, or completed for flags.
  // Illegal SYSTEM instructions wait as well, which keeps the full decode off the issue_ready_o path.
  assign dec_is_system = (dec_q.insn[6:0] == OPC_SYSTEM);
  assign csr_go = !exe_valid_q && all_reported && (!csr_waits_complete || all_complete);
  assign dec_move = dec_valid_q && !drop && exe_free && (!dec_is_system || csr_go)
      && !exe_fof && !(fof_wait_q && !all_reported);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else if (drop) begin
      dec_valid_q <= 1'b0;
    end else if (head_free) begin
      dec_valid_q <= !tail_empty || issue_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_free && (!tail_empty || issue_push)) begin
      dec_q <= tail_empty ? issue_i : tail_head;
    end
  end

  spw_csr_file u_csr_file (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .spec_vtype_o(spec_vtype),
      .spec_vl_o(spec_vl),
      .spec_vstart_o(spec_vstart),
      .frm_o(frm),
      .vxrm_o(vxrm),
      .decode_update_i(dec_move && (decoded.kind == KIND_SEQ || decoded.kind == KIND_VSET)),
      .decode_vset_i(decoded.kind == KIND_VSET),
      .decode_vtype_i(decoded.new_vtype),
      .decode_vl_i(vl_t'(decoded.result)),
      .csr_i(csr_access),
      .csr_legal_o(csr_legal),
      .csr_waits_complete_o(csr_waits_complete),
      .csr_rdata_o(csr_rdata),
      .csr_exec_i(dec_move && decoded.kind == KIND_CSR),
      .commit_valid_i(commit_valid),
      .commit_vset_i(commit.vset),
      .commit_vtype_i(commit.vtype),
      .commit_vl_i(commit.vl),
      .commit_vstart_valid_i(commit.vstart_valid),
      .commit_vstart_i(commit.vstart),
      .commit_trim_i(commit.trim),
      .commit_new_vl_i(commit.new_vl),
      .restore_i(drop),
      .accrue_valid_i(accrue_valid),
      .accrue_fflags_i(complete_i.fflags),
      .accrue_vxsat_i(complete_i.vxsat),
      .err_record_i(err_record_i),
      .err_clear_o(err_clear_o)
  );

  // Tag stage
  assign exe_seq  = exe_valid_q && (exe_q.kind == KIND_SEQ);
  assign exe_free = !exe_valid_q || exe_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exe_valid_q <= 1'b0;
    end else if (drop) begin
      exe_valid_q <= 1'b0;
    end else if (dec_move) begin
      exe_valid_q <= 1'b1;
    end else if (exe_fire) begin
      exe_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_move) begin
      exe_q <= decoded;
    end
  end

  spw_layout_tags u_layout_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(exe_seq),
      .req_i(exe_q.layout),
      .reshuffle_valid_o(reshuffle_valid),
      .reshuffle_reg_o(reshuffle_reg),
      .reshuffle_from_o(reshuffle_from),
      .reshuffle_to_o(reshuffle_to),
      .spec_tags_o(spec_tags),
      .dst_layout_o(dst_layout),
      .reshuffle_sent_i(send_reshuffle),
      .insn_sent_i(send_insn),
      .commit_valid_i(tag_commit_valid),
      .commit_base_i(tag_commit_base),
      .commit_regs_i(tag_commit_regs),
      .commit_layout_i(tag_commit_layout),
      .restore_i(drop)
  );

  // Count the copies sent for the instruction in the tag stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_sent_q <= '0;
    end else if (drop || exe_fire) begin
      copy_sent_q <= '0;
    end else if (send_copy) begin
      copy_sent_q <= copy_sent_q + 1'b1;
    end
  end

  // Place the fold of a split reduction after the reshuffles, alternating the accumulators
  assign fold_valid = exe_seq && split_reduction(exe_q.vinsn.unit, exe_q.vinsn.op) && !fold_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_sent_q <= 1'b0;
      acc_sel_q   <= 1'b0;
    end else begin
      if (drop || exe_fire) begin
        fold_sent_q <= 1'b0;
      end else if (send_fold) begin
        fold_sent_q <= 1'b1;
      end
      if (send_insn && split_reduction(exe_q.vinsn.unit, exe_q.vinsn.op)) begin
        acc_sel_q <= !acc_sel_q;
      end
    end
  end

  // Hold younger instructions in decode until a fault-only-first load is reported, so that
  // they decode against the trimmed vl
  assign exe_fof = exe_seq && exe_q.is_mem && (exe_q.mem.mode == MEM_FOF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fof_wait_q <= 1'b0;
    end else if (drop) begin
      fof_wait_q <= 1'b0;
    end else if (send_insn && exe_fof) begin
      fof_wait_q <= 1'b1;
    end else if (all_reported) begin
      fof_wait_q <= 1'b0;
    end
  end

  // Walk the registers of slot 0 and then slot 1
  assign copy_valid = exe_seq && (copy_sent_q != exe_q.layout.copy_total);
  assign copy_slot = (copy_sent_q >= COPY_COUNT_W'(exe_q.layout.copy[0].regs));
  assign copy = exe_q.layout.copy[copy_slot];
  assign copy_index = copy_slot ? copy_sent_q - COPY_COUNT_W'(exe_q.layout.copy[0].regs) :
                      copy_sent_q;
  assign copy_reg = copy.base + vreg_t'(copy_index);
  assign copy_scratch = scratch_base(32'(copy_slot)) + preg_t'(copy_index);

  // Stage copies, then in-place reshuffles, then the instruction
  always_comb begin
    send_entry.insn = exe_q.vinsn;
    send_entry.insn.iid = alloc_iid;
    send_entry.insn.src_layout = exe_q.layout.copy[0].valid ? exe_q.layout.copy[0].layout :
                        spec_tags[vreg_t'(exe_q.vinsn.vs2.base)];
    send_entry.insn.dst_layout = dst_layout;
    if (copy_valid) begin
      send_entry.insn = '0;
      send_entry.insn.iid = alloc_iid;
      send_entry.insn.unit = UNIT_XLANE;
      send_entry.insn.op = XLN_RESHUFFLE;
      send_entry.insn.vd.valid = 1'b1;
      send_entry.insn.vd.base = copy_scratch;
      send_entry.insn.vd.eew = ew_e'(copy.layout[1:0]);
      send_entry.insn.vd.mask_layout = (copy.layout == LAYOUT_MASK);
      send_entry.insn.vs2.valid = 1'b1;
      send_entry.insn.vs2.base = preg_t'(copy_reg);
      send_entry.insn.vs2.eew = ew_e'(spec_tags[copy_reg][1:0]);
      send_entry.insn.vs2.mask_layout = (spec_tags[copy_reg] == LAYOUT_MASK);
      send_entry.insn.vm = 1'b1;
      send_entry.insn.sew = ew_e'(copy.layout[1:0]);
      send_entry.insn.vl = (copy.layout == LAYOUT_MASK) ? vl_t'(VLEN) : vl_t'(VLENB) >> copy.layout[1:0];
      send_entry.insn.evl = send_entry.insn.vl;
      send_entry.insn.src_layout = spec_tags[copy_reg];
      send_entry.insn.dst_layout = copy.layout;
    end else if (reshuffle_valid) begin
      send_entry.insn = '0;
      send_entry.insn.iid = alloc_iid;
      send_entry.insn.unit = UNIT_XLANE;
      send_entry.insn.op = XLN_RESHUFFLE;
      send_entry.insn.vd.valid = 1'b1;
      send_entry.insn.vd.base = preg_t'(reshuffle_reg);
      send_entry.insn.vd.eew = ew_e'(reshuffle_to[1:0]);
      send_entry.insn.vd.mask_layout = (reshuffle_to == LAYOUT_MASK);
      send_entry.insn.vs2.valid = 1'b1;
      send_entry.insn.vs2.base = preg_t'(reshuffle_reg);
      send_entry.insn.vs2.eew = ew_e'(reshuffle_from[1:0]);
      send_entry.insn.vs2.mask_layout = (reshuffle_from == LAYOUT_MASK);
      send_entry.insn.vm = 1'b1;
      send_entry.insn.sew = ew_e'(reshuffle_to[1:0]);
      send_entry.insn.vl = (reshuffle_to == LAYOUT_MASK) ? vl_t'(VLEN) : vl_t'(VLENB) >> reshuffle_to[1:0];
      send_entry.insn.evl = send_entry.insn.vl;
      send_entry.insn.src_layout = reshuffle_from;
      send_entry.insn.dst_layout = reshuffle_to;
    end else if (fold_valid) begin
      send_entry.insn = fold_insn(exe_q.vinsn, acc_sel_q);
      send_entry.insn.iid = alloc_iid;
      send_entry.insn.src_layout = LAYOUT_E8;
      send_entry.insn.dst_layout = LAYOUT_E8;
    end else if (split_reduction(exe_q.vinsn.unit, exe_q.vinsn.op)) begin
      send_entry.insn.vs2 = combine_insn(exe_q.vinsn, acc_sel_q).vs2;
    end

    send_entry.is_mem = exe_q.is_mem && !copy_valid && !reshuffle_valid && !fold_valid;
    send_entry.mem = exe_q.mem;
    send_entry.mem.iid = alloc_iid;
    send_entry.mem.data_layout = exe_q.mem.is_store ? spec_tags[exe_q.mem.vd] : dst_layout;
    send_entry.mem.index_layout = spec_tags[exe_q.mem.vs2];
    send_entry.mem.mask_layout = spec_tags[0];
  end

  assign tag_send = exe_seq && alloc_ready && !send_full;
  assign send_copy = tag_send && copy_valid;
  assign send_reshuffle = tag_send && !copy_valid && reshuffle_valid;
  assign send_fold = tag_send && !copy_valid && !reshuffle_valid && fold_valid;
  assign send_insn = tag_send && !copy_valid && !reshuffle_valid && !fold_valid;
  assign exe_fire = exe_valid_q && alloc_ready && (!exe_seq || send_insn);

  // Register stage
  // A memory instruction leaves for the sequencer and the LSU in one cycle, when both are ready.
  assign send_push = send_copy || send_reshuffle || send_fold || send_insn;

  spw_fifo #(
      .data_t(send_entry_t),
      .Depth (SEND_DEPTH)
  ) u_send_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(drop),
      .push_i (send_push),
      .data_i (send_entry),
      .full_o (send_full),
      .pop_i  (send_pop),
      .data_o (send_head),
      .empty_o(send_empty),
      .count_o(send_count)
  );

  assign insn_valid_o = !send_empty && !drop && (!send_head.is_mem || mem_ready_i);
  assign mem_valid_o = !send_empty && !drop && send_head.is_mem && insn_ready_i;
  assign send_pop = insn_valid_o && insn_ready_i;
  assign insn_o = send_head.insn;
  assign mem_o = send_head.mem;

  // Count memory instructions not yet in the LSU
  // The handshake cycle and the issue FIFO go by the major opcode only, which keeps the decoder
  // off this path. An illegal load or store therefore counts until it leaves decode.
  logic push_mem;
  logic push_store;
  logic pop_mem;
  logic pop_store;
  logic [ISSUE_FILL_W-1:0] fifo_mem_q;
  logic [ISSUE_FILL_W-1:0] fifo_store_q;
  logic [SEND_FILL_W-1:0] staged_mem_q;
  logic [SEND_FILL_W-1:0] staged_store_q;
  logic exe_mem;
  logic exe_store;

  assign push_mem = issue_push
      && (issue_i.insn[6:0] == OPC_LOAD_FP || issue_i.insn[6:0] == OPC_STORE_FP);
  assign push_store = issue_push && (issue_i.insn[6:0] == OPC_STORE_FP);
  assign pop_mem = dec_move && (dec_q.insn[6:0] == OPC_LOAD_FP || dec_q.insn[6:0] == OPC_STORE_FP);
  assign pop_store = dec_move && (dec_q.insn[6:0] == OPC_STORE_FP);
  assign exe_mem = exe_seq && exe_q.is_mem;
  assign exe_store = exe_mem && exe_q.mem.is_store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_mem_q <= '0;
      fifo_store_q <= '0;
      staged_mem_q <= '0;
      staged_store_q <= '0;
    end else if (drop) begin
      fifo_mem_q <= '0;
      fifo_store_q <= '0;
      staged_mem_q <= '0;
      staged_store_q <= '0;
    end else begin
      fifo_mem_q <= fifo_mem_q + ISSUE_FILL_W'(push_mem) - ISSUE_FILL_W'(pop_mem);
      fifo_store_q <= fifo_store_q + ISSUE_FILL_W'(push_store) - ISSUE_FILL_W'(pop_store);
      staged_mem_q <= staged_mem_q + SEND_FILL_W'(send_insn && exe_mem)
          - SEND_FILL_W'(mem_valid_o && mem_ready_i);
      staged_store_q <= staged_store_q + SEND_FILL_W'(send_insn && exe_store)
          - SEND_FILL_W'(mem_valid_o && mem_ready_i && mem_o.is_store);
    end
  end

  assign mem_in_dispatch_o = push_mem || (fifo_mem_q != '0) || exe_mem || (staged_mem_q != '0);
  assign stores_in_dispatch_o = 4'(push_store) + 4'(fifo_store_q) + 4'(exe_store)
      + 4'(staged_store_q);

  // Report-queue entry of the instruction, copy or reshuffle being placed. A copy leaves every
  // tag alone, because scratch registers have none.
  always_comb begin
    alloc_entry = '0;
    alloc_entry.tag = exe_q.tag;
    if (send_copy || send_fold) begin
      alloc_entry.internal = 1'b1;
    end else if (send_reshuffle) begin
      alloc_entry.internal   = 1'b1;
      alloc_entry.dst_valid  = 1'b1;
      alloc_entry.dst_base   = reshuffle_reg;
      alloc_entry.dst_regs   = 4'd1;
      alloc_entry.dst_layout = reshuffle_to;
    end else begin
      alloc_entry.status = (exe_q.kind == KIND_ILLEGAL) ? RPT_ILLEGAL : RPT_DONE;
      alloc_entry.wait_mem = exe_seq && exe_q.is_mem;
      alloc_entry.wait_scalar = exe_seq && exe_q.wait_scalar;
      alloc_entry.complete = !exe_seq;
      alloc_entry.is_vset = (exe_q.kind == KIND_VSET);
      alloc_entry.vtype = exe_q.new_vtype;
      alloc_entry.clears_vstart = exe_seq || (exe_q.kind == KIND_VSET);
      alloc_entry.dst_valid = exe_seq && (exe_q.layout.dst != '0);
      alloc_entry.dst_base = exe_q.layout.dst_base;
      alloc_entry.dst_regs = exe_q.layout.dst_regs;
      alloc_entry.dst_layout = dst_layout;
      unique case (exe_q.kind)
        KIND_ILLEGAL: alloc_entry.value = xlen_t'(exe_q.insn);
        KIND_VSET, KIND_CSR: begin
          alloc_entry.value = exe_q.result;
          alloc_entry.result_valid = exe_q.result_valid;
        end
        default: ;
      endcase
    end
  end

  assign alloc_valid = send_copy || send_reshuffle || send_fold || exe_fire;

  spw_report_queue u_report_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(alloc_valid),
      .alloc_i(alloc_entry),
      .alloc_ready_o(alloc_ready),
      .alloc_iid_o(alloc_iid),
      .report_valid_o(report_valid_o),
      .report_ready_i(report_ready_i),
      .report_o(report_o),
      .flush_i(flush_i),
      .mem_report_valid_i(mem_report_valid_i),
      .mem_report_i(mem_report_i),
      .scalar_valid_i(scalar_valid_i),
      .scalar_i(scalar_i),
      .complete_valid_i(complete_valid_i),
      .complete_i(complete_i),
      .accrue_valid_o(accrue_valid),
      .permit_o(permit_o),
      .discard_o(discard_o),
      .drop_o(drop),
      .all_reported_o(all_reported),
      .all_complete_o(all_complete),
      .full_o(queue_full),
      .commit_valid_o(commit_valid),
      .commit_o(commit),
      .tag_commit_valid_o(tag_commit_valid),
      .tag_commit_base_o(tag_commit_base),
      .tag_commit_regs_o(tag_commit_regs),
      .tag_commit_layout_o(tag_commit_layout)
  );

`ifndef SYNTHESIS
  logic released_q;
  iid_mask_t staged_q;

  // Mark the cycles after the first edge out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  // Track the iids held in the register stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (drop) begin
      staged_q <= '0;
    end else begin
      staged_q <= (staged_q | (send_push ? iid_mask_t'(1) << alloc_iid : '0))
          & ~(send_pop ? iid_mask_t'(1) << insn_o.iid : '0);
    end
  end

  if (HELD_MEM_W > 4) begin : g_held_width_check
    $error("stores_in_dispatch_o is too narrow for the stages of dispatch");
  end

  no_issue_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !released_q |-> !issue_ready_o);
  issue_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_fill <= ISSUE_FILL_W'(ISSUE_DEPTH));
  ready_keeps_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_ready_o && !drop |-> issue_fill <= ISSUE_FILL_W'(ISSUE_DEPTH - 1));
  accept_within_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_push |-> issue_fill < ISSUE_FILL_W'(ISSUE_DEPTH));
  head_before_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dec_valid_q |-> tail_empty);
  tail_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_push |-> !tail_full || tail_pop);
  pop_only_by_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_q && !dec_move && !drop
    |=> dec_valid_q && $stable(
      dec_q
  ));
  send_with_iid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_push |-> alloc_valid && alloc_ready);
  window_full_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_full |-> !send_push && !exe_fire);
  send_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_push |-> !send_full);
  staged_not_duplicated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_push |-> !staged_q[alloc_iid]);
  staged_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(staged_q) == 32'(send_count));
  staged_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !send_empty && !drop |-> staged_q[insn_o.iid]);
  staged_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !send_empty && !send_pop && !drop |=> !send_empty && $stable(
      send_head
  ));
  held_counts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stores_in_dispatch_o) <= HELD_MEM_MAX);
  held_stores_are_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stores_in_dispatch_o != '0 |-> mem_in_dispatch_o);
  mem_with_insn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_valid_o && mem_ready_i |-> insn_valid_o && insn_ready_i);
  seq_is_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_valid_q && decoded.kind != KIND_ILLEGAL |-> dec_legal && dec_supported);
  if (SCRATCH_SLOT_REGS < MAX_LMUL) begin : g_scratch_check
    $error("a scratch slot must hold an LMUL=8 group");
  end
  copy_within_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_valid |-> copy.valid && copy_index < COPY_COUNT_W'(copy.regs)
    && copy_index < COPY_COUNT_W'(SCRATCH_SLOT_REGS));
  copy_source_architectural :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_valid |-> 32'(copy.base) + 32'(copy_index) < NUM_VREGS);
  csr_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_move && decoded.kind == KIND_CSR |-> all_reported && !exe_valid_q);
`endif

endmodule
