// Lane issue and result path of one functional unit port

module spw_lane_fu_port
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
  import spw_lane_pkg::*;
#(
    parameter lane_port_e Port = PORT_FMA,
    parameter int unsigned RbDepth = 8,
    parameter bit MaskResults = 1'b0,
    parameter bit LaneMerge = 1'b0,
    localparam int unsigned NumUnits = NUM_FPU_UNITS,
    localparam int unsigned MaxLatency = port_max_latency(Port)
) (
    input logic clk_i,
    input logic rst_ni,

    // Collector head
    output logic [MaxLatency:0] latency_ready_o,
    input logic pop_i,
    input fu_entry_t head_i,
    input lane_word_t [NUM_OPERANDS-1:0] head_data_i,
    input mask_share_t v0_i,

    // Functional units, sharing the issue register
    output logic [NumUnits-1:0] unit_valid_o,
    output fu_ctrl_t unit_ctrl_o,
    output lane_word_t unit_a_o,
    output lane_word_t unit_a_hi_o,
    output lane_word_t unit_b_o,
    output lane_word_t unit_c_o,
    input logic unit_ready_i,
    input logic [NumUnits-1:0] unit_valid_i,
    input lane_word_t [NumUnits-1:0] unit_result_i,
    input fflags_t [NumUnits-1:0][MAX_SLOTS-1:0] unit_flags_i,
    input slot_mask_t [NumUnits-1:0] unit_bits_i,
    input slot_mask_t [NumUnits-1:0] unit_sat_i,

    // Result buffer head
    output logic wb_valid_o,
    output wb_entry_t wb_o,
    input logic wb_done_i
);

  localparam int unsigned ReservedW = $clog2(RbDepth + 1);
  localparam int unsigned HalfW = LANE_WORD_W / 2;
  localparam int unsigned DueW = $clog2(MaxLatency + 1);

  function automatic unit_sel_t op_unit(input uop_code_t op);
    if (Port == PORT_FPU) begin
      if (op >= uop_code_t'(FPU_DIV)) return unit_sel_t'(FPU_UNIT_FDIV);
      if (op >= uop_code_t'(FPU_CVT_XU_F)) return unit_sel_t'(FPU_UNIT_FCVT);
    end
    return unit_sel_t'(FPU_UNIT_ADD);
  endfunction

  // Mark the latencies of divides, which no other micro-op of the port shares
  function automatic logic [MaxLatency:0] divide_latencies();
    logic [MaxLatency:0] result;
    result = '0;
    for (int op = 0; op < 128; op++) begin
      for (int sew = 0; sew < 4; sew++) begin
        if (port_divide(Port, uop_code_t'(op))) begin
          result[port_latency(Port, uop_code_t'(op), ew_e'(sew))] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  localparam logic [MaxLatency:0] DivideLatencies = divide_latencies();

  logic [ReservedW-1:0] reserved_q;
  logic [DueW-1:0] last_due_q;
  logic [DueW-1:0] divider_wait_q;
  logic [MaxLatency:0] due_q;
  logic issue;
  logic [DueW-1:0] latency;
  logic divide;

  ew_e elem_ew;
  slot_mask_t v0_bits;
  slot_mask_t active;
  logic mask_dst;
  fu_ctrl_t ctrl;
  fu_side_t side;
  lane_word_t operand_a;
  lane_word_t operand_b;

  logic unit_valid_q;
  unit_sel_t unit_q;
  logic divide_q;
  fu_ctrl_t ctrl_q;
  lane_word_t a_q;
  lane_word_t a_hi_q;
  lane_word_t b_q;
  lane_word_t c_q;

  logic side_empty;
  fu_side_t out_side;
  lane_word_t out_data;
  fflags_t [MAX_SLOTS-1:0] out_flags;
  slot_mask_t out_bits;
  slot_mask_t out_sat;
  lane_word_t out_mask;
  wb_entry_t result;
  logic rb_full;
  logic rb_empty;
  logic rb_bypass;
  logic rb_push;
  logic rb_pop;
  wb_entry_t rb_head;
  logic [$clog2(RbDepth+1)-1:0] rb_count;

  // Offer the latencies that may issue
  // A latency is ready when its result leaves after every older one and the buffer has room. The
  // collector pops its head by the bit of the head's latency, which keeps the decode of the head
  // out of the pop path.
  always_comb begin
    for (int unsigned l = 0; l <= MaxLatency; l++) begin
      latency_ready_o[l] = (reserved_q < ReservedW'(RbDepth)) && (DueW'(l) >= last_due_q)
          && !(DivideLatencies[l] && (divider_wait_q != '0));
    end
  end

  assign issue   = pop_i;
  assign latency = DueW'(port_latency(Port, head_i.op, head_i.sew));
  assign divide  = port_divide(Port, head_i.op);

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

    side.unit = op_unit(head_i.op);
    side.vd_word = head_i.vd_word;
    side.mask_dst = mask_dst;
    side.mask_first = mask_dst && head_i.mask_first;
    side.mask_last = mask_dst && head_i.mask_last;
    side.mask_logic = mask_dst && head_i.mask_logic;
    side.mask_offset = 6'(8'(head_i.eg) << (2'd3 - 2'(head_i.sew)));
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
    end else begin
      unit_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      unit_q <= side.unit;
      divide_q <= divide;
      ctrl_q <= ctrl;
      a_q <= operand_a;
      a_hi_q <= head_data_i[OPND_VS2_HI];
      b_q <= operand_b;
      c_q <= head_data_i[OPND_VD];
    end
  end

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit_valid
    assign unit_valid_o[unit] = unit_valid_q && (unit_q == unit_sel_t'(unit));
  end
  assign unit_ctrl_o = ctrl_q;
  assign unit_a_o = a_q;
  assign unit_a_hi_o = a_hi_q;
  assign unit_b_o = b_q;
  assign unit_c_o = c_q;

  // Track when each result leaves, the last one and the divider
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
      last_due_q <= '0;
      divider_wait_q <= '0;
    end else begin
      due_q <= (due_q >> 1) | ((MaxLatency + 1)'(issue) << latency);
      if (issue) begin
        last_due_q <= latency;
      end else if (last_due_q != '0) begin
        last_due_q <= last_due_q - 1'b1;
      end
      if (issue && divide) begin
        divider_wait_q <= latency - 1'b1;
      end else if (divider_wait_q != '0) begin
        divider_wait_q <= divider_wait_q - 1'b1;
      end
    end
  end

  // Side data waits in issue order for its result
  // verilator lint_off PINCONNECTEMPTY
  spw_fifo #(
      .data_t(fu_side_t),
      .Depth (RbDepth)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (issue),
      .data_i (side),
      .full_o (),
      .pop_i  (due_q[0]),
      .data_o (out_side),
      .empty_o(side_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Shape the unit output into a bank write or mask update
  always_comb begin
    out_data  = unit_result_i[out_side.unit];
    out_flags = unit_flags_i[out_side.unit];
    out_bits  = unit_bits_i[out_side.unit];
    out_sat   = unit_sat_i[out_side.unit];
    if (out_side.mask_logic) begin
      out_mask = out_data;
    end else begin
      out_mask = lane_word_t'(out_bits) << out_side.mask_offset;
    end

    result.word = out_side.vd_word;
    result.mask_dst = out_side.mask_dst;
    result.mask_last = out_side.mask_last;
    result.enable = out_side.enable;
    if (!out_side.mask_dst) begin
      result.data = out_side.lane_result ? out_side.lane_data : out_data;
    end else if (out_side.mask_first) begin
      // Fold the old mask word in here, so the accumulator restarts from it
      result.data   = (out_side.old_vd & ~out_side.enable) | (out_mask & out_side.enable);
      result.enable = '1;
    end else begin
      result.data = out_mask;
    end

    result.fflags = '0;
    if (!out_side.lane_result) begin
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        if (out_side.active[k]) begin
          result.fflags |= out_flags[k];
        end
      end
    end
    result.vxsat = |(out_sat & out_side.active);
  end

  // Offer a result to the writeback in the cycle it leaves the unit when the buffer is empty
  assign rb_bypass = rb_empty && due_q[0];
  assign rb_push = due_q[0] && !(rb_bypass && wb_done_i);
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
  unit_results_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    due_q[0] |-> !side_empty && unit_valid_i[out_side.unit]);
  unit_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|unit_valid_i) |-> due_q[0]);
  one_unit_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(unit_valid_i));
  divider_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unit_valid_q && divide_q |-> unit_ready_i);
  latency_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> latency >= DueW'(2) && latency <= DueW'(MaxLatency));
  issue_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> latency_ready_o[latency] && (divide == DivideLatencies[latency]));
  result_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_push |-> !rb_full || rb_pop);
  reserved_covers_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved_q >= ReservedW'(rb_count) && reserved_q <= ReservedW'(RbDepth));
  done_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_done_i |-> wb_valid_o);
`endif

endmodule
