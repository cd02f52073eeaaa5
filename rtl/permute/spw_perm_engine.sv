// Slides, gathers, compress and mask operations

module spw_perm_engine
  import spw_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Arithmetic fields of the shared instruction struct are not used here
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

    output logic  done_o,
    output logic  scalar_valid_o,
    output xlen_t scalar_o
);

  localparam int unsigned CountW = EG_IDX_W + 1;
  localparam int unsigned EgBytesLog2 = $clog2(EG_BYTES);
  localparam int unsigned ByteOffsetW = $clog2(MAX_EGS * EG_BYTES + 1);
  localparam int unsigned SrcBytes = MAX_EGS * EG_BYTES;
  localparam int unsigned MaskBits = VLEN;
  localparam int unsigned MaskEgs = MaskBits / EG_W;
  localparam int unsigned MaskCountW = $clog2(MaskBits + 1);

  typedef logic [CountW-1:0] count_t;
  typedef logic [ByteOffsetW-1:0] byte_offset_t;

  // Operand segments, read in this order
  typedef enum logic [1:0] {
    SEG_V0  = 2'd0,
    SEG_AUX = 2'd1,
    SEG_SRC = 2'd2,
    SEG_IDX = 2'd3
  } segment_e;

  typedef enum logic [1:0] {
    KIND_SLIDE = 2'd0,
    KIND_ELEMENT = 2'd1,
    KIND_MASK = 2'd2
  } kind_e;

  typedef enum logic [1:0] {
    STATE_IDLE  = 2'd0,
    STATE_RUN   = 2'd1,
    STATE_FLUSH = 2'd2,
    STATE_DRAIN = 2'd3
  } state_e;

  state_e state_q;
  // verilator lint_off UNUSEDSIGNAL
  // Memory and arithmetic fields of the shared instruction struct are not used here
  vinsn_t insn_q;
  // verilator lint_on UNUSEDSIGNAL
  kind_e  kind_q;
  logic   empty;

  // Classify the operation
  function automatic kind_e kind_of(input uop_code_t op);
    unique case (op)
      XLN_SLIDEUP, XLN_SLIDEDOWN, XLN_SLIDE1UP, XLN_SLIDE1DOWN, XLN_FSLIDE1UP, XLN_FSLIDE1DOWN:
      return KIND_SLIDE;
      XLN_MSBF, XLN_MSIF, XLN_MSOF, XLN_CPOP, XLN_FIRST: return KIND_MASK;
      default: return KIND_ELEMENT;
    endcase
  endfunction

  // Layout of an operand
  function automatic layout_e opnd_layout(input logic mask_layout, input ew_e eew);
    return mask_layout ? LAYOUT_MASK : layout_e'({1'b0, eew});
  endfunction

  // Element group of an element at a width
  function automatic eg_idx_t eg_of(input vl_t element, input ew_e ew);
    return eg_idx_t'(element >> (EgBytesLog2 - int'(ew)));
  endfunction

  // Plan the operand reads
  kind_e start_kind;
  logic start_masked;
  logic start_gather_vv;
  word_idx_t [3:0] seg_base;
  count_t [3:0] seg_count;
  count_t src_groups;

  assign start_kind = kind_of(insn_i.op);
  assign empty = (insn_i.vstart >= insn_i.vl);
  assign start_masked = !insn_i.vm && (insn_i.op != XLN_COMPRESS);
  assign start_gather_vv = (insn_i.op == XLN_RGATHER || insn_i.op == XLN_RGATHEREI16)
      && !insn_i.scalar_op;

  always_comb begin
    src_groups = count_t'(WORDS_PER_REG) << insn_i.vs2.emul_log2;
    seg_base[SEG_V0] = '0;
    seg_count[SEG_V0] = start_masked ? count_t'(MaskEgs) : '0;
    seg_base[SEG_AUX] = (insn_i.op == XLN_COMPRESS) ? word_idx_t'({insn_i.vs1.base, 1'b0})
        : word_idx_t'({insn_i.vd.base, 1'b0});
    seg_count[SEG_AUX] = (insn_i.op inside {XLN_COMPRESS, XLN_MSBF, XLN_MSIF, XLN_MSOF}) ?
        count_t'(MaskEgs) : '0;
    seg_base[SEG_SRC] = word_idx_t'({insn_i.vs2.base, 1'b0});
    seg_count[SEG_SRC] = (start_kind == KIND_MASK || insn_i.op == XLN_IOTA) ?
        count_t'(MaskEgs) : src_groups;
    seg_base[SEG_IDX] = word_idx_t'({insn_i.vs1.base, 1'b0}) +
        word_idx_t'(eg_of(insn_i.vstart, insn_i.vs1.eew));
    seg_count[SEG_IDX] = start_gather_vv ? count_t'(eg_of(insn_i.vl - 1'b1, insn_i.vs1.eew)) -
        count_t'(eg_of(insn_i.vstart, insn_i.vs1.eew)) + 1'b1 : '0;
    if (empty) begin
      seg_count = '0;
    end
  end

  logic pop_valid;
  logic [1:0] pop_segment;
  // verilator lint_off UNUSEDSIGNAL
  // Mask and v0 segments hold two groups, so only the low index bit selects them
  count_t pop_index;
  // verilator lint_on UNUSEDSIGNAL
  logic reader_idle;
  logic loader_pop;
  logic index_pop;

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
      SEG_V0, SEG_AUX: head_layout = LAYOUT_MASK;
      SEG_SRC: head_layout = opnd_layout(insn_q.vs2.mask_layout, insn_q.vs2.eew);
      default: head_layout = opnd_layout(insn_q.vs1.mask_layout, insn_q.vs1.eew);
    endcase
  end

  spw_stripe u_stripe (
      .layout_i(head_layout),
      .lanes_i(data_i),
      .eg_o(head_eg)
  );

  // Store buffered operands as they arrive
  logic [MAX_EGS-1:0][EG_W-1:0] src_q;
  logic [MaskEgs-1:0][EG_W-1:0] v0_q;
  logic [MaskEgs-1:0][EG_W-1:0] aux_q;
  count_t src_loaded_q;

  assign loader_pop = pop_valid && data_valid_i && (segment_e'(pop_segment) != SEG_IDX);
  assign data_pop_o = loader_pop || index_pop;

  always_ff @(posedge clk_i) begin
    if (loader_pop) begin
      unique case (segment_e'(pop_segment))
        SEG_V0:  v0_q[pop_index[0]] <= head_eg;
        SEG_AUX: aux_q[pop_index[0]] <= head_eg;
        default: src_q[pop_index[EG_IDX_W-1:0]] <= head_eg;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_loaded_q <= '0;
    end else if (start_i) begin
      src_loaded_q <= '0;
    end else if (loader_pop && segment_e'(pop_segment) == SEG_SRC) begin
      src_loaded_q <= src_loaded_q + 1'b1;
    end
  end

  // Decode the instruction constants
  logic masked;
  vl_t last_element;
  eg_idx_t last_eg;
  count_t src_count;
  byte_offset_t offset_bytes;
  byte_offset_t vlmax_bytes;
  logic slide_down;
  logic insert_first;
  logic insert_last;
  logic [MaskBits-1:0] v0_bits;
  logic [MaskBits-1:0] aux_bits;
  logic [SrcBytes*8-1:0] src_bits;

  assign masked = !insn_q.vm;
  assign last_element = insn_q.vl - 1'b1;
  assign last_eg = eg_of(last_element, insn_q.sew);
  assign src_count = count_t'(WORDS_PER_REG) << insn_q.vs2.emul_log2;
  assign vlmax_bytes = byte_offset_t'(insn_q.vlmax) << insn_q.sew;
  assign slide_down = insn_q.op inside {XLN_SLIDEDOWN, XLN_SLIDE1DOWN, XLN_FSLIDE1DOWN};
  assign insert_first = insn_q.op inside {XLN_SLIDE1UP, XLN_FSLIDE1UP};
  assign insert_last = insn_q.op inside {XLN_SLIDE1DOWN, XLN_FSLIDE1DOWN};
  assign v0_bits = v0_q;
  assign aux_bits = aux_q;
  assign src_bits = src_q;

  // Clamp the offset to VLMAX, which gives the same result and bounds the shifter
  always_comb begin
    if (insert_first || insert_last) begin
      offset_bytes = byte_offset_t'(1) << insn_q.sew;
    end else if (insn_q.scalar >= xlen_t'(insn_q.vlmax)) begin
      offset_bytes = vlmax_bytes;
    end else begin
      offset_bytes = byte_offset_t'(insn_q.scalar) << insn_q.sew;
    end
  end

  // Track the current group and element
  eg_idx_t eg_q;
  vl_t element_q;
  vl_t count_q;

  // Slide one group per cycle
  logic [EG_W-1:0] slide_data;
  logic [EG_BYTES-1:0] slide_in_range;
  logic [EG_W-1:0] slide_eg;
  logic [EG_BYTES-1:0] slide_be;
  logic slide_ready;
  count_t slide_need;

  spw_perm_slide u_slide (
      .src_i         (src_q),
      .eg_i          (eg_q),
      .down_i        (slide_down),
      .offset_bytes_i(offset_bytes),
      .vlmax_bytes_i (vlmax_bytes),
      .data_o        (slide_data),
      .in_range_o    (slide_in_range)
  );

  // Wait until the highest source group the window can touch has arrived
  always_comb begin
    logic [ByteOffsetW+1:0] reach;
    if (slide_down) begin
      reach = (ByteOffsetW + 2)'({eg_q, EgBytesLog2'(0)}) + (ByteOffsetW + 2)'(offset_bytes);
      reach = (reach >> EgBytesLog2) + 1'b1;
    end else begin
      reach = (ByteOffsetW + 2)'(eg_q) + 1'b1;
    end
    slide_need = (reach >= (ByteOffsetW + 2)'(src_count)) ? src_count - 1'b1 : count_t'(reach);
  end

  assign slide_ready = (src_loaded_q > slide_need);

  // Select the v0 bits of the group once, to keep the per-byte select to a few inputs
  logic [EG_BYTES-1:0] group_v0;

  always_comb begin
    group_v0 = '0;
    unique case (insn_q.sew)
      EW8: group_v0 = v0_bits[eg_q*32+:32];
      EW16: group_v0[15:0] = v0_bits[eg_q*16+:16];
      EW32: group_v0[7:0] = v0_bits[eg_q*8+:8];
      default: group_v0[3:0] = v0_bits[eg_q*4+:4];
    endcase
  end

  always_comb begin
    for (int b = 0; b < EG_BYTES; b++) begin
      vl_t  element;
      logic body;
      logic active;
      element = vl_t'({eg_q, EgBytesLog2'(b)}) >> insn_q.sew;
      body = (element >= insn_q.vstart) && (element < insn_q.vl);
      active = !masked || group_v0[b>>insn_q.sew];
      slide_eg[b*8+:8] = slide_in_range[b] ? slide_data[b*8+:8] : 8'h00;
      slide_be[b] = body && active && (slide_down || slide_in_range[b]);
      if ((insert_first && element == '0) || (insert_last && element == last_element)) begin
        slide_eg[b*8+:8] = insn_q.scalar[(b&((1<<insn_q.sew)-1))*8+:8];
        slide_be[b] = body && active;
      end
    end
  end

  // Move gathers, compress and iota one element per cycle
  logic gather;
  logic gather_vv;
  logic element_go;
  logic element_last;
  logic aux_iota_bit;
  logic element_active;
  logic element_write;
  xlen_t index;
  xlen_t element_value;
  vl_t position;
  eg_idx_t position_eg;
  logic [EG_W-1:0] asm_data_q;
  logic [EG_BYTES-1:0] asm_be_q;
  eg_idx_t asm_eg_q;
  logic asm_valid_q;
  logic asm_flush;
  ew_e index_ew;

  assign gather = insn_q.op inside {XLN_RGATHER, XLN_RGATHEREI16};
  assign gather_vv = gather && !insn_q.scalar_op;
  assign index_ew = insn_q.vs1.eew;

  // Read the index of the element from the head group
  always_comb begin
    logic [63:0] shifted;
    logic [EgBytesLog2-1:0] slot_byte;
    slot_byte = EgBytesLog2'(element_q << index_ew);
    shifted   = head_eg[slot_byte[EgBytesLog2-1:3]*64+:64] >> {slot_byte[2:0], 3'b000};
    unique case (index_ew)
      EW8: index = xlen_t'(shifted[7:0]);
      EW16: index = xlen_t'(shifted[15:0]);
      EW32: index = xlen_t'(shifted[31:0]);
      default: index = shifted[63:0];
    endcase
    if (!gather_vv) begin
      index = insn_q.scalar;
    end
  end

  // Fetch one source element by index
  function automatic xlen_t fetch(input logic [SrcBytes*8-1:0] bits,
                                  input logic [$clog2(SrcBytes)-1:0] element, input ew_e ew);
    logic [$clog2(SrcBytes)-1:0] address;
    logic [63:0] word;
    logic [63:0] value;
    address = element << ew;
    word = bits[address[$clog2(SrcBytes)-1:3]*64+:64];
    value = word >> {address[2:0], 3'b000};
    unique case (ew)
      EW8: return xlen_t'(value[7:0]);
      EW16: return xlen_t'(value[15:0]);
      EW32: return xlen_t'(value[31:0]);
      default: return value;
    endcase
  endfunction

  // Decide what the current element writes
  always_comb begin
    element_active = !masked || v0_bits[element_q[8:0]];
    element_value = '0;
    element_write = element_active;
    position = element_q;
    element_go = 1'b0;
    unique case (insn_q.op)
      XLN_COMPRESS: begin
        element_value = fetch(src_bits, element_q[8:0], insn_q.sew);
        element_write = aux_bits[element_q[8:0]];
        position = count_q;
        element_go = (src_loaded_q > count_t'(eg_of(element_q, insn_q.sew)));
      end
      XLN_IOTA: begin
        element_value = xlen_t'(count_q);
        element_go = (src_loaded_q == count_t'(MaskEgs));
      end
      default: begin
        element_value = (index < xlen_t'(insn_q.vlmax)) ? fetch(src_bits, index[8:0], insn_q.sew) :
            '0;
        element_go = (src_loaded_q == src_count) && (!gather_vv
            || (pop_valid && data_valid_i && segment_e'(pop_segment) == SEG_IDX));
      end
    endcase
    position_eg = eg_of(position, insn_q.sew);
    asm_flush   = asm_valid_q && (position_eg != asm_eg_q) && element_write;
    if (insn_q.op != XLN_COMPRESS) begin
      asm_flush = asm_valid_q && (position_eg != asm_eg_q);
    end
    if (asm_flush && !wr_ready_i) begin
      element_go = 1'b0;
    end
    if (state_q != STATE_RUN || kind_q != KIND_ELEMENT) begin
      element_go = 1'b0;
    end
  end

  assign element_last = (element_q == last_element);
  assign aux_iota_bit = src_bits[$clog2(SrcBytes*8)'(element_q[8:0])];

  // Pop an index group after its last element or the last element of all
  always_comb begin
    vl_t index_mask;
    index_mask = (vl_t'(EG_BYTES) >> index_ew) - 1'b1;
    index_pop = element_go && gather_vv && (element_last || ((element_q & index_mask) == index_mask));
  end

  // Place the element in the group being assembled
  logic [EG_W-1:0] place_data;
  logic [EG_BYTES-1:0] place_be;

  always_comb begin
    logic [EgBytesLog2-1:0] slot_byte;
    logic [EG_W-1:0] replicated;
    logic [EG_BYTES-1:0] slot_mask;
    slot_byte = EgBytesLog2'(position << insn_q.sew);
    unique case (insn_q.sew)
      EW8: replicated = {(EG_W / 8) {element_value[7:0]}};
      EW16: replicated = {(EG_W / 16) {element_value[15:0]}};
      EW32: replicated = {(EG_W / 32) {element_value[31:0]}};
      default: replicated = {(EG_W / 64) {element_value[63:0]}};
    endcase
    slot_mask = EG_BYTES'((1 << (1 << insn_q.sew)) - 1) << slot_byte;
    place_be  = element_write ? slot_mask : '0;
    for (int b = 0; b < EG_BYTES; b++) begin
      place_data[b*8+:8] = (place_be[b]) ? replicated[b*8+:8] : 8'h00;
    end
  end

  // Run mask groups once every operand is in
  logic mask_go;
  logic [EG_W-1:0] mask_active;
  logic [EG_W-1:0] mask_result;
  logic [MaskCountW-2:0] mask_count;
  logic mask_first_valid;
  logic [$clog2(EG_W)-1:0] mask_first_index;
  logic mask_found;
  logic found_q;
  logic first_valid_q;
  vl_t first_q;
  logic mask_writes;
  logic out_free;

  assign mask_writes = insn_q.op inside {XLN_MSBF, XLN_MSIF, XLN_MSOF};

  always_comb begin
    for (int j = 0; j < EG_W; j++) begin
      vl_t element;
      element = vl_t'({eg_q[0], 8'(j)});
      mask_active[j] = (element < insn_q.vl) && (!masked || v0_q[eg_q[0]][j]);
    end
  end

  spw_perm_mask_eg u_mask_eg (
      .mask_i       (src_q[eg_q[0]]),
      .active_i     (mask_active),
      .old_i        (aux_q[eg_q[0]]),
      .found_i      (found_q),
      .set_before_i (insn_q.op inside {XLN_MSBF, XLN_MSIF}),
      .set_at_i     (insn_q.op inside {XLN_MSIF, XLN_MSOF}),
      .result_o     (mask_result),
      .count_o      (mask_count),
      .first_valid_o(mask_first_valid),
      .first_index_o(mask_first_index),
      .found_o      (mask_found)
  );

  assign mask_go = (state_q == STATE_RUN) && (kind_q == KIND_MASK)
      && (src_loaded_q == count_t'(MaskEgs)) && (!mask_writes || out_free);

  // Build slide and mask groups into the assembly register
  // A slide or mask group is written from the assembly register in the cycle after it is built,
  // because the buffer selects and the stripe network do not fit in one port path.
  logic slide_go;
  logic group_load;
  logic [EG_W-1:0] group_data;
  logic [EG_BYTES-1:0] group_be;

  assign out_free   = !asm_valid_q || wr_ready_i;
  assign slide_go   = (state_q == STATE_RUN) && (kind_q == KIND_SLIDE) && slide_ready && out_free;
  assign group_load = slide_go || (mask_go && mask_writes);
  assign group_data = (kind_q == KIND_MASK) ? mask_result : slide_eg;
  assign group_be   = (kind_q == KIND_MASK) ? '1 : slide_be;

  // Write the assembled group
  logic [EG_W-1:0] out_be_bits;
  layout_e out_layout;
  lane_word_t [NUM_LANES-1:0] out_lanes;
  lane_word_t [NUM_LANES-1:0] be_lanes;

  always_comb begin
    if (kind_q == KIND_ELEMENT && state_q == STATE_RUN) begin
      wr_valid_o = element_go && asm_flush;
    end else begin
      wr_valid_o = asm_valid_q && wr_ready_i;
    end
    for (int b = 0; b < EG_BYTES; b++) begin
      out_be_bits[b*8+:8] = {8{asm_be_q[b]}};
    end
  end

  assign out_layout = opnd_layout(insn_q.vd.mask_layout, insn_q.vd.eew);

  spw_unstripe u_unstripe_data (
      .layout_i(out_layout),
      .eg_i(asm_data_q),
      .lanes_o(out_lanes)
  );

  spw_unstripe u_unstripe_be (
      .layout_i(out_layout),
      .eg_i(out_be_bits),
      .lanes_o(be_lanes)
  );

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wr_o[lane].iid  = insn_q.iid;
      wr_o[lane].word = word_idx_t'({insn_q.vd.base, 1'b0}) + word_idx_t'(asm_eg_q);
      wr_o[lane].data = out_lanes[lane];
      for (int b = 0; b < LANE_WORD_BYTES; b++) begin
        wr_o[lane].be[b] = (out_layout == LAYOUT_MASK) ? asm_be_q[0] : be_lanes[lane][b*8];
      end
    end
  end

  // Sequence the instruction
  logic run_last;

  always_comb begin
    unique case (kind_q)
      KIND_SLIDE: run_last = slide_go && (eg_q == last_eg);
      KIND_MASK: run_last = mask_go && (eg_q == eg_idx_t'(last_element >> $clog2(EG_W)));
      default: run_last = element_go && element_last;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      insn_q <= '0;
      kind_q <= KIND_SLIDE;
      eg_q <= '0;
      element_q <= '0;
      count_q <= '0;
      asm_valid_q <= 1'b0;
      found_q <= 1'b0;
      first_valid_q <= 1'b0;
      first_q <= '0;
    end else if (start_i) begin
      state_q <= empty ? STATE_DRAIN : STATE_RUN;
      insn_q <= insn_i;
      kind_q <= start_kind;
      eg_q <= (start_kind == KIND_MASK) ? '0 : eg_of(insn_i.vstart, insn_i.sew);
      element_q <= insn_i.vstart;
      count_q <= '0;
      asm_valid_q <= 1'b0;
      found_q <= 1'b0;
      first_valid_q <= 1'b0;
      first_q <= '0;
    end else begin
      unique case (state_q)
        STATE_RUN: begin
          if (slide_go || mask_go) begin
            eg_q <= eg_q + 1'b1;
          end
          if (kind_q != KIND_ELEMENT) begin
            asm_valid_q <= group_load || (asm_valid_q && !wr_ready_i);
          end
          if (mask_go) begin
            count_q <= count_q + vl_t'(mask_count);
            found_q <= mask_found;
            if (mask_first_valid) begin
              first_valid_q <= 1'b1;
              first_q <= vl_t'({eg_q[0], mask_first_index});
            end
          end
          if (element_go) begin
            element_q <= element_q + 1'b1;
            if (insn_q.op == XLN_IOTA && element_active && aux_iota_bit) begin
              count_q <= count_q + 1'b1;
            end
            if (insn_q.op == XLN_COMPRESS && element_write) begin
              count_q <= count_q + 1'b1;
            end
            if (asm_flush || !asm_valid_q) begin
              asm_valid_q <= element_write || (insn_q.op != XLN_COMPRESS);
            end
          end
          if (run_last) begin
            state_q <= STATE_FLUSH;
          end
        end
        STATE_FLUSH: begin
          if (!asm_valid_q || wr_ready_i) begin
            asm_valid_q <= 1'b0;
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
    end
  end

  // Assemble the destination group
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      asm_eg_q   <= '0;
      asm_data_q <= '0;
      asm_be_q   <= '0;
    end else if (group_load) begin
      asm_eg_q   <= eg_q;
      asm_data_q <= group_data;
      asm_be_q   <= group_be;
    end else if (element_go) begin
      if (asm_flush || !asm_valid_q) begin
        asm_eg_q   <= position_eg;
        asm_data_q <= place_data;
        asm_be_q   <= place_be;
      end else begin
        asm_data_q <= asm_data_q | place_data;
        asm_be_q   <= asm_be_q | place_be;
      end
    end
  end

  // Return the scalar of vcpop.m and vfirst.m as the instruction ends
  assign done_o = (state_q == STATE_DRAIN) && reader_idle;
  assign scalar_valid_o = done_o && (insn_q.op inside {XLN_CPOP, XLN_FIRST});
  assign scalar_o = (insn_q.op == XLN_CPOP) ? xlen_t'(count_q)
      : (first_valid_q ? xlen_t'(first_q) : '1);

`ifndef SYNTHESIS
  no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == STATE_IDLE);
  mask_source_single_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && kind_of(
      insn_i.op
  ) == KIND_MASK |-> insn_i.vl <= vl_t'(MaskBits));
`endif

endmodule
