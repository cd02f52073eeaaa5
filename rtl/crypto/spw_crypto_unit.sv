// Element-group crypto unit

module spw_crypto_unit
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_crypto_pkg::*;
#(
    parameter type req_t = crypto_req_t,
    parameter type eg_t = crypto_eg_t,
    parameter int unsigned ResultDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Memory, mask and arithmetic fields of the shared instruction struct are not used here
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

    output logic done_o
);

  localparam int unsigned CountW = EG_IDX_W + 1;
  localparam int unsigned EgBytesLog2 = $clog2(EG_BYTES);
  localparam int unsigned GroupW = 128;
  localparam int unsigned GroupBytes = GroupW / 8;
  localparam int unsigned GroupLaneBytes = GroupBytes / NUM_LANES;
  localparam int unsigned ReserveW = $clog2(ResultDepth + 1);
  localparam int unsigned NumSources = 3;
  localparam int unsigned NumCores = 5;

  typedef logic [CountW-1:0] count_t;
  typedef logic [ReserveW-1:0] reserve_t;
  typedef logic [NumSources-1:0] source_mask_t;
  typedef logic [NumCores-1:0] core_mask_t;
  typedef logic [GroupW-1:0] group_t;
  typedef lane_word_t [NUM_LANES-1:0] lane_eg_t;

  // Operand sources, read in this order for every destination EG
  typedef enum int unsigned {
    SRC_VD  = 0,
    SRC_VS2 = 1,
    SRC_VS1 = 2
  } source_e;

  typedef enum int unsigned {
    CORE_AES   = 0,
    CORE_SHA2  = 1,
    CORE_SM3   = 2,
    CORE_SM4   = 3,
    CORE_GHASH = 4
  } core_e;

  // Decode the operation
  function automatic source_mask_t sources_of(input xlane_op_e op);
    unique case (op)
      XLN_AESEF_VS, XLN_AESEM_VS, XLN_AESDF_VS, XLN_AESDM_VS, XLN_AESZ_VS, XLN_SM4R_VS:
      return source_mask_t'(3'b001);
      XLN_AESKF1, XLN_SM4K: return source_mask_t'(3'b010);
      XLN_SHA2MS, XLN_SHA2CH, XLN_SHA2CL, XLN_GHSH: return source_mask_t'(3'b111);
      XLN_SM3ME: return source_mask_t'(3'b110);
      default: return source_mask_t'(3'b011);
    endcase
  endfunction

  function automatic logic scalar_of(input xlane_op_e op);
    return op inside {XLN_AESEF_VS, XLN_AESEM_VS, XLN_AESDF_VS, XLN_AESDM_VS, XLN_AESZ_VS,
                      XLN_SM4R_VS};
  endfunction

  function automatic core_mask_t core_of(input xlane_op_e op);
    core_mask_t core;
    core = '0;
    unique case (op)
      XLN_SHA2MS, XLN_SHA2CH, XLN_SHA2CL: core[CORE_SHA2] = 1'b1;
      XLN_SM3ME, XLN_SM3C: core[CORE_SM3] = 1'b1;
      XLN_SM4K, XLN_SM4R_VV, XLN_SM4R_VS: core[CORE_SM4] = 1'b1;
      XLN_GHSH, XLN_GMUL: core[CORE_GHASH] = 1'b1;
      default: core[CORE_AES] = 1'b1;
    endcase
    return core;
  endfunction

  // Split the EG in halves for cores of one 128-bit group per cycle
  function automatic logic halves_of(input xlane_op_e op, input ew_e sew);
    return (op inside {XLN_GHSH, XLN_GMUL})
        || ((op inside {XLN_SHA2MS, XLN_SHA2CH, XLN_SHA2CL}) && (sew == EW32));
  endfunction

  function automatic eg_idx_t eg_of(input vl_t element, input ew_e sew);
    return eg_idx_t'(element >> (EgBytesLog2 - int'(sew)));
  endfunction

  function automatic source_mask_t lowest(input source_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Plan the instruction
  xlane_op_e start_op;
  logic start_empty;
  count_t start_egs;

  assign start_op = xlane_op_e'(insn_i.op);
  assign start_empty = (insn_i.vstart >= insn_i.vl);
  assign start_egs = start_empty ? '0 : count_t'(eg_of(
      insn_i.vl - 1'b1, insn_i.sew
  )) - count_t'(eg_of(
      insn_i.vstart, insn_i.sew
  )) + 1'b1;

  logic busy_q;
  iid_t iid_q;
  xlane_op_e op_q;
  ew_e sew_q;
  crypto_uimm_t uimm_q;
  vl_t vl_q;
  vl_t vstart_q;
  word_idx_t [NumSources-1:0] base_q;
  source_mask_t sources_q;
  logic scalar_form_q;
  logic halves_q;
  core_mask_t core_q;
  layout_e layout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iid_q <= '0;
      op_q <= XLN_AESEF_VV;
      sew_q <= EW32;
      uimm_q <= '0;
      vl_q <= '0;
      vstart_q <= '0;
      base_q <= '0;
      sources_q <= '0;
      scalar_form_q <= 1'b0;
      halves_q <= 1'b0;
      core_q <= '0;
      layout_q <= LAYOUT_E32;
    end else if (start_i) begin
      iid_q <= insn_i.iid;
      op_q <= start_op;
      sew_q <= insn_i.sew;
      uimm_q <= insn_i.scalar[CRYPTO_UIMM_W-1:0];
      vl_q <= insn_i.vl;
      vstart_q <= insn_i.vstart;
      base_q[SRC_VD] <= word_idx_t'({insn_i.vd.base, 1'b0});
      base_q[SRC_VS2] <= word_idx_t'({insn_i.vs2.base, 1'b0});
      base_q[SRC_VS1] <= word_idx_t'({insn_i.vs1.base, 1'b0});
      sources_q <= sources_of(start_op);
      scalar_form_q <= scalar_of(start_op);
      halves_q <= halves_of(start_op, insn_i.sew);
      core_q <= core_of(start_op);
      layout_q <= (insn_i.sew == EW64) ? LAYOUT_E64 : LAYOUT_E32;
    end
  end

  // Request operand words
  logic rd_scalar_q;
  count_t rd_left_q;
  eg_idx_t rd_eg_q;
  source_mask_t rd_pending_q;
  source_mask_t rd_source;
  source_mask_t rd_rest;

  assign rd_source = lowest(rd_pending_q);
  assign rd_rest = rd_pending_q & ~rd_source;
  assign rd_valid_o = busy_q && (rd_scalar_q || (rd_left_q != '0)) && rd_ready_i;

  always_comb begin
    rd_word_o = base_q[SRC_VS2];
    if (!rd_scalar_q) begin
      for (int source = 0; source < NumSources; source++) begin
        if (rd_source[source]) begin
          rd_word_o = base_q[source] + word_idx_t'(rd_eg_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_scalar_q <= 1'b0;
      rd_left_q <= '0;
      rd_eg_q <= '0;
      rd_pending_q <= '0;
    end else if (start_i) begin
      rd_scalar_q <= scalar_of(start_op) && !start_empty;
      rd_left_q <= start_egs;
      rd_eg_q <= eg_of(insn_i.vstart, insn_i.sew);
      rd_pending_q <= sources_of(start_op);
    end else if (rd_valid_o) begin
      if (rd_scalar_q) begin
        rd_scalar_q <= 1'b0;
      end else if (rd_rest == '0) begin
        rd_left_q <= rd_left_q - 1'b1;
        rd_eg_q <= rd_eg_q + 1'b1;
        rd_pending_q <= sources_q;
      end else begin
        rd_pending_q <= rd_rest;
      end
    end
  end

  // Convert the head word group to element order
  logic [EG_W-1:0] head_eg;

  spw_stripe u_stripe (
      .layout_i(layout_q),
      .lanes_i (data_i),
      .eg_o    (head_eg)
  );

  // Collect the operands of one destination EG
  logic pop_scalar_q;
  count_t pop_left_q;
  source_mask_t pop_pending_q;
  source_mask_t pop_source;
  logic pop_last;
  logic result_room;
  logic pop_issue;
  reserve_t reserved_q;

  assign pop_source = lowest(pop_pending_q);
  assign pop_last = (pop_pending_q & ~pop_source) == '0;
  assign result_room = (reserved_q < reserve_t'(ResultDepth));
  assign data_pop_o = busy_q && data_valid_i
      && (pop_scalar_q || ((pop_left_q != '0) && (!pop_last || result_room)));
  assign pop_issue = data_pop_o && !pop_scalar_q && pop_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_scalar_q <= 1'b0;
      pop_left_q <= '0;
      pop_pending_q <= '0;
    end else if (start_i) begin
      pop_scalar_q <= scalar_of(start_op) && !start_empty;
      pop_left_q <= start_egs;
      pop_pending_q <= sources_of(start_op);
    end else if (data_pop_o) begin
      if (pop_scalar_q) begin
        pop_scalar_q <= 1'b0;
      end else if (pop_last) begin
        pop_left_q <= pop_left_q - 1'b1;
        pop_pending_q <= sources_q;
      end else begin
        pop_pending_q <= pop_pending_q & ~pop_source;
      end
    end
  end

  // Hold the operand words, not reset
  eg_t vd_q;
  eg_t vs2_q;
  eg_t vs1_q;
  group_t scalar_q;
  group_t vd_high_q;
  logic issue_q;
  logic issue_high_q;

  always_ff @(posedge clk_i) begin
    if (data_pop_o && pop_scalar_q) begin
      scalar_q <= head_eg[GroupW-1:0];
    end
    if (data_pop_o && !pop_scalar_q && pop_source[SRC_VD]) begin
      vd_q <= eg_t'(head_eg);
    end
    if (data_pop_o && !pop_scalar_q && pop_source[SRC_VS2]) begin
      vs2_q <= eg_t'(head_eg);
    end
    if (data_pop_o && !pop_scalar_q && pop_source[SRC_VS1]) begin
      vs1_q <= eg_t'(head_eg);
    end
    if (issue_q) begin
      vd_high_q <= vd_q[EG_W-1-:GroupW];
    end
  end

  // Issue each EG once its last operand is in, and its upper half one cycle later. The next EG
  // can overwrite vd in the cycle of the lower half, so the upper half of vd is kept aside.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_high_q <= 1'b0;
    end else begin
      issue_q <= pop_issue;
      issue_high_q <= issue_q && halves_q;
    end
  end

  req_t core_req;
  core_mask_t core_valid_in;

  always_comb begin
    core_req = '0;
    core_req.op = op_q;
    core_req.sew = sew_q;
    core_req.uimm = uimm_q;
    if (issue_high_q) begin
      core_req.vd  = eg_t'(vd_high_q);
      core_req.vs2 = eg_t'(vs2_q[EG_W-1-:GroupW]);
      core_req.vs1 = eg_t'(vs1_q[EG_W-1-:GroupW]);
    end else begin
      core_req.vd  = vd_q;
      core_req.vs2 = vs2_q;
      core_req.vs1 = vs1_q;
    end
    if (scalar_form_q) begin
      core_req.vs2 = eg_t'(scalar_q);
    end
  end

  assign core_valid_in = (issue_q || issue_high_q) ? core_q : '0;

  // Instantiate the algorithm cores
  core_mask_t core_valid_out;
  eg_t [NumCores-1:0] core_result;

  spw_crypto_aes #(
      .req_t(req_t),
      .eg_t (eg_t)
  ) u_aes (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (core_valid_in[CORE_AES]),
      .req_i   (core_req),
      .valid_o (core_valid_out[CORE_AES]),
      .result_o(core_result[CORE_AES])
  );

  spw_crypto_sha2 #(
      .req_t(req_t),
      .eg_t (eg_t)
  ) u_sha2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (core_valid_in[CORE_SHA2]),
      .req_i   (core_req),
      .valid_o (core_valid_out[CORE_SHA2]),
      .result_o(core_result[CORE_SHA2])
  );

  spw_crypto_sm3 #(
      .req_t(req_t),
      .eg_t (eg_t)
  ) u_sm3 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (core_valid_in[CORE_SM3]),
      .req_i   (core_req),
      .valid_o (core_valid_out[CORE_SM3]),
      .result_o(core_result[CORE_SM3])
  );

  spw_crypto_sm4 #(
      .req_t(req_t),
      .eg_t (eg_t)
  ) u_sm4 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (core_valid_in[CORE_SM4]),
      .req_i   (core_req),
      .valid_o (core_valid_out[CORE_SM4]),
      .result_o(core_result[CORE_SM4])
  );

  spw_crypto_ghash #(
      .req_t(req_t),
      .eg_t (eg_t)
  ) u_ghash (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (core_valid_in[CORE_GHASH]),
      .req_i   (core_req),
      .valid_o (core_valid_out[CORE_GHASH]),
      .result_o(core_result[CORE_GHASH])
  );

  // Select the returning result
  logic result_valid;
  eg_t  result;

  always_comb begin
    result_valid = |core_valid_out;
    result = '0;
    for (int core = 0; core < NumCores; core++) begin
      if (core_valid_out[core]) begin
        result = result | core_result[core];
      end
    end
  end

  // Join the two halves of an EG
  logic result_high_q;
  group_t result_low_q;
  logic result_push;
  logic [EG_W-1:0] result_eg;
  lane_eg_t result_lanes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_high_q <= 1'b0;
    end else if (start_i) begin
      result_high_q <= 1'b0;
    end else if (result_valid && halves_q) begin
      result_high_q <= !result_high_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid && !result_high_q) begin
      result_low_q <= result[GroupW-1:0];
    end
  end

  assign result_push = result_valid && (!halves_q || result_high_q);
  assign result_eg   = halves_q ? {result[GroupW-1:0], result_low_q} : result;

  spw_unstripe u_unstripe (
      .layout_i(layout_q),
      .eg_i    (result_eg),
      .lanes_o (result_lanes)
  );

  // Queue results for the write credits
  logic result_full;
  logic result_empty;
  lane_eg_t result_head;
  // verilator lint_off UNUSEDSIGNAL
  // The reservation count bounds the fill level
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  // verilator lint_on UNUSEDSIGNAL

  spw_fifo #(
      .data_t(lane_eg_t),
      .Depth (ResultDepth)
  ) u_result_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (result_push),
      .data_i (result_lanes),
      .full_o (result_full),
      .pop_i  (wr_valid_o),
      .data_o (result_head),
      .empty_o(result_empty),
      .count_o(result_count)
  );

  // Reserve a result entry for every EG from its last operand to its write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + reserve_t'(pop_issue) - reserve_t'(wr_valid_o);
    end
  end

  // Write the EGs in ascending order
  count_t wr_left_q;
  eg_idx_t wr_eg_q;
  vl_t wr_element;
  logic low_enable;
  logic high_enable;
  lane_be_t wr_be;

  assign wr_valid_o = busy_q && !result_empty && wr_ready_i;

  // Enable each 128-bit element group of the EG inside vstart and vl
  always_comb begin
    wr_element = vl_t'(wr_eg_q) << (EgBytesLog2 - int'(sew_q));
    low_enable = (wr_element >= vstart_q) && (wr_element < vl_q);
    high_enable = (wr_element + vl_t'(GroupBytes >> int'(sew_q)) >= vstart_q)
        && (wr_element + vl_t'(GroupBytes >> int'(sew_q)) < vl_q);
    if (sew_q == EW64) begin
      wr_be = {LANE_WORD_BYTES{low_enable}};
    end else begin
      wr_be = {{GroupLaneBytes{high_enable}}, {GroupLaneBytes{low_enable}}};
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wr_o[lane].iid  = iid_q;
      wr_o[lane].word = base_q[SRC_VD] + word_idx_t'(wr_eg_q);
      wr_o[lane].data = result_head[lane];
      wr_o[lane].be   = wr_be;
    end
  end

  // Finish once every EG is written
  assign done_o = busy_q && (wr_left_q == '0) && (rd_left_q == '0) && !rd_scalar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      wr_left_q <= '0;
      wr_eg_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      wr_left_q <= start_egs;
      wr_eg_q <= eg_of(insn_i.vstart, insn_i.sew);
    end else begin
      if (wr_valid_o) begin
        wr_left_q <= wr_left_q - 1'b1;
        wr_eg_q   <= wr_eg_q + 1'b1;
      end
      if (done_o) begin
        busy_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  crypto_ops_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> insn_i.op inside
      {[XLN_AESEF_VV : XLN_AESKF2], [XLN_SHA2MS : XLN_SHA2CL], XLN_GHSH, XLN_GMUL,
       [XLN_SM4K : XLN_SM4R_VS], XLN_SM3ME, XLN_SM3C});
  legal_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |->
      (insn_i.sew == EW32) || ((insn_i.sew == EW64) && (start_op inside {XLN_SHA2MS, XLN_SHA2CH,
                                                                          XLN_SHA2CL})));
  whole_groups :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |->
      (insn_i.vl[1:0] == '0) && (insn_i.vstart[1:0] == '0));
  read_credit_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> rd_ready_i);
  write_credit_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_ready_i);
  pop_with_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_pop_o |-> data_valid_i);
  pop_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_pop_o && !pop_scalar_q |-> !rd_scalar_q);
  halves_do_not_collide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_q && issue_high_q));
  one_core_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(core_valid_out));
  result_within_instruction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> busy_q);
  result_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_push |-> !result_full);
  reservation_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q <= reserve_t'(ResultDepth));
  write_with_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> reserved_q != '0);
  writes_match_groups :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_left_q != '0);
  done_leaves_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> result_empty && (reserved_q == '0) && (pop_left_q == '0) && !issue_q);
`endif

endmodule
