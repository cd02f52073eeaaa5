// Vector lane

module spw_lane
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
  import spw_lane_pkg::*;
#(
    parameter int unsigned LaneId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Functional unit micro-ops
    input logic fma_uop_valid_i,
    input uop_t fma_uop_i,
    input logic fpu_uop_valid_i,
    input uop_t fpu_uop_i,
    input logic int_uop_valid_i,
    input uop_t int_uop_i,

    // Load-store raw ports
    input logic lsu_rd_valid_i,
    input raw_rd_t lsu_rd_i,
    output logic lsu_rd_data_valid_o,
    output lane_word_t lsu_rd_data_o,
    input logic lsu_wr_valid_i,
    input raw_wr_t lsu_wr_i,

    // Cross-lane raw ports
    input logic xln_rd_valid_i,
    input raw_rd_t xln_rd_i,
    output logic xln_rd_data_valid_o,
    output lane_word_t xln_rd_data_o,
    input logic xln_wr_valid_i,
    input raw_wr_t xln_wr_i,

    // Progress reports
    output lane_report_t report_o
);

  localparam logic [1:0] LaneBits = LaneId[1:0];

  // Functional unit ports, also the first collectors and writeback sources
  localparam int unsigned NumFu = 3;
  localparam int unsigned FuFma = 0;
  localparam int unsigned FuFpu = 1;
  localparam int unsigned FuInt = 2;

  // Raw read collectors follow the functional units
  localparam int unsigned NumRaw = 2;
  localparam int unsigned RawLsu = 0;
  localparam int unsigned RawXln = 1;
  localparam int unsigned NumCollectors = NumFu + NumRaw;
  localparam int unsigned NumWbSources = NumFu + NumRaw;

  // Result buffers cover the longest pipelined latency plus the issue register and two spare
  localparam int unsigned FmaRbDepth = FMA_LATENCY + 3;
  localparam int unsigned FpuRbDepth = FCVT_LATENCY + 3;
  localparam int unsigned IntRbDepth = INT_MUL_LATENCY + 3;

  // Longest latency of any functional unit port
  function automatic int unsigned lane_max_latency();
    int unsigned longest;
    longest = 0;
    for (int port = int'(PORT_FMA); port <= int'(PORT_INT); port++) begin
      if (port_max_latency(lane_port_e'(port)) > longest) begin
        longest = port_max_latency(lane_port_e'(port));
      end
    end
    return longest;
  endfunction

  localparam int unsigned MaxLatency = lane_max_latency();

  // ---------------------------------------------------------------------------
  // Input register slice
  // ---------------------------------------------------------------------------

  logic [NumFu-1:0] uop_valid_q;
  uop_t [NumFu-1:0] uop_q;
  logic [NumRaw-1:0] raw_rd_valid_q;
  raw_rd_t [NumRaw-1:0] raw_rd_q;
  logic [NumRaw-1:0] raw_wr_valid_q;
  raw_wr_t [NumRaw-1:0] raw_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_valid_q <= '0;
      raw_rd_valid_q <= '0;
      raw_wr_valid_q <= '0;
    end else begin
      uop_valid_q <= {int_uop_valid_i, fpu_uop_valid_i, fma_uop_valid_i};
      raw_rd_valid_q <= {xln_rd_valid_i, lsu_rd_valid_i};
      raw_wr_valid_q <= {xln_wr_valid_i, lsu_wr_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    uop_q <= {int_uop_i, fpu_uop_i, fma_uop_i};
    raw_rd_q <= {xln_rd_i, lsu_rd_i};
    raw_wr_q <= {xln_wr_i, lsu_wr_i};
  end

  // ---------------------------------------------------------------------------
  // Operand collectors and bank reads
  // ---------------------------------------------------------------------------

  logic [NumCollectors-1:0][NUM_BANKS-1:0] read_req;
  row_t [NumCollectors-1:0][NUM_BANKS-1:0] read_row;
  logic [NumCollectors-1:0][NUM_BANKS-1:0] read_grant;
  logic [NUM_BANKS-1:0][NumCollectors-1:0] bank_req;
  logic [NUM_BANKS-1:0][NumCollectors-1:0] bank_grant;
  logic [NUM_BANKS-1:0] bank_rd_en;
  row_t [NUM_BANKS-1:0] bank_rd_row;
  lane_word_t [NUM_BANKS-1:0] bank_rd_data;
  mask_share_t v0_share;

  // verilator lint_off UNUSEDSIGNAL
  // Ports with shorter latencies leave the upper ready bits unused.
  logic [NumFu-1:0][MaxLatency:0] fu_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumFu-1:0] fu_pop;
  fu_entry_t [NumFu-1:0] fu_head;
  lane_word_t [NumFu-1:0][NUM_OPERANDS-1:0] fu_head_data;

  logic [NumRaw-1:0] raw_pop;
  lane_word_t [NumRaw-1:0] raw_head_data;
  // verilator lint_off UNUSEDSIGNAL
  // Raw read entries carry their request only for waveform debug.
  raw_rd_t [NumRaw-1:0] raw_head;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar fu = 0; fu < NumFu; fu++) begin : g_fu_collector
    // The FMA never narrows, so its entries have no upper vs2 slot
    localparam int unsigned Operands = (fu == FuFma) ? NUM_OPERANDS - 1 : NUM_OPERANDS;
    localparam lane_port_e Port = (fu == FuFma) ? PORT_FMA : (fu == FuFpu) ? PORT_FPU : PORT_INT;
    localparam int unsigned Latencies = port_max_latency(Port) + 1;
    localparam int unsigned LatencyW = $clog2(Latencies);

    fu_entry_t entry;
    logic [LatencyW-1:0] latency;
    lane_word_t [Operands-1:0] head_data;
    // verilator lint_off UNUSEDSIGNAL
    // The FMA collector leaves the upper vs2 slot of these unused.
    logic [NUM_OPERANDS-1:0] need;
    word_idx_t [NUM_OPERANDS-1:0] words;
    lane_word_t [NUM_OPERANDS-1:0] preset;
    // verilator lint_on UNUSEDSIGNAL

    // Decode the micro-op for its collector
    // verilator lint_off UNUSEDSIGNAL
    // The instruction id only travels for debug, the lane never looks at it.
    uop_t uop;
    // verilator lint_on UNUSEDSIGNAL
    assign uop = uop_q[fu];

    always_comb begin
      entry.op = uop.op;
      entry.sew = uop.sew;
      entry.wide_dst = uop.wide_dst;
      entry.wide_vs2 = uop.wide_vs2;
      entry.narrow = uop.narrow;
      entry.ext_ratio = uop.ext_ratio;
      entry.src_part = uop.src_part;
      entry.vd_word = uop.vd_word;
      entry.masked = uop.masked;
      entry.eg = lane_eg_t'(uop.eg);
      entry.frm = uop.frm;
      entry.vxrm = uop.vxrm;
      entry.mask_dst = uop.mask_dst;
      entry.mask_first = uop.mask_first;
      entry.mask_last = uop.mask_last;
      if (fu == FuInt) begin
        entry.mask_logic = (uop.op >= uop_code_t'(INT_MAND)) && (uop.op <= uop_code_t'(INT_MXNOR));
        entry.v0_data = (uop.op == uop_code_t'(INT_ADC)) || (uop.op == uop_code_t'(INT_SBC))
                        || (uop.op == uop_code_t'(INT_MADC)) || (uop.op == uop_code_t'(INT_MSBC))
                        || (uop.op == uop_code_t'(INT_MERGE));
      end else begin
        entry.mask_logic = 1'b0;
        entry.v0_data = (fu == FuFpu) && (uop.op == uop_code_t'(FPU_MERGE));
      end
      entry.body = body_bits(
        lane_eg_t'(uop.eg),
        LaneBits,
        elem_width(
          uop.sew, uop.wide_dst
        ),
        entry.mask_logic,
        uop.vstart,
        uop.vl
      );

      need[OPND_VS1] = uop.rd_vs1 && !uop.scalar_op;
      need[OPND_VS2] = uop.rd_vs2;
      need[OPND_VS2_HI] = uop.rd_vs2 && uop.narrow;
      need[OPND_VD] = uop.rd_vd;
      words[OPND_VS1] = uop.vs1_word;
      words[OPND_VS2] = uop.vs2_word;
      words[OPND_VS2_HI] = uop.vs2_word + 1'b1;
      words[OPND_VD] = uop.vd_word;
      preset = '0;
      if (uop.scalar_op) begin
        preset[OPND_VS1] = replicate(uop.scalar, uop.sew);
      end

      // Tag the entry with its latency, by which the port lets it leave
      latency = LatencyW'(port_latency(Port, uop.op, uop.sew));
    end

    spw_operand_collector #(
        .payload_t(fu_entry_t),
        .NumOperands(Operands),
        .NumClasses(Latencies),
        .Depth(LANE_QUEUE_DEPTH)
    ) u_collector (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_i(uop_valid_q[fu]),
        .push_payload_i(entry),
        .push_class_i(latency),
        .push_need_i(need[Operands-1:0]),
        .push_word_i(words[Operands-1:0]),
        .push_data_i(preset[Operands-1:0]),
        .class_ready_i(fu_ready[fu][Latencies-1:0]),
        .pop_o(fu_pop[fu]),
        .head_payload_o(fu_head[fu]),
        .head_data_o(head_data),
        .req_valid_o(read_req[fu]),
        .req_row_o(read_row[fu]),
        .grant_i(read_grant[fu]),
        .rd_data_i(bank_rd_data)
    );

    assign fu_head_data[fu] = (NUM_OPERANDS * LANE_WORD_W)'(head_data);
  end

  for (genvar raw = 0; raw < NumRaw; raw++) begin : g_raw_collector
    spw_operand_collector #(
        .payload_t(raw_rd_t),
        .NumOperands(1),
        .Depth(LANE_QUEUE_DEPTH)
    ) u_collector (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_i(raw_rd_valid_q[raw]),
        .push_payload_i(raw_rd_q[raw]),
        .push_class_i(1'b0),
        .push_need_i(1'b1),
        .push_word_i(raw_rd_q[raw].word),
        .push_data_i('0),
        .class_ready_i(1'b1),
        .pop_o(raw_pop[raw]),
        .head_payload_o(raw_head[raw]),
        .head_data_o(raw_head_data[raw]),
        .req_valid_o(read_req[NumFu+raw]),
        .req_row_o(read_row[NumFu+raw]),
        .grant_i(read_grant[NumFu+raw]),
        .rd_data_i(bank_rd_data)
    );
  end

  // One read per bank, shared round robin across the collectors
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read_arbiter
    for (genvar c = 0; c < NumCollectors; c++) begin : g_transpose
      assign bank_req[bank][c]   = read_req[c][bank];
      assign read_grant[c][bank] = bank_grant[bank][c];
    end

    spw_lane_arbiter #(
        .NumReq(NumCollectors)
    ) u_arbiter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[bank]),
        .grant_o(bank_grant[bank])
    );

    always_comb begin
      bank_rd_row[bank] = '0;
      for (int unsigned c = 0; c < NumCollectors; c++) begin
        if (bank_grant[bank][c]) begin
          bank_rd_row[bank] = read_row[c][bank];
        end
      end
    end
    assign bank_rd_en[bank] = |bank_req[bank];
  end

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------

  logic [NUM_BANKS-1:0] bank_wr_en;
  row_t [NUM_BANKS-1:0] bank_wr_row;
  lane_word_t [NUM_BANKS-1:0] bank_wr_data;
  lane_be_t [NUM_BANKS-1:0] bank_wr_be;

  spw_lane_vrf u_vrf (
      .clk_i(clk_i),
      .rd_en_i(bank_rd_en),
      .rd_row_i(bank_rd_row),
      .rd_data_o(bank_rd_data),
      .wr_en_i(bank_wr_en),
      .wr_row_i(bank_wr_row),
      .wr_data_i(bank_wr_data),
      .wr_be_i(bank_wr_be),
      .v0_o(v0_share)
  );

  // ---------------------------------------------------------------------------
  // Functional units
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // Only the FPU port steers micro-ops to more than one unit.
  logic [NumFu-1:0][NUM_FPU_UNITS-1:0] unit_valid;
  // verilator lint_on UNUSEDSIGNAL
  fu_ctrl_t [NumFu-1:0] unit_ctrl;
  lane_word_t [NumFu-1:0] unit_a;
  lane_word_t [NumFu-1:0] unit_b;
  lane_word_t [NumFu-1:0] unit_c;
  // verilator lint_off UNUSEDSIGNAL
  // The FMA takes neither the upper narrowing word nor a ready.
  lane_word_t [NumFu-1:0] unit_a_hi;
  logic [NumFu-1:0] unit_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumFu-1:0][NUM_FPU_UNITS-1:0] unit_valid_out;
  lane_word_t [NumFu-1:0][NUM_FPU_UNITS-1:0] unit_result;
  fflags_t [NumFu-1:0][NUM_FPU_UNITS-1:0][MAX_SLOTS-1:0] unit_flags;
  slot_mask_t [NumFu-1:0][NUM_FPU_UNITS-1:0] unit_bits;
  slot_mask_t [NumFu-1:0][NUM_FPU_UNITS-1:0] unit_sat;

  logic [NumFu-1:0] rb_valid;
  wb_entry_t [NumFu-1:0] rb_head;
  logic [NumWbSources-1:0] wb_done;

  for (genvar fu = 0; fu < NumFu; fu++) begin : g_fu_port
    localparam lane_port_e Port = (fu == FuFma) ? PORT_FMA : (fu == FuFpu) ? PORT_FPU : PORT_INT;
    localparam int unsigned Latencies = port_max_latency(Port) + 1;
    localparam int unsigned RbDepth = (fu == FuFma) ? FmaRbDepth
                                    : (fu == FuFpu) ? FpuRbDepth : IntRbDepth;

    spw_lane_fu_port #(
        .Port(Port),
        .RbDepth(RbDepth),
        .MaskResults(fu != FuFma),
        .LaneMerge(fu == FuFpu)
    ) u_port (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .latency_ready_o(fu_ready[fu][Latencies-1:0]),
        .pop_i(fu_pop[fu]),
        .head_i(fu_head[fu]),
        .head_data_i(fu_head_data[fu]),
        .v0_i(v0_share),
        .unit_valid_o(unit_valid[fu]),
        .unit_ctrl_o(unit_ctrl[fu]),
        .unit_a_o(unit_a[fu]),
        .unit_a_hi_o(unit_a_hi[fu]),
        .unit_b_o(unit_b[fu]),
        .unit_c_o(unit_c[fu]),
        .unit_ready_i(unit_ready[fu]),
        .unit_valid_i(unit_valid_out[fu]),
        .unit_result_i(unit_result[fu]),
        .unit_flags_i(unit_flags[fu]),
        .unit_bits_i(unit_bits[fu]),
        .unit_sat_i(unit_sat[fu]),
        .wb_valid_o(rb_valid[fu]),
        .wb_o(rb_head[fu]),
        .wb_done_i(wb_done[fu])
    );

    // Tie off the ready bits above the port's longest latency
    if (Latencies <= MaxLatency) begin : g_tie_ready
      assign fu_ready[fu][MaxLatency:Latencies] = '0;
    end

    // Tie off the unit slots of the single-unit ports
    if (fu != FuFpu) begin : g_tie
      assign unit_valid_out[fu][NUM_FPU_UNITS-1:1] = '0;
      assign unit_result[fu][NUM_FPU_UNITS-1:1] = '0;
      assign unit_flags[fu][NUM_FPU_UNITS-1:1] = '0;
      assign unit_bits[fu][NUM_FPU_UNITS-1:1] = '0;
      assign unit_sat[fu][NUM_FPU_UNITS-1:1] = '0;
    end
  end

  spw_fma_unit u_fma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(unit_valid[FuFma][0]),
      .op_i(fma_op_e'(unit_ctrl[FuFma].op)),
      .fmt_i(fp_fmt_e'(unit_ctrl[FuFma].sew)),
      .wide_dst_i(unit_ctrl[FuFma].wide_dst),
      .a_i(unit_a[FuFma]),
      .b_i(unit_b[FuFma]),
      .c_i(unit_c[FuFma]),
      .rm_i(unit_ctrl[FuFma].frm),
      .valid_o(unit_valid_out[FuFma][0]),
      .result_o(unit_result[FuFma][0]),
      .flags_o(unit_flags[FuFma][0][FP_SLOTS-1:0])
  );

  assign unit_flags[FuFma][0][MAX_SLOTS-1:FP_SLOTS] = '0;
  assign unit_bits[FuFma][0] = '0;
  assign unit_sat[FuFma][0] = '0;
  assign unit_ready[FuFma] = 1'b1;

  // FPU port: adder, converter and divider
  spw_fp_add_unit u_fp_add (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(unit_valid[FuFpu][FPU_UNIT_ADD]),
      .op_i(fpu_op_e'(unit_ctrl[FuFpu].op)),
      .fmt_i(fp_fmt_e'(unit_ctrl[FuFpu].sew)),
      .wide_dst_i(unit_ctrl[FuFpu].wide_dst),
      .wide_vs2_i(unit_ctrl[FuFpu].wide_vs2),
      .a_i(unit_a[FuFpu]),
      .b_i(unit_b[FuFpu]),
      .rm_i(unit_ctrl[FuFpu].frm),
      .valid_o(unit_valid_out[FuFpu][FPU_UNIT_ADD]),
      .result_o(unit_result[FuFpu][FPU_UNIT_ADD]),
      .flags_o(unit_flags[FuFpu][FPU_UNIT_ADD][FP_SLOTS-1:0]),
      .cmp_o(unit_bits[FuFpu][FPU_UNIT_ADD][FP_SLOTS-1:0])
  );

  assign unit_flags[FuFpu][FPU_UNIT_ADD][MAX_SLOTS-1:FP_SLOTS] = '0;
  assign unit_bits[FuFpu][FPU_UNIT_ADD][MAX_SLOTS-1:FP_SLOTS] = '0;
  assign unit_sat[FuFpu][FPU_UNIT_ADD] = '0;

  spw_fcvt_unit u_fcvt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(unit_valid[FuFpu][FPU_UNIT_FCVT]),
      .op_i(fpu_op_e'(unit_ctrl[FuFpu].op)),
      .sew_i(unit_ctrl[FuFpu].sew),
      .wide_dst_i(unit_ctrl[FuFpu].wide_dst),
      .narrow_i(unit_ctrl[FuFpu].narrow),
      .a_i(unit_a[FuFpu]),
      .a_hi_i(unit_a_hi[FuFpu]),
      .rm_i(unit_ctrl[FuFpu].frm),
      .valid_o(unit_valid_out[FuFpu][FPU_UNIT_FCVT]),
      .result_o(unit_result[FuFpu][FPU_UNIT_FCVT]),
      .flags_o(unit_flags[FuFpu][FPU_UNIT_FCVT])
  );

  assign unit_bits[FuFpu][FPU_UNIT_FCVT] = '0;
  assign unit_sat[FuFpu][FPU_UNIT_FCVT]  = '0;

  spw_fdiv_unit u_fdiv (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(unit_valid[FuFpu][FPU_UNIT_FDIV]),
      .ready_o(unit_ready[FuFpu]),
      .op_i(fpu_op_e'(unit_ctrl[FuFpu].op)),
      .fmt_i(fp_fmt_e'(unit_ctrl[FuFpu].sew)),
      .a_i(unit_a[FuFpu]),
      .b_i(unit_b[FuFpu]),
      .rm_i(unit_ctrl[FuFpu].frm),
      .valid_o(unit_valid_out[FuFpu][FPU_UNIT_FDIV]),
      .result_o(unit_result[FuFpu][FPU_UNIT_FDIV]),
      .flags_o(unit_flags[FuFpu][FPU_UNIT_FDIV][FP_SLOTS-1:0])
  );

  assign unit_flags[FuFpu][FPU_UNIT_FDIV][MAX_SLOTS-1:FP_SLOTS] = '0;
  assign unit_bits[FuFpu][FPU_UNIT_FDIV] = '0;
  assign unit_sat[FuFpu][FPU_UNIT_FDIV] = '0;

  spw_int_unit #(
      .LaneId(LaneId)
  ) u_int (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(unit_valid[FuInt][0]),
      .ready_o(unit_ready[FuInt]),
      .op_i(int_op_e'(unit_ctrl[FuInt].op)),
      .sew_i(unit_ctrl[FuInt].sew),
      .wide_dst_i(unit_ctrl[FuInt].wide_dst),
      .wide_vs2_i(unit_ctrl[FuInt].wide_vs2),
      .narrow_i(unit_ctrl[FuInt].narrow),
      .ext_ratio_i(unit_ctrl[FuInt].ext_ratio),
      .src_part_i(unit_ctrl[FuInt].src_part),
      .eg_i(eg_idx_t'(unit_ctrl[FuInt].eg)),
      .masked_i(unit_ctrl[FuInt].masked),
      .v0_i(unit_ctrl[FuInt].v0),
      .a_i(unit_a[FuInt]),
      .a_hi_i(unit_a_hi[FuInt]),
      .b_i(unit_b[FuInt]),
      .c_i(unit_c[FuInt]),
      .vxrm_i(unit_ctrl[FuInt].vxrm),
      .valid_o(unit_valid_out[FuInt][0]),
      .result_o(unit_result[FuInt][0]),
      .mask_o(unit_bits[FuInt][0]),
      .sat_o(unit_sat[FuInt][0])
  );

  assign unit_flags[FuInt][0] = '0;

  // ---------------------------------------------------------------------------
  // Raw writes and writeback
  // ---------------------------------------------------------------------------

  logic [NumRaw-1:0] raw_wr_empty;
  logic [NumRaw-1:0] raw_wr_push;
  logic [NumRaw-1:0] raw_wr_pop;
  raw_wr_t [NumRaw-1:0] raw_wr_head;
  raw_wr_t [NumRaw-1:0] raw_wr_offer;
  logic [NumWbSources-1:0] wb_valid;
  wb_entry_t [NumWbSources-1:0] wb_entry;

  for (genvar raw = 0; raw < NumRaw; raw++) begin : g_raw_write
    // Offer a write straight from the input slice while its queue is empty, and queue it only
    // if its bank is not granted. This saves a cycle on every load write.
    assign raw_wr_offer[raw] = raw_wr_empty[raw] ? raw_wr_q[raw] : raw_wr_head[raw];
    assign raw_wr_push[raw]  = raw_wr_valid_q[raw] && !(raw_wr_empty[raw] && wb_done[NumFu+raw]);
    assign raw_wr_pop[raw]   = wb_done[NumFu+raw] && !raw_wr_empty[raw];

    // verilator lint_off PINCONNECTEMPTY
    // Credits keep the queue from filling, and the FIFO asserts it.
    spw_fifo #(
        .data_t(raw_wr_t),
        .Depth (LANE_QUEUE_DEPTH)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (raw_wr_push[raw]),
        .data_i (raw_wr_q[raw]),
        .full_o (),
        .pop_i  (raw_wr_pop[raw]),
        .data_o (raw_wr_head[raw]),
        .empty_o(raw_wr_empty[raw]),
        .count_o()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign wb_valid[NumFu+raw] = !raw_wr_empty[raw] || raw_wr_valid_q[raw];
    assign wb_entry[NumFu+raw] = '{
            word: raw_wr_offer[raw].word,
            data: raw_wr_offer[raw].data,
            enable: byte_bits(raw_wr_offer[raw].be),
            mask_dst: 1'b0,
            mask_last: 1'b0,
            fflags: '0,
            vxsat: 1'b0
        };
  end

  assign wb_valid[NumFu-1:0] = rb_valid;
  assign wb_entry[NumFu-1:0] = rb_head;

  spw_lane_writeback #(
      .NumSources(NumWbSources)
  ) u_writeback (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(wb_valid),
      .entry_i(wb_entry),
      .done_o(wb_done),
      .wr_en_o(bank_wr_en),
      .wr_row_o(bank_wr_row),
      .wr_data_o(bank_wr_data),
      .wr_be_o(bank_wr_be)
  );

  // ---------------------------------------------------------------------------
  // Output register slice
  // ---------------------------------------------------------------------------

  lane_report_t report;

  always_comb begin
    report = '0;
    report.read_done[PORT_FMA] = fu_pop[FuFma];
    report.read_done[PORT_FPU] = fu_pop[FuFpu];
    report.read_done[PORT_INT] = fu_pop[FuInt];
    report.write_done[PORT_FMA] = wb_done[FuFma];
    report.write_done[PORT_FPU] = wb_done[FuFpu];
    report.write_done[PORT_INT] = wb_done[FuInt];

    // Raw ports pulse both bits for every request
    report.read_done[PORT_LSU_RD] = raw_pop[RawLsu];
    report.write_done[PORT_LSU_RD] = raw_pop[RawLsu];
    report.read_done[PORT_XLN_RD] = raw_pop[RawXln];
    report.write_done[PORT_XLN_RD] = raw_pop[RawXln];
    report.read_done[PORT_LSU_WR] = wb_done[NumFu+RawLsu];
    report.write_done[PORT_LSU_WR] = wb_done[NumFu+RawLsu];
    report.read_done[PORT_XLN_WR] = wb_done[NumFu+RawXln];
    report.write_done[PORT_XLN_WR] = wb_done[NumFu+RawXln];

    if (wb_done[FuFma]) begin
      report.fma_fflags = rb_head[FuFma].fflags;
    end
    if (wb_done[FuFpu]) begin
      report.fpu_fflags = rb_head[FuFpu].fflags;
    end
    if (wb_done[FuInt]) begin
      report.int_vxsat = rb_head[FuInt].vxsat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_o <= '0;
      lsu_rd_data_valid_o <= 1'b0;
      xln_rd_data_valid_o <= 1'b0;
    end else begin
      report_o <= report;
      lsu_rd_data_valid_o <= raw_pop[RawLsu];
      xln_rd_data_valid_o <= raw_pop[RawXln];
    end
  end

  always_ff @(posedge clk_i) begin
    lsu_rd_data_o <= raw_head_data[RawLsu];
    xln_rd_data_o <= raw_head_data[RawXln];
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned PendingW = $clog2(LANE_QUEUE_DEPTH + FmaRbDepth + 8);

  logic [NumFu-1:0][PendingW-1:0] fu_reads_pending_q;
  logic [NumFu-1:0][PendingW-1:0] fu_writes_pending_q;
  logic [NumWbSources-1:0] write_reports;
  int report_count;
  int bank_write_count;

  // Count micro-ops between acceptance and each report pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fu_reads_pending_q  <= '0;
      fu_writes_pending_q <= '0;
    end else begin
      for (int unsigned fu = 0; fu < NumFu; fu++) begin
        fu_reads_pending_q[fu] <= fu_reads_pending_q[fu] + PendingW'(uop_valid_q[fu])
                                  - PendingW'(fu_pop[fu]);
        fu_writes_pending_q[fu] <= fu_writes_pending_q[fu] + PendingW'(fu_pop[fu])
                                   - PendingW'(wb_done[fu]);
      end
    end
  end

  for (genvar raw = 0; raw < NumRaw; raw++) begin : g_raw_check
    raw_write_behind_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_wr_valid_q[raw] && !raw_wr_empty[raw] |-> raw_wr_push[raw]);
  end

  for (genvar fu = 0; fu < NumFu; fu++) begin : g_check
    read_done_has_uop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fu_pop[fu] |-> fu_reads_pending_q[fu] != '0);
    write_done_has_uop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_done[fu] |-> fu_writes_pending_q[fu] != '0);
  end

  // Report every bank write in the cycle it happens
  assign write_reports = {
    report_o.write_done[PORT_XLN_WR],
    report_o.write_done[PORT_LSU_WR],
    report_o.write_done[PORT_INT],
    report_o.write_done[PORT_FPU],
    report_o.write_done[PORT_FMA]
  };
  assign report_count = $countones(write_reports);
  assign bank_write_count = $countones(bank_wr_en);

  bank_write_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_write_count <= report_count);
`endif

endmodule
