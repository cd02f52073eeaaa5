// Reduction combine and ordered sums

module spw_reduce_unit
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_fp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Permute fields of the shared instruction struct are not used here
    input vinsn_t insn_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic rd_valid_o,
    output word_idx_t rd_word_o,
    input logic rd_ready_i,

    input logic data_valid_i,
    input lane_word_t [NUM_LANES-1:0] data_i,
    output logic data_pop_o,

    output logic wr_valid_o,
    output raw_wr_t [NUM_LANES-1:0] wr_o,
    input logic wr_ready_i,

    output logic done_o,
    output fflags_t done_fflags_o
);

  localparam int unsigned CountW = EG_IDX_W + 1;
  localparam int unsigned EgBytesLog2 = $clog2(EG_BYTES);
  localparam int unsigned MaskEgs = VLEN / EG_W;
  localparam int unsigned AccBits = MaskEgs * EG_W;
  localparam int unsigned ChunkW = 64;
  localparam int unsigned AddLatency = FP_ADD_LATENCY;

  typedef logic [CountW-1:0] count_t;

  typedef enum logic [1:0] {
    SEG_V0  = 2'd0,
    SEG_VS1 = 2'd1,
    SEG_OLD = 2'd2,
    SEG_SRC = 2'd3
  } segment_e;

  typedef enum logic [2:0] {
    STATE_IDLE    = 3'd0,
    STATE_LOAD    = 3'd1,
    STATE_TREE    = 3'd2,
    STATE_FINAL   = 3'd3,
    STATE_ORDERED = 3'd4,
    STATE_WRITE   = 3'd5,
    STATE_DRAIN   = 3'd6
  } state_e;

  state_e state_q;
  // verilator lint_off UNUSEDSIGNAL
  // Permute and memory fields of the shared instruction struct are not used here
  vinsn_t insn_q;
  // verilator lint_on UNUSEDSIGNAL

  // Classify the reduction
  function automatic logic is_fp(input uop_code_t op);
    return op >= uop_code_t'(XLN_RED_FUSUM);
  endfunction

  function automatic logic is_ordered(input uop_code_t op);
    return (op == XLN_RED_FOSUM) || (op == XLN_RED_FWOSUM);
  endfunction

  // A masked reduction into v0 keeps v0 in the mask layout, so element 0 is merged bit by bit
  function automatic logic mask_destination(input layout_e dst_layout, input logic vd_mask);
    return (dst_layout == LAYOUT_MASK) || vd_mask;
  endfunction

  function automatic logic is_wide(input uop_code_t op);
    return op inside {XLN_RED_WSUMU, XLN_RED_WSUM, XLN_RED_FWUSUM, XLN_RED_FWOSUM};
  endfunction

  // Plan the operand reads
  logic empty;
  word_idx_t [3:0] seg_base;
  count_t [3:0] seg_count;

  assign empty = (insn_i.vl == '0);

  always_comb begin
    seg_base[SEG_V0] = '0;
    seg_count[SEG_V0] = insn_i.vm ? '0 : count_t'(MaskEgs);
    seg_base[SEG_VS1] = word_idx_t'({insn_i.vs1.base, 1'b0});
    seg_count[SEG_VS1] = count_t'(1);
    seg_base[SEG_OLD] = word_idx_t'({insn_i.vd.base, 1'b0});
    seg_count[SEG_OLD] = mask_destination(insn_i.dst_layout, insn_i.vd.mask_layout) ? count_t'(1) :
        '0;
    seg_base[SEG_SRC] = word_idx_t'({insn_i.vs2.base, 1'b0});
    seg_count[SEG_SRC] = is_ordered(insn_i.op) ?
        count_t'((insn_i.vl - 1'b1) >> (EgBytesLog2 - int'(insn_i.sew))) + 1'b1 : count_t'(MaskEgs);
    if (empty) begin
      seg_count = '0;
    end
  end

  logic pop_valid;
  logic [1:0] pop_segment;
  // verilator lint_off UNUSEDSIGNAL
  // Only the accumulator and v0 segments are indexed, and they hold two groups
  count_t pop_index;
  // verilator lint_on UNUSEDSIGNAL
  logic reader_idle;
  logic loader_pop;
  logic element_pop;

  spw_perm_reader #(
      .NumSegments(4)
  ) u_reader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .base_i       (seg_base),
      .count_i      (seg_count),
      .rd_valid_o   (rd_valid_o),
      .rd_word_o    (rd_word_o),
      .rd_ready_i   (rd_ready_i),
      .pop_i        (data_pop_o),
      .pop_valid_o  (pop_valid),
      .pop_segment_o(pop_segment),
      .pop_index_o  (pop_index),
      .idle_o       (reader_idle)
  );

  // Convert the head group to element order
  layout_e head_layout;
  logic [EG_W-1:0] head_eg;

  always_comb begin
    unique case (segment_e'(pop_segment))
      SEG_V0, SEG_OLD: head_layout = LAYOUT_MASK;
      SEG_VS1: head_layout = layout_e'({1'b0, insn_q.vs1.eew});
      default: head_layout = layout_e'({1'b0, insn_q.sew});
    endcase
  end

  spw_stripe u_stripe (
      .layout_i(head_layout),
      .lanes_i(data_i),
      .eg_o(head_eg)
  );

  // Keep v0, vs1[0] and the accumulator words
  logic [MaskEgs-1:0][EG_W-1:0] v0_q;
  logic [63:0] vs1_q;
  logic [EG_W-1:0] old_q;
  logic [AccBits-1:0] values_q;

  assign loader_pop = pop_valid && data_valid_i
      && (segment_e'(pop_segment) != SEG_SRC || !is_ordered(
      insn_q.op
  ));
  assign data_pop_o = loader_pop || element_pop;

  // Derive the accumulator geometry
  ew_e acc_ew;
  logic [3:0] slots;
  logic [6:0] value_count;
  logic [63:0] acc_mask;
  fp_fmt_e acc_fmt;

  always_comb begin
    acc_ew = is_wide(insn_q.op) ? ew_e'(insn_q.sew + 1'b1) : insn_q.sew;
    slots = 4'd8 >> acc_ew;
    value_count = 7'(8) * 7'(slots);
    acc_mask = (acc_ew == EW64) ? '1 : (64'd1 << (8 << acc_ew)) - 1'b1;
    unique case (acc_ew)
      EW16: acc_fmt = FMT_F16;
      EW32: acc_fmt = FMT_F32;
      default: acc_fmt = FMT_F64;
    endcase
  end

  // Check for any active element
  logic any_active;

  always_comb begin
    logic [AccBits-1:0] v0_bits;
    v0_bits = v0_q;
    any_active = 1'b0;
    for (int i = 0; i < AccBits; i++) begin
      if (vl_t'(i) < insn_q.vl && (insn_q.vm || v0_bits[i])) begin
        any_active = 1'b1;
      end
    end
  end

  // Split the values of a level into even and odd operands
  logic [6:0] level_count_q;
  logic [AccBits/2-1:0] even_values;
  logic [AccBits/2-1:0] odd_values;

  always_comb begin
    even_values = '0;
    odd_values  = '0;
    unique case (acc_ew)
      EW8: begin
        for (int j = 0; j < AccBits / 16; j++) begin
          even_values[j*8+:8] = values_q[2*j*8+:8];
          odd_values[j*8+:8]  = values_q[(2*j+1)*8+:8];
        end
      end
      EW16: begin
        for (int j = 0; j < AccBits / 32; j++) begin
          even_values[j*16+:16] = values_q[2*j*16+:16];
          odd_values[j*16+:16]  = values_q[(2*j+1)*16+:16];
        end
      end
      EW32: begin
        for (int j = 0; j < AccBits / 64; j++) begin
          even_values[j*32+:32] = values_q[2*j*32+:32];
          odd_values[j*32+:32]  = values_q[(2*j+1)*32+:32];
        end
      end
      default: begin
        for (int j = 0; j < AccBits / 128; j++) begin
          even_values[j*64+:64] = values_q[2*j*64+:64];
          odd_values[j*64+:64]  = values_q[(2*j+1)*64+:64];
        end
      end
    endcase
  end

  // Issue one chunk of a level per cycle, then wait for the level to drain
  logic [2:0] chunk_q;
  logic [2:0] chunk_total;
  logic [2:0] outstanding_q;
  logic [5:0] level_ops;
  logic tree_issue;
  logic final_issue;
  logic ordered_issue;
  logic op_valid;
  logic [63:0] op_a;
  logic [63:0] op_b;
  logic result_valid;
  logic [63:0] result;
  fflags_t [3:0] fp_flags;
  logic [2:0] result_chunk;
  logic [2:0][2:0] chunk_pipe_q;
  logic [5:0] result_ops_q;

  assign level_ops = 6'(level_count_q >> 1);
  assign chunk_total = (level_ops <= 6'(slots)) ? 3'd1
      : 3'((12'(level_ops) * 12'(8 << acc_ew)) >> 6);
  assign tree_issue = (state_q == STATE_TREE) && any_active && (chunk_q != chunk_total)
      && (level_count_q > 7'd1);

  // Stream the ordered sum one element at a time
  vl_t element_q;
  logic waiting_q;
  logic [63:0] element_value;
  logic element_active;
  logic element_last;
  logic element_end_of_group;
  logic element_ready;
  logic element_advance;
  logic [63:0] acc_q;
  fflags_t flags_q;

  always_comb begin
    logic [63:0] shifted;
    logic [EgBytesLog2-1:0] slot_byte;
    logic [AccBits-1:0] v0_bits;
    v0_bits   = v0_q;
    slot_byte = EgBytesLog2'(element_q << insn_q.sew);
    shifted   = head_eg[slot_byte[EgBytesLog2-1:3]*64+:64] >> {slot_byte[2:0], 3'b000};
    unique case (insn_q.sew)
      EW16: element_value = 64'(shifted[15:0]);
      EW32: element_value = 64'(shifted[31:0]);
      default: element_value = shifted[63:0];
    endcase
    element_active = insn_q.vm || v0_bits[element_q[8:0]];
    element_last = (element_q == insn_q.vl - 1'b1);
    element_end_of_group = element_last
        || ((element_q & ((vl_t'(EG_BYTES) >> insn_q.sew) - 1'b1))
            == ((vl_t'(EG_BYTES) >> insn_q.sew) - 1'b1));
    element_ready = (state_q == STATE_ORDERED) && pop_valid && data_valid_i
        && segment_e'(pop_segment) == SEG_SRC;
  end

  assign ordered_issue = element_ready && !waiting_q && element_active;
  assign final_issue   = (state_q == STATE_FINAL) && (outstanding_q == '0) && !waiting_q;

  // Drive the shared operand bus
  always_comb begin
    op_valid = tree_issue || final_issue || ordered_issue;
    op_a = even_values[chunk_q*ChunkW+:ChunkW];
    op_b = odd_values[chunk_q*ChunkW+:ChunkW];
    if (final_issue) begin
      op_a = vs1_q;
      op_b = values_q[63:0];
    end else if (state_q == STATE_ORDERED) begin
      op_a = acc_q;
      op_b = element_value;
    end
  end

  // Combine in the FP adder or the integer ALU
  logic fp_valid;
  logic [63:0] fp_result;
  logic int_valid;
  logic [63:0] int_result;
  fpu_op_e fp_op;

  always_comb begin
    unique case (insn_q.op)
      XLN_RED_FMIN: fp_op = FPU_MIN;
      XLN_RED_FMAX: fp_op = FPU_MAX;
      default: fp_op = FPU_ADD;
    endcase
  end

  spw_fp_add_unit u_fp_add (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(op_valid && is_fp(insn_q.op)),
      .op_i(fp_op),
      .fmt_i((state_q == STATE_ORDERED && is_wide(insn_q.op)) ? fp_fmt_e'(insn_q.sew) : acc_fmt),
      .wide_dst_i(state_q == STATE_ORDERED && is_wide(insn_q.op)),
      .wide_vs2_i(state_q == STATE_ORDERED && is_wide(insn_q.op)),
      .a_i(op_a),
      .b_i(op_b),
      .rm_i(insn_q.frm),
      .valid_o(fp_valid),
      .result_o(fp_result),
      .flags_o(fp_flags),
      // Compare results are not used by reductions
      // verilator lint_off PINCONNECTEMPTY
      .cmp_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  spw_reduce_int_alu u_int_alu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (op_valid && !is_fp(insn_q.op)),
      .op_i    (xlane_op_e'(insn_q.op)),
      .ew_i    (acc_ew),
      .a_i     (op_a),
      .b_i     (op_b),
      .valid_o (int_valid),
      .result_o(int_result)
  );

  assign result_valid = fp_valid || int_valid;
  assign result = is_fp(insn_q.op) ? fp_result : int_result;
  assign result_chunk = chunk_pipe_q[AddLatency-1];

  // Store the loaded operands and the results of each level
  always_ff @(posedge clk_i) begin
    if (loader_pop) begin
      unique case (segment_e'(pop_segment))
        SEG_V0:  v0_q[pop_index[0]] <= head_eg;
        SEG_VS1: vs1_q <= head_eg[63:0];
        SEG_OLD: old_q <= head_eg;
        default: values_q[pop_index[0]*EG_W+:EG_W] <= data_i;
      endcase
    end else if (state_q == STATE_TREE && result_valid) begin
      values_q[result_chunk*ChunkW+:ChunkW] <= result;
    end
  end

  // Gather the flags of the slots that hold a real operation
  fflags_t result_flags;

  always_comb begin
    result_flags = '0;
    for (int s = 0; s < 4; s++) begin
      if (is_fp(
              insn_q.op
          ) && 6'(s) < 6'(slots) && (6'(result_chunk) * 6'(slots) + 6'(s)) < result_ops_q) begin
        result_flags = result_flags | fp_flags[s];
      end
    end
  end

  // Sequence the reduction
  logic [EG_W-1:0] write_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      insn_q <= '0;
      level_count_q <= '0;
      chunk_q <= '0;
      outstanding_q <= '0;
      chunk_pipe_q <= '0;
      result_ops_q <= '0;
      element_q <= '0;
      waiting_q <= 1'b0;
      acc_q <= '0;
      flags_q <= '0;
    end else if (start_i) begin
      state_q <= empty ? STATE_DRAIN : is_ordered(insn_i.op) ? STATE_ORDERED : STATE_LOAD;
      insn_q <= insn_i;
      chunk_q <= '0;
      outstanding_q <= '0;
      element_q <= '0;
      waiting_q <= 1'b0;
      flags_q <= '0;
    end else begin
      chunk_pipe_q  <= {chunk_pipe_q[1:0], chunk_q};
      outstanding_q <= outstanding_q + 3'(op_valid) - 3'(result_valid);
      if (tree_issue) begin
        chunk_q <= chunk_q + 1'b1;
      end
      if (result_valid) begin
        flags_q <= flags_q | result_flags;
      end
      unique case (state_q)
        STATE_LOAD: begin
          if (reader_idle) begin
            state_q <= STATE_TREE;
            level_count_q <= value_count;
            result_ops_q <= 6'(value_count >> 1);
          end
        end
        STATE_TREE: begin
          if (!any_active) begin
            state_q <= STATE_WRITE;
          end else if (level_count_q == 7'd1) begin
            state_q <= STATE_FINAL;
            result_ops_q <= 6'd1;
          end else if (chunk_q == chunk_total && outstanding_q == '0 && !op_valid) begin
            level_count_q <= level_count_q >> 1;
            result_ops_q <= 6'(level_count_q >> 2);
            chunk_q <= '0;
          end
        end
        STATE_FINAL: begin
          if (final_issue) begin
            waiting_q <= 1'b1;
            chunk_q   <= '0;
          end
          if (result_valid) begin
            acc_q <= result;
            waiting_q <= 1'b0;
            state_q <= STATE_WRITE;
          end
        end
        STATE_ORDERED: begin
          result_ops_q <= 6'd1;
          if (ordered_issue) begin
            waiting_q <= 1'b1;
          end
          if (result_valid) begin
            acc_q <= result;
            waiting_q <= 1'b0;
          end
          if (element_advance) begin
            element_q <= element_q + 1'b1;
          end
          if (element_advance && element_last) begin
            state_q <= STATE_WRITE;
          end
        end
        STATE_WRITE: begin
          if (wr_ready_i) begin
            state_q <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (reader_idle) begin
            state_q <= STATE_IDLE;
          end
        end
        default: ;
      endcase
      if (loader_pop && segment_e'(pop_segment) == SEG_VS1) begin
        acc_q <= head_eg[63:0];
      end
    end
  end

  // Leave the element once it is skipped or its sum has returned
  assign element_advance = element_ready
      && ((!waiting_q && !element_active) || (waiting_q && result_valid));
  assign element_pop = element_advance && element_end_of_group;

  // Write element 0 of vd
  logic [EG_W-1:0] merged;
  lane_word_t [NUM_LANES-1:0] merged_lanes;

  always_comb begin
    write_data = '0;
    write_data[63:0] = (any_active || is_ordered(insn_q.op)) ? acc_q : vs1_q;
    write_data[63:0] = write_data[63:0] & acc_mask;
    merged = (old_q & ~EG_W'(acc_mask)) | write_data;
  end

  spw_unstripe u_unstripe (
      .layout_i(LAYOUT_MASK),
      .eg_i(merged),
      .lanes_o(merged_lanes)
  );

  assign wr_valid_o = (state_q == STATE_WRITE) && wr_ready_i;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wr_o[lane].iid  = insn_q.iid;
      wr_o[lane].word = word_idx_t'({insn_q.vd.base, 1'b0});
      if (mask_destination(insn_q.dst_layout, insn_q.vd.mask_layout)) begin
        wr_o[lane].data = merged_lanes[lane];
        wr_o[lane].be   = '1;
      end else begin
        wr_o[lane].data = write_data[lane*64+:64];
        wr_o[lane].be   = (lane == 0) ? lane_be_t'((16'd1 << (1 << acc_ew)) - 1'b1) : '0;
      end
    end
  end

  assign done_o = (state_q == STATE_DRAIN) && reader_idle;
  assign done_fflags_o = flags_q;

`ifndef SYNTHESIS
  no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == STATE_IDLE);
  results_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> outstanding_q != '0);
`endif

endmodule
