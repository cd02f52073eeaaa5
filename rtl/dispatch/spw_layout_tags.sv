// Register layout tags and reshuffle selection

module spw_layout_tags
  import spw_pkg::*;
  import spw_dispatch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Layout needs of the instruction in the tag stage
    input logic req_valid_i,
    // The destination base and size of the request are kept by the report queue
    /* verilator lint_off UNUSEDSIGNAL */
    input layout_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic reshuffle_valid_o,
    output vreg_t reshuffle_reg_o,
    output layout_e reshuffle_from_o,
    output layout_e reshuffle_to_o,
    output layout_table_t spec_tags_o,
    output layout_e dst_layout_o,

    // Speculative updates on send
    input logic reshuffle_sent_i,
    input logic insn_sent_i,

    // Committed updates on write permission
    input logic commit_valid_i,
    input vreg_t commit_base_i,
    input logic [3:0] commit_regs_i,
    input layout_e commit_layout_i,

    // Restore after a discard
    input logic restore_i
);

  layout_table_t spec_q;
  layout_table_t committed_q;
  vreg_mask_t mixed_regs;
  logic mixed;
  vreg_mask_t pending;
  vreg_mask_t commit_mask;

  // Find registers of a uniform group that differ from its first register
  always_comb begin
    for (int unsigned r = 0; r < NUM_VREGS; r++) begin
      mixed_regs[r] = req_i.uniform[r] && (spec_q[r] != spec_q[req_i.uniform_base]);
    end
  end

  assign mixed = |mixed_regs;

  // Mark every register whose tag differs from what the instruction needs
  always_comb begin
    for (int unsigned r = 0; r < NUM_VREGS; r++) begin
      if (req_i.want[r]) begin
        pending[r] = (spec_q[r] != req_i.want_layout[r]);
      end else begin
        pending[r] = req_i.uniform[r] && mixed && (spec_q[r] != req_i.uniform_layout);
      end
    end
    pending &= {NUM_VREGS{req_valid_i}};
  end

  // Pick the lowest pending register
  always_comb begin
    reshuffle_reg_o = '0;
    for (int r = NUM_VREGS - 1; r >= 0; r--) begin
      if (pending[r]) begin
        reshuffle_reg_o = vreg_t'(r);
      end
    end
  end

  assign reshuffle_valid_o = |pending;
  assign reshuffle_from_o = spec_q[reshuffle_reg_o];
  assign reshuffle_to_o = req_i.want[reshuffle_reg_o] ? req_i.want_layout[reshuffle_reg_o] :
                          req_i.uniform_layout;
  assign dst_layout_o = req_i.dst_copy ? spec_q[req_i.uniform_base] : req_i.dst_layout;
  assign spec_tags_o = spec_q;
  assign commit_mask = group_mask(commit_base_i, commit_regs_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '{default: LAYOUT_E8};
      committed_q <= '{default: LAYOUT_E8};
    end else begin
      // Apply sends to the speculative copy
      if (restore_i) begin
        spec_q <= committed_q;
      end else if (reshuffle_sent_i) begin
        spec_q[reshuffle_reg_o] <= reshuffle_to_o;
      end else if (insn_sent_i) begin
        for (int unsigned r = 0; r < NUM_VREGS; r++) begin
          if (req_i.dst[r]) begin
            spec_q[r] <= dst_layout_o;
          end
        end
      end

      // Apply permissions to the committed copy
      if (commit_valid_i) begin
        for (int unsigned r = 0; r < NUM_VREGS; r++) begin
          if (commit_mask[r]) begin
            committed_q[r] <= commit_layout_i;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  one_send :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reshuffle_sent_i && insn_sent_i));
  reshuffle_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reshuffle_sent_i |-> reshuffle_valid_o && reshuffle_from_o != reshuffle_to_o);
  insn_after_reshuffles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insn_sent_i |-> !reshuffle_valid_o);
`endif

endmodule
