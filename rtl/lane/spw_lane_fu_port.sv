// Lane issue and result path of one functional unit

module spw_lane_fu_port
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
  import spw_lane_pkg::*;
#(
    parameter int unsigned Latency = 2,
    parameter int unsigned RbDepth = Latency + 3,
    parameter bit MaskResults = 1'b0,
    parameter bit LaneMerge = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Collector head
    input logic head_valid_i,
    input fu_entry_t head_i,
    input lane_word_t [NUM_OPERANDS-1:0] head_data_i,
    output logic pop_o,
    input mask_share_t v0_i,

    // Functional unit
    output logic unit_valid_o,
    output fu_ctrl_t unit_ctrl_o,
    output lane_word_t unit_a_o,
    output lane_word_t unit_a_hi_o,
    output lane_word_t unit_b_o,
    output lane_word_t unit_c_o,
    input logic unit_valid_i,
    input lane_word_t unit_result_i,
    input fflags_t [FP_SLOTS-1:0] unit_flags_i,
    input slot_mask_t unit_bits_i,
    input slot_mask_t unit_sat_i,

    // Result buffer head
    output logic wb_valid_o,
    output wb_entry_t wb_o,
    input logic wb_done_i
);

  localparam int unsigned ReservedW = $clog2(RbDepth + 1);
  localparam int unsigned HalfW = LANE_WORD_W / 2;

  if (Latency < 2) begin : g_latency_check
    $error("spw_lane_fu_port needs a unit latency of at least 2");
  end

  logic [ReservedW-1:0] reserved_q;
  logic issue;

  ew_e elem_ew;
  slot_mask_t v0_bits;
  slot_mask_t active;
  logic mask_dst;
  fu_ctrl_t ctrl;
  fu_side_t side;
  lane_word_t operand_a;
  lane_word_t operand_b;

  logic unit_valid_q;
  fu_ctrl_t ctrl_q;
  lane_word_t a_q;
  lane_word_t a_hi_q;
  lane_word_t b_q;
  lane_word_t c_q;
  fu_side_t side_q;
  logic [Latency-1:0] pipe_valid_q;
  fu_side_t pipe_side_q[Latency];

  fu_side_t out_side;
  lane_word_t out_bits;
  wb_entry_t result;
  logic rb_full;
  logic rb_empty;
  logic rb_bypass;
  logic rb_push;
  logic rb_pop;
  wb_entry_t rb_head;
  logic [$clog2(RbDepth+1)-1:0] rb_count;

  // Issue the head against free result buffer space
  assign issue = head_valid_i && (reserved_q < ReservedW'(RbDepth));
  assign pop_o = issue;

  // Active slots and operand packing
  always_comb begin
    elem_ew = elem_width(head_i.sew, head_i.wide_dst);
    v0_bits = v0_slots(v0_i, head_i.eg, elem_ew);
    active  = head_i.body[MAX_SLOTS-1:0];
    if (head_i.masked && !head_i.v0_data) begin
      active &= v0_bits;
    end
    mask_dst  = MaskResults && head_i.mask_dst;

    // Narrow sources of widening ops sit in the low half
    operand_a = head_data_i[OPND_VS2];
    operand_b = head_data_i[OPND_VS1];
    if (head_i.wide_dst) begin
      operand_b = {{HalfW{1'b0}}, operand_b[HalfW*head_i.src_part[0]+:HalfW]};
      if (!head_i.wide_vs2) begin
        operand_a = {{HalfW{1'b0}}, operand_a[HalfW*head_i.src_part[0]+:HalfW]};
      end
    end

    ctrl.op = head_i.op;
    ctrl.sew = head_i.sew;
    ctrl.wide_dst = head_i.wide_dst;
    ctrl.wide_vs2 = head_i.wide_vs2;
    ctrl.narrow = head_i.narrow;
    ctrl.ext_ratio = head_i.ext_ratio;
    ctrl.src_part = head_i.src_part;
    ctrl.eg = head_i.eg;
    ctrl.frm = head_i.frm;
    ctrl.vxrm = head_i.vxrm;
    ctrl.masked = head_i.masked;
    ctrl.v0 = v0_bits;

    side.vd_word = head_i.vd_word;
    side.mask_dst = mask_dst;
    side.mask_first = mask_dst && head_i.mask_first;
    side.mask_last = mask_dst && head_i.mask_last;
    side.mask_logic = mask_dst && head_i.mask_logic;
    side.mask_offset = 6'(7'(head_i.eg) << (2'd3 - 2'(head_i.sew)));
    if (!mask_dst) begin
      side.enable = byte_bits(slot_bytes(active, elem_ew));
    end else if (head_i.mask_logic) begin
      side.enable = head_i.body;
    end else begin
      side.enable = lane_word_t'(active) << side.mask_offset;
    end
    side.old_vd = head_data_i[OPND_VD];
    side.active = active;

    // Merge and move need no arithmetic, so this port does them itself
    side.lane_result = LaneMerge && ((head_i.op == uop_code_t'(FPU_MERGE))
                                  || (head_i.op == uop_code_t'(FPU_MV)));
    side.lane_data = merge_slots(operand_a, operand_b, head_i.masked ? v0_bits : '1, head_i.sew);
  end

  // Issue register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_valid_q <= 1'b0;
      pipe_valid_q <= '0;
    end else begin
      unit_valid_q <= issue;
      pipe_valid_q <= {pipe_valid_q[Latency-2:0], unit_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ctrl_q <= ctrl;
      a_q <= operand_a;
      a_hi_q <= head_data_i[OPND_VS2_HI];
      b_q <= operand_b;
      c_q <= head_data_i[OPND_VD];
      side_q <= side;
    end
  end

  // Side pipeline matching the unit latency
  always_ff @(posedge clk_i) begin
    pipe_side_q[0] <= side_q;
    for (int unsigned stage = 1; stage < Latency; stage++) begin
      pipe_side_q[stage] <= pipe_side_q[stage-1];
    end
  end

  assign unit_valid_o = unit_valid_q;
  assign unit_ctrl_o = ctrl_q;
  assign unit_a_o = a_q;
  assign unit_a_hi_o = a_hi_q;
  assign unit_b_o = b_q;
  assign unit_c_o = c_q;

  // Shape the unit output into a bank write or mask update
  always_comb begin
    out_side = pipe_side_q[Latency-1];
    if (out_side.mask_logic) begin
      out_bits = unit_result_i;
    end else begin
      out_bits = lane_word_t'(unit_bits_i) << out_side.mask_offset;
    end

    result.word = out_side.vd_word;
    result.mask_dst = out_side.mask_dst;
    result.mask_last = out_side.mask_last;
    result.enable = out_side.enable;
    if (!out_side.mask_dst) begin
      result.data = out_side.lane_result ? out_side.lane_data : unit_result_i;
    end else if (out_side.mask_first) begin
      // Fold the old mask word in here, so the accumulator restarts from it
      result.data   = (out_side.old_vd & ~out_side.enable) | (out_bits & out_side.enable);
      result.enable = '1;
    end else begin
      result.data = out_bits;
    end

    result.fflags = '0;
    if (!out_side.lane_result) begin
      for (int unsigned k = 0; k < FP_SLOTS; k++) begin
        if (out_side.active[k]) begin
          result.fflags |= unit_flags_i[k];
        end
      end
    end
    result.vxsat = |(unit_sat_i & out_side.active);
  end

  // Offer a result to the writeback in the cycle it leaves the unit when the buffer is empty
  assign rb_bypass = rb_empty && pipe_valid_q[Latency-1];
  assign rb_push = pipe_valid_q[Latency-1] && !(rb_bypass && wb_done_i);
  assign rb_pop = wb_done_i && !rb_empty;

  spw_fifo #(
      .data_t(wb_entry_t),
      .Depth (RbDepth)
  ) u_result_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (rb_push),
      .data_i (result),
      .full_o (rb_full),
      .pop_i  (rb_pop),
      .data_o (rb_head),
      .empty_o(rb_empty),
      .count_o(rb_count)
  );

  assign wb_valid_o = !rb_empty || rb_bypass;
  assign wb_o = rb_empty ? result : rb_head;

  // Count issued results not yet written back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ReservedW'(issue) - ReservedW'(wb_done_i);
    end
  end

`ifndef SYNTHESIS
  unit_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_valid_i == pipe_valid_q[Latency-1]);
  result_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_push |-> !rb_full || rb_pop);
  reserved_covers_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved_q >= ReservedW'(rb_count) && reserved_q <= ReservedW'(RbDepth));
  done_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_done_i |-> wb_valid_o);
`endif

endmodule
