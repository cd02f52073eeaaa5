// Test plan cover points

module spw_cover
  import spw_pkg::*;
  import spw_isa_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic issue_valid_i,
    input logic issue_ready_o,
    input issue_t issue_i,
    input logic report_valid_o,
    input logic report_ready_i,
    input report_t report_o,
    input logic flush_i,
    input logic tlb_req_valid_o,
    input logic tlb_req_ready_i,
    input logic tlb_resp_valid_i,
    input tlb_resp_t tlb_resp_i,
    input axi_req_t axi_req_o,
    input axi_resp_t axi_resp_i,
    input logic drain_req_i,
    input logic drain_ack_o,
    input logic [5:0] store_count_o,
    input logic err_irq_o
);

  // Instruction classes
  typedef enum logic [2:0] {
    ClassLoad,
    ClassStore,
    ClassInt,
    ClassFp,
    ClassFma,
    ClassCross,
    ClassOther
  } insn_class_e;

  // Operand kinds of an FP value
  typedef enum logic [2:0] {
    KindNormal,
    KindZero,
    KindSubnormal,
    KindInfinity,
    KindQuietNan,
    KindSignalingNan
  } fp_kind_e;

  typedef struct {
    issue_t issue;
    insn_class_e kind;
  } entry_t;

  // Instruction fields
  function automatic logic [6:0] opcode(logic [31:0] insn);
    return insn[6:0];
  endfunction

  function automatic logic [2:0] funct3(logic [31:0] insn);
    return insn[14:12];
  endfunction

  function automatic logic [5:0] funct6(logic [31:0] insn);
    return insn[31:26];
  endfunction

  function automatic bit is_vector_mem(logic [31:0] insn);
    return (opcode(insn) == OPC_LOAD_FP || opcode(insn) == OPC_STORE_FP) &&
        (funct3(insn) == 3'b000 || funct3(insn) [2:1] == 2'b11 || funct3(insn) == 3'b101);
  endfunction

  function automatic bit is_load(logic [31:0] insn);
    return is_vector_mem(insn) && opcode(insn) == OPC_LOAD_FP;
  endfunction

  function automatic bit is_store(logic [31:0] insn);
    return is_vector_mem(insn) && opcode(insn) == OPC_STORE_FP;
  endfunction

  function automatic bit is_unit_stride(logic [31:0] insn);
    return is_vector_mem(insn) && insn[27:26] == 2'b00 && insn[24:20] == 5'b00000;
  endfunction

  function automatic bit is_arith(logic [31:0] insn);
    return opcode(insn) == OPC_OP_V && funct3(insn) != OPCFG;
  endfunction

  function automatic bit is_vset(logic [31:0] insn);
    return opcode(insn) == OPC_OP_V && funct3(insn) == OPCFG;
  endfunction

  function automatic bit is_csr(logic [31:0] insn);
    return opcode(insn) == OPC_SYSTEM && funct3(insn) != 3'b000 && funct3(insn) != 3'b100;
  endfunction

  function automatic bit is_fp_op(logic [31:0] insn);
    return is_arith(insn) && (funct3(insn) == OPFVV || funct3(insn) == OPFVF);
  endfunction

  function automatic bit is_fma_op(logic [31:0] insn);
    logic [5:0] f6;
    f6 = funct6(insn);
    return is_fp_op(
        insn
    ) && (f6 == F6_VFMUL || f6[5:3] == 3'b101 || f6 == F6_VFWMUL || f6[5:2] == 4'b1111);
  endfunction

  function automatic bit is_widening(logic [31:0] insn);
    return is_arith(insn) && funct6(insn) [5:4] == 2'b11 &&
        (funct3(insn) == OPMVV || funct3(insn) == OPMVX || funct3(insn) == OPFVV ||
         funct3(insn) == OPFVF);
  endfunction

  function automatic bit is_wide_source(logic [31:0] insn);
    return is_widening(insn) && funct6(insn) [3:2] == 2'b01;
  endfunction

  function automatic bit is_narrowing(logic [31:0] insn);
    return is_arith(insn) && funct6(insn) [5:2] == 4'b1011 &&
        (funct3(insn) == OPIVV || funct3(insn) == OPIVX || funct3(insn) == OPIVI);
  endfunction

  function automatic bit is_cross_lane(logic [31:0] insn);
    logic [5:0] f6;
    logic [2:0] f3;
    f6 = funct6(insn);
    f3 = funct3(insn);
    if (!is_arith(insn)) return 1'b0;
    if (f3 == OPMVV)
      return f6[5:3] == 3'b000 || f6 == F6_VWXUNARY0 || f6 == F6_VCOMPRESS
        || (f6 == F6_VMUNARY0 && insn[19:15] != 5'b10001);
    if (f3 == OPMVX || f3 == OPFVF) return f6 == F6_VWXUNARY0 || f6[5:1] == 5'b00111;
    if (f3 == OPFVV)
      return f6 == F6_VWFUNARY0 || (f6[5:3] == 3'b000 && f6[0])
        || f6 == F6_VFWREDUSUM || f6 == F6_VFWREDOSUM;
    return f6 == F6_VRGATHER || f6[5:1] == 5'b00111 || (f3 == OPIVV && f6[5:1] == 5'b11000);
  endfunction

  function automatic insn_class_e classify(logic [31:0] insn);
    if (is_load(insn)) return ClassLoad;
    if (is_store(insn)) return ClassStore;
    if (is_cross_lane(insn)) return ClassCross;
    if (is_fma_op(insn)) return ClassFma;
    if (is_fp_op(insn)) return ClassFp;
    if (is_arith(insn)) return ClassInt;
    return ClassOther;
  endfunction

  // Register use, by group base
  function automatic bit writes_register(logic [31:0] insn, logic [4:0] register);
    return (is_load(insn) || is_arith(insn)) && insn[11:7] == register;
  endfunction

  function automatic bit reads_register(logic [31:0] insn, logic [4:0] register);
    logic [2:0] f3;
    f3 = funct3(insn);
    if (is_store(insn)) return insn[11:7] == register;
    if (!is_arith(insn)) return 1'b0;
    if (insn[24:20] == register) return 1'b1;
    if ((f3 == OPIVV || f3 == OPFVV || f3 == OPMVV) && insn[19:15] == register) return 1'b1;
    return is_fma_op(insn) && insn[11:7] == register;
  endfunction

  // Model state, as it stands before the instruction being reported
  function automatic int unsigned model_sew();
    if (tb_top.model == null) return 8;
    return 8 << tb_top.model.vtype[5:3];
  endfunction

  function automatic logic [2:0] model_vlmul();
    if (tb_top.model == null) return 3'd0;
    return tb_top.model.vtype[2:0];
  endfunction

  function automatic int unsigned model_lmul_registers();
    return model_vlmul() [2] ? 1 : 1 << model_vlmul();
  endfunction

  function automatic bit model_vill();
    if (tb_top.model == null) return 1'b1;
    return tb_top.model.vtype[63];
  endfunction

  function automatic int unsigned model_vl();
    if (tb_top.model == null) return 0;
    return tb_top.model.vl;
  endfunction

  function automatic int unsigned model_vstart();
    if (tb_top.model == null) return 0;
    return tb_top.model.vstart;
  endfunction

  function automatic logic [1:0] model_vxrm();
    if (tb_top.model == null) return 2'd0;
    return tb_top.model.vxrm;
  endfunction

  function automatic bit model_vxsat();
    if (tb_top.model == null) return 1'b0;
    return tb_top.model.vxsat;
  endfunction

  function automatic logic [2:0] model_frm();
    if (tb_top.model == null) return 3'd0;
    return tb_top.model.frm;
  endfunction

  // Read element i of width sew from the group at base, as the model holds it
  function automatic logic [63:0] model_element(logic [4:0] base, int unsigned sew,
                                                int unsigned index);
    logic [63:0] value;
    int unsigned byte_index;
    value = '0;
    if (tb_top.model == null) return value;
    for (int k = 0; k < int'(sew / 8); k++) begin
      byte_index = index * (sew / 8) + k;
      value[k*8+:8] = tb_top.model.vreg[(int'(base)+byte_index/VLENB)%32][byte_index%VLENB];
    end
    return value;
  endfunction

  // Classify an FP value of width 16, 32 or 64
  function automatic fp_kind_e fp_kind(logic [63:0] value, int unsigned sew);
    logic [10:0] exponent;
    logic [51:0] fraction;
    logic quiet;
    case (sew)
      16: begin
        exponent = (value[14:10] == 5'h1f) ? 11'h7ff : 11'(value[14:10]);
        fraction = 52'(value[9:0]);
        quiet = value[9];
      end
      32: begin
        exponent = (value[30:23] == 8'hff) ? 11'h7ff : 11'(value[30:23]);
        fraction = 52'(value[22:0]);
        quiet = value[22];
      end
      default: begin
        exponent = value[62:52];
        fraction = value[51:0];
        quiet = value[51];
      end
    endcase
    if (exponent == 11'h7ff) begin
      if (fraction == '0) return KindInfinity;
      return quiet ? KindQuietNan : KindSignalingNan;
    end
    if (exponent == '0) return (fraction == '0) ? KindZero : KindSubnormal;
    return KindNormal;
  endfunction

  function automatic logic [1:0] width_code(int unsigned sew);
    return (sew == 16) ? 2'd1 : (sew == 32) ? 2'd2 : (sew == 64) ? 2'd3 : 2'd0;
  endfunction

  // ---------------------------------------------------------------------------
  // Covergroups, one per test of the test plan
  // ---------------------------------------------------------------------------

  covergroup smoke with function sample (bit unit_load, bit unit_store, bit scalar_result);
    unit_stride_load: coverpoint unit_load {bins done = {1};}
    unit_stride_store: coverpoint unit_store {bins done = {1};}
    scalar_result_returned: coverpoint scalar_result {bins done = {1};}
  endgroup

  covergroup reset_first_cycle with function sample (bit in_reset, bit first_after);
    issue_valid_in_reset: coverpoint in_reset {bins seen = {1};}
    issue_first_cycle_after_release: coverpoint first_after {bins seen = {1};}
  endgroup

  covergroup reset_mid_traffic with function sample (
      bit axi_read, bit axi_write, bit tlb, bit reports
  );
    reset_with_axi_read_outstanding: coverpoint axi_read {bins seen = {1};}
    reset_with_axi_write_outstanding: coverpoint axi_write {bins seen = {1};}
    reset_with_tlb_request_outstanding: coverpoint tlb {bins seen = {1};}
    reset_with_reports_pending: coverpoint reports {bins seen = {1};}
  endgroup

  covergroup csr_forward with function sample (
      logic [2:0] form, bit read_only_write, bit vcsr, bit fcsr, bit frm
  );
    csr_instruction_form: coverpoint form {
      bins csrrw = {CSR_F3_RW};
      bins csrrs = {CSR_F3_RS};
      bins csrrc = {CSR_F3_RC};
      bins csrrwi = {CSR_F3_RWI};
      bins csrrsi = {CSR_F3_RSI};
      bins csrrci = {CSR_F3_RCI};
    }
    write_to_read_only_csr: coverpoint read_only_write {bins illegal = {1};}
    vcsr_field_packing: coverpoint vcsr {bins accessed = {1};}
    fcsr_access: coverpoint fcsr {bins accessed = {1};}
    frm_access: coverpoint frm {bins accessed = {1};}
  endgroup

  covergroup vsetvl_forms with function sample (
      logic [1:0] form, logic [1:0] avl_kind, bit vill_then_vector
  );
    instruction_form: coverpoint form {bins vsetvli = {0}; bins vsetivli = {1}; bins vsetvl = {2};}
    avl_form: coverpoint avl_kind {
      bins register_avl = {0}; bins vlmax_form = {1}; bins keep_vl_form = {2};
    }
    vill_then_vector_instruction: coverpoint vill_then_vector {bins illegal = {1};}
  endgroup

  covergroup illegal_encodings with function sample (logic [3:0] rule);
    legality_rule: coverpoint rule {
      bins vill = {1};
      bins group_alignment = {2};
      bins widening_overlap = {3};
      bins narrowing_overlap = {4};
      bins masked_write_over_v0 = {5};
      bins fp_at_sew8 = {6};
      bins reserved_rounding_mode = {7};
      bins nonzero_vstart = {8};
      bins other = {9};
    }
  endgroup

  covergroup scalar_moves with function sample (logic [2:0] move);
    element_zero_at_vl0: coverpoint move {
      bins vmv_x_s = {1}; bins vfmv_f_s = {2}; bins vmv_s_x = {3}; bins vfmv_s_f = {4};
    }
    whole_register_move_at_vl0: coverpoint move {bins vmvnr = {5};}
  endgroup

  covergroup random_int with function sample (
      logic [6:0] operation, logic [1:0] form, bit masked, logic [4:0] shape
  );
    integer_operation: coverpoint operation {
      bins vadd = {7'h00};
      bins vsub = {7'h02};
      bins vrsub = {7'h03};
      bins vminu = {7'h04};
      bins vmin = {7'h05};
      bins vmaxu = {7'h06};
      bins vmax = {7'h07};
      bins vand = {7'h09};
      bins vor = {7'h0a};
      bins vxor = {7'h0b};
      bins vadc = {7'h10};
      bins vmadc = {7'h11};
      bins vsbc = {7'h12};
      bins vmsbc = {7'h13};
      bins vmerge_vmv = {7'h17};
      bins vmseq = {7'h18};
      bins vmsne = {7'h19};
      bins vmsltu = {7'h1a};
      bins vmslt = {7'h1b};
      bins vmsleu = {7'h1c};
      bins vmsle = {7'h1d};
      bins vmsgtu = {7'h1e};
      bins vmsgt = {7'h1f};
      bins vsll = {7'h25};
      bins vsrl = {7'h28};
      bins vsra = {7'h29};
      bins vnsrl = {7'h2c};
      bins vnsra = {7'h2d};
      bins vext = {7'h52};
      bins vid = {7'h54};
      bins vmandn = {7'h58};
      bins vmand = {7'h59};
      bins vmor = {7'h5a};
      bins vmxor = {7'h5b};
      bins vmorn = {7'h5c};
      bins vmnand = {7'h5d};
      bins vmnor = {7'h5e};
      bins vmxnor = {7'h5f};
      bins vwaddu = {7'h70};
      bins vwadd = {7'h71};
      bins vwsubu = {7'h72};
      bins vwsub = {7'h73};
      bins vwaddu_w = {7'h74};
      bins vwadd_w = {7'h75};
      bins vwsubu_w = {7'h76};
      bins vwsub_w = {7'h77};
    }
    operand_form: coverpoint form {bins vv = {0}; bins vx = {1}; bins vi = {2};}
    mask: coverpoint masked {bins unmasked = {1}; bins masked = {0};}
    sew_and_lmul: coverpoint shape {
      bins e8_mf8 = {5'h05};
      bins e8_mf4 = {5'h06};
      bins e8_mf2 = {5'h07};
      bins e8_m1 = {5'h00};
      bins e8_m2 = {5'h01};
      bins e8_m4 = {5'h02};
      bins e8_m8 = {5'h03};
      bins e16_mf4 = {5'h0e};
      bins e16_mf2 = {5'h0f};
      bins e16_m1 = {5'h08};
      bins e16_m2 = {5'h09};
      bins e16_m4 = {5'h0a};
      bins e16_m8 = {5'h0b};
      bins e32_mf2 = {5'h17};
      bins e32_m1 = {5'h10};
      bins e32_m2 = {5'h11};
      bins e32_m4 = {5'h12};
      bins e32_m8 = {5'h13};
      bins e64_m1 = {5'h18};
      bins e64_m2 = {5'h19};
      bins e64_m4 = {5'h1a};
      bins e64_m8 = {5'h1b};
    }
  endgroup

  covergroup random_fp with function sample (
      logic [1:0] width, fp_kind_e kind, logic [2:0] rm, bit reserved, bit boxing
  );
    operand_width: coverpoint width {bins f16 = {1}; bins f32 = {2}; bins f64 = {3};}
    operand_kind: coverpoint kind {
      bins zero = {KindZero};
      bins subnormal = {KindSubnormal};
      bins infinity = {KindInfinity};
      bins quiet_nan = {KindQuietNan};
      bins signaling_nan = {KindSignalingNan};
    }
    special_value_at_width: cross operand_width, operand_kind;
    rounding_mode: coverpoint rm {
      bins rne = {0}; bins rtz = {1}; bins rdn = {2}; bins rup = {3}; bins rmm = {4};
    }
    reserved_rounding_mode: coverpoint reserved {bins illegal = {1};}
    improperly_boxed_scalar: coverpoint boxing {bins seen = {1};}
  endgroup

  covergroup random_mem with function sample (logic [2:0] event_kind);
    memory_event: coverpoint event_kind {
      bins fault_at_element_0 = {1};
      bins fault_past_element_0 = {2};
      bins misaligned_element = {3};
      bins error_beat = {4};
      bins masked_off_elements = {5};
    }
  endgroup

  covergroup random_mixed with function sample (logic [3:0] pair, logic [1:0] trap);
    chaining_across_streams: coverpoint pair {
      bins load_to_int = {1};
      bins load_to_fp = {2};
      bins load_to_fma = {3};
      bins int_to_store = {4};
      bins fp_to_store = {5};
      bins fma_to_store = {6};
      bins fma_to_fp = {7};
      bins fp_to_fma = {8};
      bins int_to_fp = {9};
    }
    trap_with_younger_in_flight: coverpoint trap {bins illegal = {1}; bins memory_trap = {2};}
  endgroup

  covergroup mem_traps with function sample (logic [1:0] event_kind);
    resume_from_vstart: coverpoint event_kind {bins load = {1}; bins store = {2};}
    store_fault_with_earlier_elements_stored: coverpoint event_kind {bins seen = {3};}
  endgroup

  covergroup axi_errors with function sample (logic [1:0] event_kind);
    error_event: coverpoint event_kind {
      bins error_read_beat = {1}; bins lost_error_write = {2}; bins second_error_overflow = {3};
    }
  endgroup

  covergroup drain with function sample (bit held_off, bit count_in_drain);
    acknowledge_held_off_while_busy: coverpoint held_off {bins seen = {1};}
    store_count_above_zero_in_drain: coverpoint count_in_drain {bins seen = {1};}
  endgroup

  covergroup widening_overlap with function sample (logic [1:0] case_kind, bit floating);
    overlap_case: coverpoint case_kind {
      bins legal_highest_register = {1}; bins illegal_lowest_register = {2};
    }
    operation_type: coverpoint floating {bins integer_op = {0}; bins fp_op = {1};}
    overlap_case_by_type: cross overlap_case, operation_type;
  endgroup

  covergroup fwmacc_subnormal with function sample (logic [1:0] operation, logic [2:0] rm);
    fp16_subnormal_into_fp32: coverpoint operation {
      bins vfwmacc = {1}; bins vfwnmsac = {2}; bins vfwmul = {3};
    }
    rounding_mode: coverpoint rm {
      bins rne = {0}; bins rtz = {1}; bins rdn = {2}; bins rup = {3}; bins rmm = {4};
    }
  endgroup

  covergroup layout with function sample (logic [2:0] case_kind);
    two_layout_operand: coverpoint case_kind {
      bins widening_source_in_destination = {1};
      bins narrowing_self = {2};
      bins mask_destination_over_source = {3};
      bins wide_and_narrow_source = {4};
      bins v0_as_mask_and_data = {5};
    }
  endgroup

  covergroup vmvnr_vstart with function sample (bit resumed);
    whole_register_move_with_vstart: coverpoint resumed {bins seen = {1};}
  endgroup

  covergroup vfredosum_nan with function sample (bit nan_partial);
    nan_and_partial_lane_vl: coverpoint nan_partial {bins seen = {1};}
  endgroup

  covergroup segment_resume with function sample (bit resumed);
    resumed_nf8_segment_load: coverpoint resumed {bins seen = {1};}
  endgroup

  covergroup vrgather_past_vlmax with function sample (logic [1:0] form);
    index_at_or_past_vlmax: coverpoint form {bins vv = {0}; bins vx = {1}; bins vi = {2};}
  endgroup

  covergroup fault_only_first with function sample (bit trimmed);
    vl_trim_seen_by_younger: coverpoint trimmed {bins seen = {1};}
  endgroup

  covergroup random_fdiv with function sample (
      logic [3:0] operation, logic [2:0] rm, bit masked, bit sew8_conversion
  );
    divide_and_conversion: coverpoint operation {
      bins vfdiv = {1};
      bins vfrdiv = {2};
      bins vfsqrt = {3};
      bins vfrec7 = {4};
      bins vfrsqrt7 = {5};
      bins single_width_conversion = {6};
      bins widening_conversion = {7};
      bins narrowing_conversion = {8};
    }
    rounding_mode: coverpoint rm {
      bins rne = {0}; bins rtz = {1}; bins rdn = {2}; bins rup = {3}; bins rmm = {4};
    }
    mask: coverpoint masked {bins unmasked = {1}; bins masked = {0};}
    sew8_conversion: coverpoint sew8_conversion {bins seen = {1};}
  endgroup

  covergroup random_intmul with function sample (
      logic [3:0] single_op,
      logic [3:0] wide_op,
      logic [2:0] width,
      logic [2:0] rounding,
      logic [1:0] mask_state,
      bit saturated
  );
    single_width_operation: coverpoint single_op {
      bins multiply = {1};
      bins multiply_high = {2};
      bins multiply_add = {3};
      bins divide_remainder = {6};
      bins saturating_add_subtract = {7};
      bins averaging_add_subtract = {8};
      bins fractional_multiply = {9};
      bins scaling_shift = {10};
    }
    widening_or_narrowing_operation: coverpoint wide_op {
      bins widening_multiply = {4}; bins widening_multiply_add = {5}; bins narrowing_clip = {11};
    }
    sew: coverpoint width {bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};}
    narrow_sew: coverpoint width {bins e8 = {0}; bins e16 = {1}; bins e32 = {2};}
    single_width_at_sew: cross single_width_operation, sew;
    widening_or_narrowing_at_sew: cross widening_or_narrowing_operation, narrow_sew;
    vxrm: coverpoint rounding {bins rnu = {0}; bins rne = {1}; bins rdn = {2}; bins rod = {3};}
    mask: coverpoint mask_state {bins masked = {0}; bins unmasked = {1};}
    saturation: coverpoint saturated {bins vxsat_set = {1};}
  endgroup

  covergroup int_div_edges with function sample (bit by_zero, bit overflow);
    divide_by_zero: coverpoint by_zero {bins seen = {1};}
    signed_overflow: coverpoint overflow {bins seen = {1};}
  endgroup

  covergroup random_permute with function sample (
      logic [3:0] operation,
      logic [2:0] vlmul,
      logic [1:0] width,
      bit masked,
      bit past_vlmax,
      bit vstart_illegal
  );
    permute_operation: coverpoint operation iff (!vstart_illegal) {
      bins slide_up = {1};
      bins slide_down = {2};
      bins slide1 = {3};
      bins fp_slide1 = {4};
      bins gather = {5};
      bins gather_ei16 = {6};
      bins compress = {7};
      bins iota = {8};
      bins set_before_first = {9};
      bins popcount_first = {10};
      bins integer_reduction = {11};
      bins fp_reduction = {12};
    }
    lmul: coverpoint vlmul iff (!vstart_illegal) {
      bins mf8 = {5};
      bins mf4 = {6};
      bins mf2 = {7};
      bins m1 = {0};
      bins m2 = {1};
      bins m4 = {2};
      bins m8 = {3};
    }
    sew: coverpoint width iff (!vstart_illegal) {
      bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};
    }
    mask: coverpoint masked iff (!vstart_illegal) {bins unmasked = {1}; bins masked = {0};}
    offset_or_index_past_vlmax: coverpoint past_vlmax {bins seen = {1};}
    vstart_above_zero_on_reduction_or_compress: coverpoint vstart_illegal {bins illegal = {1};}
  endgroup

  covergroup random_mem_ext with function sample (logic [2:0] mode, logic [1:0] event_kind);
    addressing_mode: coverpoint mode {
      bins strided = {1};
      bins indexed_unordered = {2};
      bins indexed_ordered = {3};
      bins unit_stride_segment = {4};
      bins strided_segment = {5};
      bins indexed_segment = {6};
      bins fault_only_first = {7};
    }
    memory_event: coverpoint event_kind {
      bins fault_in_segment = {1}; bins misaligned_element = {2}; bins vl_trim = {3};
    }
  endgroup

  covergroup subnormal_formats with function sample (logic [1:0] width, bit widening);
    subnormal_operand_at_width: coverpoint width {bins f16 = {1}; bins f32 = {2}; bins f64 = {3};}
    widening_of_subnormal: coverpoint widening {bins fp16 = {1};}
  endgroup

  covergroup elem_shapes with function sample (
      logic [2:0] access,
      logic [2:0] width,
      logic [2:0] index_width,
      logic [2:0] data_width,
      logic [3:0] fields,
      logic [1:0] mode,
      logic [2:0] ordered,
      logic [2:0] stride_kind
  );
    access_kind: coverpoint access {
      bins strided_load = {1};
      bins strided_store = {2};
      bins unordered_load = {3};
      bins unordered_store = {4};
      bins ordered_load = {5};
      bins ordered_store = {6};
    }
    instruction_eew: coverpoint width {
      bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};
    }
    access_kind_by_eew: cross access_kind, instruction_eew;
    index_eew: coverpoint index_width {
      bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};
    }
    data_sew: coverpoint data_width {bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};}
    index_eew_by_data_sew: cross index_eew, data_sew;
    segment_fields: coverpoint fields {
      bins nf2 = {2};
      bins nf3 = {3};
      bins nf4 = {4};
      bins nf5 = {5};
      bins nf6 = {6};
      bins nf7 = {7};
      bins nf8 = {8};
    }
    segment_mode: coverpoint mode {bins unit_stride = {1}; bins strided = {2}; bins indexed = {3};}
    segment_fields_by_mode: cross segment_fields, segment_mode;
    ordered_form: coverpoint ordered {
      bins vloxei = {1}; bins vsoxei = {2}; bins vloxseg = {3}; bins vsoxseg = {4};
    }
    stride_sign: coverpoint stride_kind {
      bins negative_load = {1};
      bins negative_store = {2};
      bins zero_load = {3};
      bins zero_store = {4};
    }
  endgroup

  covergroup elem_faults with function sample (
      logic [1:0] segment_fault,
      logic [2:0] misaligned,
      logic [2:0] resumed,
      bit trimmed,
      logic [1:0] error_beat,
      logic [1:0] masked_fault
  );
    fault_past_field_0: coverpoint segment_fault {
      bins unit_stride = {1}; bins strided = {2}; bins indexed = {3};
    }
    misaligned_element: coverpoint misaligned {
      bins strided_load = {1};
      bins strided_store = {2};
      bins indexed_load = {3};
      bins indexed_store = {4};
    }
    segment_resumed_from_vstart: coverpoint resumed {
      bins unit_stride_load = {1};
      bins strided_load = {2};
      bins indexed_load = {3};
      bins segment_store = {4};
    }
    segment_vl_trim: coverpoint trimmed {bins seen = {1};}
    error_response: coverpoint error_beat {bins read_beat = {1}; bins write_response = {2};}
    masked_off_on_faulting_page: coverpoint masked_fault {bins load = {1}; bins store = {2};}
  endgroup

  covergroup random_robust with function sample (
      logic [1:0] illegal_kind,
      logic [1:0] configuration,
      logic [1:0] fp_input,
      logic [2:0] subnormal,
      logic [1:0] misaligned,
      logic [1:0] fault,
      logic [2:0] axi_error
  );
    illegal_instruction: coverpoint illegal_kind {
      bins reserved_encoding = {1}; bins eew_lmul_combination = {2}; bins overlap = {3};
    }
    configuration_edge: coverpoint configuration {
      bins vill = {1}; bins vl_zero = {2}; bins vstart_at_or_past_vl = {3};
    }
    nan_and_boxing: coverpoint fp_input {
      bins signaling_nan_element = {1}; bins signaling_nan_scalar = {2}; bins improperly_boxed = {3};
    }
    subnormal_input: coverpoint subnormal {
      bins f16 = {1}; bins f32 = {2}; bins f64 = {3}; bins widening_f16 = {4}; bins widening_f32 = {5};
    }
    misaligned_element: coverpoint misaligned {bins load = {1}; bins store = {2};}
    translation_fault: coverpoint fault {
      bins at_element_0 = {1}; bins past_element_0 = {2}; bins fault_only_first_trim = {3};
    }
    axi_error: coverpoint axi_error {
      bins read_slverr = {1};
      bins read_decerr = {2};
      bins write_slverr = {3};
      bins write_decerr = {4};
      bins record_read_back = {5};
    }
  endgroup

  covergroup bf16_ops with function sample (logic [1:0] operation, logic [2:0] vlmul, bit unmasked);
    bf16_instruction: coverpoint operation {
      bins vfwcvtbf16 = {0};
      bins vfncvtbf16 = {1};
      bins vfwmaccbf16_vv = {2};
      bins vfwmaccbf16_vf = {3};
    }
    lmul: coverpoint vlmul {
      bins mf4 = {3'b110};
      bins mf2 = {3'b111};
      bins m1 = {3'b000};
      bins m2 = {3'b001};
      bins m4 = {3'b010};
    }
    mask: coverpoint unmasked {bins masked = {0}; bins unmasked = {1};}
    instruction_at_lmul: cross bf16_instruction, lmul;
    instruction_by_mask: cross bf16_instruction, mask;
  endgroup

  covergroup bf16_narrow with function sample (logic [2:0] rm, logic [1:0] source_range);
    rounding_mode: coverpoint rm {
      bins rne = {0}; bins rtz = {1}; bins rdn = {2}; bins rup = {3}; bins rmm = {4};
    }
    fp32_source: coverpoint source_range {bins overflows = {1}; bins subnormal = {2};}
    source_by_rounding_mode: cross rounding_mode, fp32_source;
  endgroup

  covergroup bf16_scalar with function sample (bit boxed);
    vf_scalar: coverpoint boxed {bins boxed = {1}; bins improperly_boxed = {0};}
  endgroup

  covergroup bf16_illegal_sew with function sample (logic [1:0] operation, logic [1:0] sew_code);
    bf16_instruction: coverpoint operation {
      bins vfwcvtbf16 = {0};
      bins vfncvtbf16 = {1};
      bins vfwmaccbf16_vv = {2};
      bins vfwmaccbf16_vf = {3};
    }
    reserved_sew: coverpoint sew_code {bins e8 = {0}; bins e32 = {2}; bins e64 = {3};}
    instruction_at_reserved_sew: cross bf16_instruction, reserved_sew;
  endgroup

  covergroup zvbb_ops with function sample (
      logic [3:0] operation, logic [1:0] sew_code, logic [2:0] vlmul, bit unmasked
  );
    zvbb_instruction: coverpoint operation {
      bins vandn = {0};
      bins vbrev = {1};
      bins vbrev8 = {2};
      bins vrev8 = {3};
      bins vclz = {4};
      bins vctz = {5};
      bins vcpop_v = {6};
      bins vrol = {7};
      bins vror = {8};
    }
    sew: coverpoint sew_code {bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};}
    lmul: coverpoint vlmul {
      bins m1 = {3'b000};
      bins m2 = {3'b001};
      bins m4 = {3'b010};
      bins m8 = {3'b011};
    }
    mask: coverpoint unmasked {bins masked = {0}; bins unmasked = {1};}
    instruction_at_sew: cross zvbb_instruction, sew;
    instruction_at_lmul: cross zvbb_instruction, lmul;
    instruction_by_mask: cross zvbb_instruction, mask;
  endgroup

  covergroup zvbb_amounts with function sample (logic [1:0] form, logic [1:0] amount_range);
    shift_form: coverpoint form {bins vrol_vx = {0}; bins vror_vx = {1}; bins vwsll_vx = {2};}
    amount: coverpoint amount_range {
      bins below_sew = {0};
      bins at_or_past_sew = {1};
      bins at_or_past_twice_sew = {2};
    }
    form_by_amount: cross shift_form, amount;
  endgroup

  covergroup zvbb_vror_imm with function sample (bit imm_bit5);
    imm_high: coverpoint imm_bit5 {bins clear = {0}; bins set = {1};}
  endgroup

  covergroup zvbb_wsll with function sample (
      logic [1:0] sew_code, logic [2:0] vlmul, bit unmasked, logic [1:0] overlap
  );
    sew: coverpoint sew_code {bins e8 = {0}; bins e16 = {1}; bins e32 = {2};}
    lmul: coverpoint vlmul {
      bins mf8 = {3'b101};
      bins mf4 = {3'b110};
      bins mf2 = {3'b111};
      bins m1 = {3'b000};
      bins m2 = {3'b001};
      bins m4 = {3'b010};
    }
    mask: coverpoint unmasked {bins masked = {0}; bins unmasked = {1};}
    legal_overlap: coverpoint overlap {bins none = {0}; bins vs2_high = {1}; bins vs1_high = {2};}
    sew_by_mask: cross sew, mask;
  endgroup

  covergroup zvbc_ops with function sample (logic [1:0] operation, logic [2:0] vlmul, bit unmasked);
    zvbc_instruction: coverpoint operation {
      bins vclmul_vv = {0};
      bins vclmul_vx = {1};
      bins vclmulh_vv = {2};
      bins vclmulh_vx = {3};
    }
    lmul: coverpoint vlmul {
      bins m1 = {3'b000};
      bins m2 = {3'b001};
      bins m4 = {3'b010};
      bins m8 = {3'b011};
    }
    mask: coverpoint unmasked {bins masked = {0}; bins unmasked = {1};}
    instruction_at_lmul: cross zvbc_instruction, lmul;
    instruction_by_mask: cross zvbc_instruction, mask;
  endgroup

  covergroup zvb_illegal with function sample (logic [3:0] rule);
    reserved_case: coverpoint rule {
      bins vclmul_e8 = {0};
      bins vclmul_e16 = {1};
      bins vclmul_e32 = {2};
      bins vwsll_e64 = {3};
      bins vwsll_m8 = {4};
      bins vwsll_source_low = {5};
      bins vwsll_fractional_source = {6};
      bins vwsll_misaligned = {7};
      bins masked_v0_destination = {8};
      bins vill = {9};
    }
  endgroup

  covergroup crypto_ops with function sample (logic [6:0] operation, logic [1:0] sew_code,
                                              logic [2:0] vlmul, bit vl_zero, bit resumed);
    crypto_instruction: coverpoint operation {
      bins vaesef_vv = {XLN_AESEF_VV};
      bins vaesef_vs = {XLN_AESEF_VS};
      bins vaesem_vv = {XLN_AESEM_VV};
      bins vaesem_vs = {XLN_AESEM_VS};
      bins vaesdf_vv = {XLN_AESDF_VV};
      bins vaesdf_vs = {XLN_AESDF_VS};
      bins vaesdm_vv = {XLN_AESDM_VV};
      bins vaesdm_vs = {XLN_AESDM_VS};
      bins vaesz_vs = {XLN_AESZ_VS};
      bins vaeskf1_vi = {XLN_AESKF1};
      bins vaeskf2_vi = {XLN_AESKF2};
      bins vsha2ms_vv = {XLN_SHA2MS};
      bins vsha2ch_vv = {XLN_SHA2CH};
      bins vsha2cl_vv = {XLN_SHA2CL};
      bins vghsh_vv = {XLN_GHSH};
      bins vgmul_vv = {XLN_GMUL};
      bins vsm4k_vi = {XLN_SM4K};
      bins vsm4r_vv = {XLN_SM4R_VV};
      bins vsm4r_vs = {XLN_SM4R_VS};
      bins vsm3me_vv = {XLN_SM3ME};
      bins vsm3c_vi = {XLN_SM3C};
    }
    sha2_instruction: coverpoint operation {
      bins vsha2ms_vv = {XLN_SHA2MS};
      bins vsha2ch_vv = {XLN_SHA2CH};
      bins vsha2cl_vv = {XLN_SHA2CL};
    }
    sew: coverpoint sew_code {bins e32 = {2}; bins e64 = {3};}
    lmul: coverpoint vlmul {
      bins mf2 = {3'b111};
      bins m1 = {3'b000};
      bins m2 = {3'b001};
      bins m4 = {3'b010};
      bins m8 = {3'b011};
    }
    empty: coverpoint vl_zero {bins vl_zero = {1};}
    start: coverpoint resumed {bins vstart_nonzero = {1};}
    sha2_at_sew: cross sha2_instruction, sew;
    instruction_at_lmul: cross crypto_instruction, lmul;
    instruction_at_vl_zero: cross crypto_instruction, empty;
    instruction_at_vstart: cross crypto_instruction, start;
  endgroup

  covergroup crypto_reserved with function sample (logic [3:0] rule, logic [1:0] sew_family);
    reserved_case: coverpoint rule {
      bins vm_zero = {1};
      bins unused_encoding = {2};
      bins sew = {3};
      bins vl_not_egs = {4};
      bins vstart_not_egs = {5};
      bins not_aligned = {6};
      bins vs_overlap = {7};
      bins sha2_overlap = {8};
      bins sm3_overlap = {9};
    }
    reserved_sew: coverpoint sew_family {bins other = {2'b10}; bins sha2 = {2'b11};}
  endgroup

  smoke smoke_cov = new();
  reset_first_cycle reset_first_cycle_cov = new();
  reset_mid_traffic reset_mid_traffic_cov = new();
  csr_forward csr_forward_cov = new();
  vsetvl_forms vsetvl_forms_cov = new();
  illegal_encodings illegal_encodings_cov = new();
  scalar_moves scalar_moves_cov = new();
  random_int random_int_cov = new();
  random_fp random_fp_cov = new();
  random_mem random_mem_cov = new();
  random_mixed random_mixed_cov = new();
  mem_traps mem_traps_cov = new();
  axi_errors axi_errors_cov = new();
  drain drain_cov = new();
  widening_overlap widening_overlap_cov = new();
  fwmacc_subnormal fwmacc_subnormal_cov = new();
  layout layout_cov = new();
  vmvnr_vstart vmvnr_vstart_cov = new();
  vfredosum_nan vfredosum_nan_cov = new();
  segment_resume segment_resume_cov = new();
  vrgather_past_vlmax vrgather_past_vlmax_cov = new();
  fault_only_first fault_only_first_cov = new();
  random_fdiv random_fdiv_cov = new();
  random_intmul random_intmul_cov = new();
  int_div_edges int_div_edges_cov = new();
  random_permute random_permute_cov = new();
  random_mem_ext random_mem_ext_cov = new();
  subnormal_formats subnormal_formats_cov = new();
  elem_shapes elem_shapes_cov = new();
  elem_faults elem_faults_cov = new();
  random_robust random_robust_cov = new();
  bf16_ops bf16_ops_cov = new();
  bf16_narrow bf16_narrow_cov = new();
  bf16_scalar bf16_scalar_cov = new();
  bf16_illegal_sew bf16_illegal_sew_cov = new();
  zvbb_ops zvbb_ops_cov = new();
  zvbb_amounts zvbb_amounts_cov = new();
  zvbb_vror_imm zvbb_vror_imm_cov = new();
  zvbb_wsll zvbb_wsll_cov = new();
  zvbc_ops zvbc_ops_cov = new();
  zvb_illegal zvb_illegal_cov = new();
  crypto_ops crypto_ops_cov = new();
  crypto_reserved crypto_reserved_cov = new();

  // ---------------------------------------------------------------------------
  // Port tracking
  // ---------------------------------------------------------------------------

  entry_t pending[$];
  bit discarding = 1'b0;
  bit reset_last = 1'b0;
  int axi_reads = 0;
  int axi_writes = 0;
  int tlb_requests = 0;
  bit trim_check = 1'b0;
  bit saturation_check = 1'b0;
  int unsigned trim_vl = 0;
  int unsigned trim_fields = 0;

  wire issue_fire = issue_valid_i && issue_ready_o;
  wire report_fire = report_valid_o && report_ready_i;
  wire ar_fire = axi_req_o.ar_valid && axi_resp_i.ar_ready;
  wire aw_fire = axi_req_o.aw_valid && axi_resp_i.aw_ready;
  wire r_fire = axi_resp_i.r_valid && axi_req_o.r_ready;
  wire b_fire = axi_resp_i.b_valid && axi_req_o.b_ready;

  // Sample the traffic that reset cuts off
  always @(negedge rst_ni) begin
    reset_mid_traffic_cov.sample(axi_reads > 0, axi_writes > 0, tlb_requests > 0,
                                 report_valid_o || pending.size() > 0);
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pending.delete();
      discarding = 1'b0;
      axi_reads = 0;
      axi_writes = 0;
      tlb_requests = 0;
      trim_check = 1'b0;
      saturation_check = 1'b0;
      reset_first_cycle_cov.sample(issue_valid_i, 1'b0);
    end else begin
      if (reset_last) reset_first_cycle_cov.sample(1'b0, issue_valid_i);
      track_traffic();
      if (report_fire) on_report();
      if (issue_fire && !discarding) on_issue();
      if (flush_i && !report_fire) discarding = 1'b0;
    end
    reset_last = !rst_ni;
  end

  // Count outstanding transfers at the boundary
  function automatic void track_traffic();
    if (ar_fire) axi_reads++;
    if (r_fire && axi_resp_i.r.last) axi_reads--;
    if (aw_fire) axi_writes++;
    if (b_fire) axi_writes--;
    if (tlb_req_valid_o && tlb_req_ready_i) tlb_requests++;
    if (tlb_resp_valid_i) tlb_requests--;

    // Note AXI errors, the second one while the record is held sets overflow
    if (r_fire && axi_resp_i.r.resp[1]) begin
      axi_errors_cov.sample(2'd1);
      random_mem_cov.sample(3'd4);
    end
    if (b_fire && axi_resp_i.b.resp[1]) axi_errors_cov.sample(2'd2);
    if (r_fire && axi_resp_i.r.resp[1]) sample_robust(0, 0, 0, 0, 0, 0, 3'(axi_resp_i.r.resp[0]) + 3'd1);
    if (b_fire && axi_resp_i.b.resp[1]) sample_robust(0, 0, 0, 0, 0, 0, 3'(axi_resp_i.b.resp[0]) + 3'd3);
    if ((r_fire && axi_resp_i.r.resp[1] || b_fire && axi_resp_i.b.resp[1]) && err_irq_o) begin
      axi_errors_cov.sample(2'd3);
    end

    // Watch the drain handshake
    drain_cov.sample(drain_req_i && !drain_ack_o && (axi_reads > 0 || axi_writes > 0),
                     drain_req_i && store_count_o != 0);
  endfunction

  // Record an accepted instruction and look for a producer in another stream
  function automatic void on_issue();
    entry_t entry;
    insn_class_e producer;
    entry.issue = issue_i;
    entry.kind  = classify(issue_i.insn);
    for (int i = pending.size() - 1; i >= 0; i--) begin
      logic [31:0] older;
      older = pending[i].issue.insn;
      if (!writes_register(older, older[11:7])) continue;
      if (!reads_register(issue_i.insn, older[11:7])) continue;
      producer = pending[i].kind;
      random_mixed_cov.sample(chain_pair(producer, entry.kind), 2'd0);
      break;
    end
    pending.push_back(entry);
  endfunction

  function automatic logic [3:0] chain_pair(insn_class_e producer, insn_class_e consumer);
    case ({
      producer, consumer
    })
      {ClassLoad, ClassInt} : return 4'd1;
      {ClassLoad, ClassFp} : return 4'd2;
      {ClassLoad, ClassFma} : return 4'd3;
      {ClassInt, ClassStore} : return 4'd4;
      {ClassFp, ClassStore} : return 4'd5;
      {ClassFma, ClassStore} : return 4'd6;
      {ClassFma, ClassFp} : return 4'd7;
      {ClassFp, ClassFma} : return 4'd8;
      {ClassInt, ClassFp} : return 4'd9;
      default: return 4'd0;
    endcase
  endfunction

  // Retire the oldest instruction against its report
  function automatic void on_report();
    entry_t entry;
    bit trap;
    if (pending.size() == 0) return;
    entry = pending.pop_front();
    trap  = report_o.status != RPT_DONE;
    sample_report(entry.issue, report_o);
    if (trap) begin
      random_mixed_cov.sample(
          4'd0, (pending.size() > 0) ? ((report_o.status == RPT_ILLEGAL) ? 2'd1 : 2'd2) : 2'd0);
      pending.delete();
      discarding = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-report cover points
  // ---------------------------------------------------------------------------

  function automatic void sample_report(issue_t issue, report_t report);
    logic [31:0] insn;
    bit done;
    bit illegal;
    insn = issue.insn;
    done = report.status == RPT_DONE;
    illegal = report.status == RPT_ILLEGAL;

    // Check whether the fixed-point instruction reported just before set vxsat
    if (saturation_check) begin
      random_intmul_cov.sample(4'd0, 4'd0, 3'd4, 3'd4, 2'd2, model_vxsat());
      saturation_check = 1'b0;
    end

    // Check the trim of the fault-only-first load reported just before
    if (trim_check) begin
      fault_only_first_cov.sample(model_vl() < trim_vl);
      if (model_vl() < trim_vl) random_mem_ext_cov.sample(3'd0, 2'd3);
      if (model_vl() < trim_vl) sample_robust(0, 0, 0, 0, 0, 2'd3, 0);
      if (model_vl() < trim_vl && trim_fields > 1) begin
        elem_faults_cov.sample(2'd0, 3'd0, 3'd0, 1'b1, 2'd0, 2'd0);
      end
      trim_check = 1'b0;
    end

    smoke_cov.sample(done && is_load(insn) && is_unit_stride(insn), done && is_store(insn
                     ) && is_unit_stride(insn), report.result_valid);

    if (is_csr(insn)) sample_csr(insn, illegal);
    if (is_vset(insn)) sample_vset(insn);
    if (illegal) illegal_encodings_cov.sample(illegal_rule(insn));
    if (illegal && model_vill() && (is_arith(insn) || is_vector_mem(insn))) begin
      vsetvl_forms_cov.sample(2'd3, 2'd3, 1'b1);
    end
    if (is_vector_mem(insn)) sample_memory(insn, report);
    if (is_vector_mem(insn) && element_wise(insn)) sample_element_wise(issue, report);
    if (is_arith(insn)) sample_arith(issue, done, illegal);
    if (is_arith(insn)) sample_bf16(issue, done, illegal);
    if (is_arith(insn)) sample_zvb(issue, done, illegal);
    if (opcode(insn) == spw_ref_crypto_pkg::OPCODE_OP_VE) sample_crypto(insn, done, illegal);
    sample_bad_input(issue, report);
    if (done && is_load(insn) && insn[27:26] == 2'b00 && insn[24:20] == 5'b10000) begin
      trim_check = 1'b1;
      trim_vl = model_vl();
      trim_fields = int'(insn[31:29]) + 1;
    end
  endfunction

  function automatic void sample_csr(logic [31:0] insn, bit illegal);
    logic [11:0] csr;
    bit writes;
    csr = insn[31:20];
    writes = funct3(insn) [1:0] == 2'b01 || insn[19:15] != 5'd0;
    csr_forward_cov.sample(
        funct3(insn), illegal && writes && (csr == CSR_VL || csr == CSR_VTYPE || csr == CSR_VLENB),
        !illegal && csr == CSR_VCSR, !illegal && csr == CSR_FCSR, !illegal && csr == CSR_FRM);
  endfunction

  function automatic void sample_vset(logic [31:0] insn);
    logic [1:0] form;
    logic [1:0] avl;
    form = !insn[31] ? 2'd0 : insn[30] ? 2'd1 : 2'd2;
    avl  = 2'd0;
    if (form != 2'd1 && insn[19:15] == 5'd0) avl = (insn[11:7] == 5'd0) ? 2'd2 : 2'd1;
    vsetvl_forms_cov.sample(form, avl, 1'b0);
  endfunction

  // Name the legality rule an illegal instruction breaks, checked in this order
  function automatic logic [3:0] illegal_rule(logic [31:0] insn);
    int unsigned lmul;
    if (!(is_arith(insn) || is_vector_mem(insn))) return 4'd9;
    if (model_vill()) return 4'd1;
    lmul = model_lmul_registers();
    if (is_arith(insn) && insn[25] == 1'b0 && insn[11:7] == 5'd0 && !writes_mask(insn)) begin
      return 4'd5;
    end
    if (is_fp_op(insn) && model_sew() == 8) return 4'd6;
    if (is_fp_op(insn) && model_frm() > 3'd4) return 4'd7;
    if (is_widening(insn) && !is_wide_source(insn) && widening_bad_overlap(insn, lmul)) return 4'd3;
    if (is_narrowing(
            insn
        ) && insn[11:7] != insn[24:20] && overlaps(
            insn[11:7], lmul, insn[24:20], 2 * lmul
        )) begin
      return 4'd4;
    end
    if (is_arith(
            insn
        ) && lmul > 1 && (int'(insn[11:7]) % lmul != 0 || int'(insn[24:20]) % lmul != 0)) begin
      return 4'd2;
    end
    if (model_vstart() != 0) return 4'd8;
    return 4'd9;
  endfunction

  function automatic bit overlaps(logic [4:0] first, int unsigned first_count, logic [4:0] second,
                                  int unsigned second_count);
    return int'(first) < int'(second) + int'(second_count)
        && int'(second) < int'(first) + int'(first_count);
  endfunction

  // Widening source overlapping its destination anywhere but the highest-numbered part
  function automatic bit widening_bad_overlap(logic [31:0] insn, int unsigned lmul);
    bit fractional;
    int unsigned wide;
    fractional = model_vlmul() [2];
    wide = fractional ? 1 : 2 * lmul;
    if (overlaps(
            insn[11:7], wide, insn[24:20], lmul
        ) && (fractional || int'(insn[24:20]) != int'(insn[11:7]) + int'(lmul))) begin
      return 1'b1;
    end
    if (has_vector_vs1(
            insn
        ) && overlaps(
            insn[11:7], wide, insn[19:15], lmul
        ) && (fractional || int'(insn[19:15]) != int'(insn[11:7]) + int'(lmul))) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit has_vector_vs1(logic [31:0] insn);
    return funct3(insn) == OPIVV || funct3(insn) == OPMVV || funct3(insn) == OPFVV;
  endfunction

  function automatic bit writes_mask(logic [31:0] insn);
    logic [2:0] f3;
    f3 = funct3(insn);
    if (f3 == OPMVV || f3 == OPMVX) return 1'b0;
    return funct6(insn) [5:3] == 3'b011 || funct6(insn) == F6_VMADC || funct6(insn) == F6_VMSBC;
  endfunction

  function automatic void sample_memory(logic [31:0] insn, report_t report);
    bit store;
    store = is_store(insn);
    if (report.status == RPT_MEM_TRAP) begin
      if (report.cause == CAUSE_LOAD_MISALIGNED || report.cause == CAUSE_STORE_MISALIGNED) begin
        random_mem_cov.sample(3'd3);
      end else begin
        random_mem_cov.sample(report.vstart == 0 ? 3'd1 : 3'd2);
        if (store && report.vstart != 0) mem_traps_cov.sample(2'd3);
      end
    end
    if (report.status == RPT_MEM_TRAP && memory_mode(insn) != 3'd0) begin
      if (report.cause == CAUSE_LOAD_MISALIGNED || report.cause == CAUSE_STORE_MISALIGNED) begin
        random_mem_ext_cov.sample(memory_mode(insn), 2'd2);
      end else if (insn[31:29] != 3'd0 && memory_mode(insn) != 3'd7) begin
        random_mem_ext_cov.sample(memory_mode(insn), 2'd1);
      end
    end
    if (report.status != RPT_DONE) return;
    if (insn[25] == 1'b0) random_mem_cov.sample(3'd5);
    if (model_vstart() != 0) mem_traps_cov.sample(store ? 2'd2 : 2'd1);
    if (memory_mode(insn) != 3'd0) random_mem_ext_cov.sample(memory_mode(insn), 2'd0);
    if (!store && insn[31:29] == 3'd7 && memory_mode(insn) != 3'd0 && model_vstart() != 0) begin
      segment_resume_cov.sample(1'b1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Element-wise accesses
  // ---------------------------------------------------------------------------

  // Strided, indexed and every segment access, but no whole-register or mask access
  function automatic bit element_wise(logic [31:0] insn);
    if (insn[27:26] != 2'b00) return 1'b1;
    return insn[31:29] != 3'd0 && (insn[24:20] == 5'b00000 || insn[24:20] == 5'b10000);
  endfunction

  function automatic int unsigned memory_eew(logic [31:0] insn);
    case (funct3(
        insn
    ))
      3'b101:  return 16;
      3'b110:  return 32;
      3'b111:  return 64;
      default: return 8;
    endcase
  endfunction

  function automatic bit is_indexed(logic [31:0] insn);
    return insn[26];
  endfunction

  // Width of one field in bytes, the index EEW names only the offsets
  function automatic int unsigned field_bytes(logic [31:0] insn);
    return (is_indexed(insn) ? model_sew() : memory_eew(insn)) / 8;
  endfunction

  // Virtual address of one field of segment i, from the model's registers and the scalar operands
  function automatic longint unsigned field_address(issue_t issue, int unsigned i,
                                                    int unsigned field);
    logic [31:0] insn;
    int unsigned fields;
    longint unsigned start;
    insn   = issue.insn;
    fields = int'(insn[31:29]) + 1;
    case (insn[27:26])
      2'b10: start = issue.rs1 + longint'(i) * issue.rs2;
      2'b01, 2'b11: start = issue.rs1 + model_element(insn[24:20], memory_eew(insn), i);
      default: start = issue.rs1 + longint'(i * fields * field_bytes(insn));
    endcase
    return start + longint'(field * field_bytes(insn));
  endfunction

  function automatic bit element_active(logic [31:0] insn, int unsigned i);
    if (insn[25]) return 1'b1;
    if (tb_top.model == null) return 1'b0;
    return tb_top.model.vreg[0][i/8][i%8];
  endfunction

  // Addressing mode of a segment access: 1 unit stride, 2 strided, 3 indexed
  function automatic logic [1:0] segment_addressing(logic [31:0] insn);
    case (insn[27:26])
      2'b00:   return 2'd1;
      2'b10:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic void sample_element_wise(issue_t issue, report_t report);
    logic [31:0] insn;
    bit store;
    bit done;
    bit misaligned;
    bit masked_fault;
    bit error_seen;
    int unsigned fields;
    int unsigned last;
    insn = issue.insn;
    store = is_store(insn);
    done = report.status == RPT_DONE;
    fields = int'(insn[31:29]) + 1;
    misaligned = report.cause == CAUSE_LOAD_MISALIGNED || report.cause == CAUSE_STORE_MISALIGNED;

    if (done && model_vl() > model_vstart()) sample_element_shape(issue);

    // Misaligned element of a strided or indexed access
    if (report.status == RPT_MEM_TRAP && misaligned && insn[27:26] != 2'b00) begin
      elem_faults_cov.sample(2'd0, (is_indexed(insn) ? 3'd3 : 3'd1) + 3'(store), 3'd0, 1'b0, 2'd0,
                             2'd0);
    end

    // Fault in a later field of its segment
    if (report.status == RPT_MEM_TRAP && !misaligned && fields > 1) begin
      longint unsigned start;
      longint unsigned size;
      start = field_address(issue, int'(report.vstart), 0);
      size  = longint'(field_bytes(insn));
      if (report.tval >= start + size && report.tval < start + longint'(fields) * size) begin
        elem_faults_cov.sample(segment_addressing(insn), 3'd0, 3'd0, 1'b0, 2'd0, 2'd0);
      end
    end

    // Segment access resumed from a nonzero vstart
    if (done && fields > 1 && model_vstart() != 0 && model_vstart() < model_vl()) begin
      elem_faults_cov.sample(2'd0, 3'd0, store ? 3'd4 : 3'(segment_addressing(insn)), 1'b0, 2'd0,
                             2'd0);
    end

    // Walk the elements up to the trap, or up to vl or the trim of a fault-only-first load
    if (report.status == RPT_ILLEGAL || tb_top.model == null) return;
    last = done ? model_vl() : int'(report.vstart);
    masked_fault = 1'b0;
    error_seen = 1'b0;
    for (int unsigned i = model_vstart(); i < last; i++) begin
      bit active_fault;
      active_fault = 1'b0;
      for (int unsigned field = 0; field < fields; field++) begin
        longint unsigned physical;
        int fault;
        byte unsigned value;
        fault = tb_top.model.mem.translate(field_address(issue, i, field), store, physical);
        if (!element_active(insn, i)) masked_fault |= fault != 0;
        else if (fault != 0) active_fault = 1'b1;
        else if (done && tb_top.model.mem.read_byte(physical, value)) error_seen = 1'b1;
      end
      if (active_fault) break;
    end
    if (masked_fault) elem_faults_cov.sample(2'd0, 3'd0, 3'd0, 1'b0, 2'd0, store ? 2'd2 : 2'd1);
    if (error_seen) elem_faults_cov.sample(2'd0, 3'd0, 3'd0, 1'b0, store ? 2'd2 : 2'd1, 2'd0);
  endfunction

  // Shape of a completed element-wise access
  function automatic void sample_element_shape(issue_t issue);
    logic [31:0] insn;
    bit store;
    logic [2:0] access;
    logic [2:0] index_width;
    logic [2:0] data_width;
    logic [3:0] fields;
    logic [2:0] ordered_form;
    logic [2:0] stride_kind;
    insn = issue.insn;
    store = is_store(insn);
    access = 3'd0;
    index_width = 3'd4;
    data_width = 3'd4;
    ordered_form = 3'd0;
    stride_kind = 3'd0;
    fields = (insn[31:29] != 3'd0) ? 4'(insn[31:29]) + 4'd1 : 4'd0;
    case (insn[27:26])
      2'b10: begin
        access = store ? 3'd2 : 3'd1;
        if (issue.rs2[63]) stride_kind = store ? 3'd2 : 3'd1;
        if (issue.rs2 == '0) stride_kind = store ? 3'd4 : 3'd3;
      end
      2'b01:   access = store ? 3'd4 : 3'd3;
      2'b11: begin
        access = store ? 3'd6 : 3'd5;
        ordered_form = (fields != 4'd0) ? (store ? 3'd4 : 3'd3) : (store ? 3'd2 : 3'd1);
      end
      default: ;
    endcase
    if (is_indexed(insn)) begin
      index_width = {1'b0, width_index(memory_eew(insn))};
      data_width  = {1'b0, width_index(model_sew())};
    end
    elem_shapes_cov.sample(access, {1'b0, width_index(memory_eew(insn))}, index_width, data_width,
                           fields, (fields != 4'd0) ? segment_addressing(insn) : 2'd0, ordered_form,
                           stride_kind);
  endfunction

  // Name the addressing mode of the accesses beyond unit stride, zero for the rest
  function automatic logic [2:0] memory_mode(logic [31:0] insn);
    bit segment;
    segment = insn[31:29] != 3'd0;
    case (insn[27:26])
      2'b01: return segment ? 3'd6 : 3'd2;
      2'b10: return segment ? 3'd5 : 3'd1;
      2'b11: return segment ? 3'd6 : 3'd3;
      default: begin
        if (is_load(insn) && insn[24:20] == 5'b10000) return 3'd7;
        if (segment && insn[24:20] == 5'd0) return 3'd4;
        return 3'd0;
      end
    endcase
  endfunction

  function automatic void sample_arith(issue_t issue, bit done, bit illegal);
    logic [31:0] insn;
    logic [2:0] f3;
    logic [5:0] f6;
    int unsigned sew;
    int unsigned lmul;
    insn = issue.insn;
    f3   = funct3(insn);
    f6   = funct6(insn);
    sew  = model_sew();
    lmul = model_lmul_registers();

    if (illegal && !model_vill()) sample_illegal_shape(insn, lmul);
    if (illegal && !model_vill() && model_vstart() != 0 && is_cross_lane(
            insn
        ) && (f6 == F6_VCOMPRESS && f3 == OPMVV || reduction(
            insn
        ))) begin
      random_permute_cov.sample(4'd0, 3'd4, 2'd0, 1'b1, 1'b0, 1'b1);
    end
    if (illegal && is_fp_op(insn) && model_frm() > 3'd4) begin
      random_fp_cov.sample(2'd0, KindNormal, 3'd7, 1'b1, 1'b0);
    end
    if (!done) return;

    // Scalar and whole-register moves at vl 0
    if (model_vl() == 0) begin
      if (f3 == OPMVV && f6 == F6_VWXUNARY0 && insn[19:15] == 5'd0) scalar_moves_cov.sample(3'd1);
      if (f3 == OPFVV && f6 == F6_VWFUNARY0 && insn[19:15] == 5'd0) scalar_moves_cov.sample(3'd2);
      if (f3 == OPMVX && f6 == F6_VWXUNARY0) scalar_moves_cov.sample(3'd3);
      if (f3 == OPFVF && f6 == F6_VWFUNARY0) scalar_moves_cov.sample(3'd4);
    end
    if (f3 == OPIVI && f6 == F6_VMVNR) begin
      if (model_vl() == 0) scalar_moves_cov.sample(3'd5);
      if (model_vstart() != 0) vmvnr_vstart_cov.sample(1'b1);
    end

    if (classify(insn) == ClassInt) sample_integer(insn, sew);
    if (is_fp_op(insn)) sample_fp(issue, sew);
    sample_layout(insn, lmul);

    // Legal widening overlap in the highest-numbered register of the destination
    if (is_widening(
            insn
        ) && !is_wide_source(
            insn
        ) && !model_vlmul() [2] &&
            (int'(insn[24:20]) == int'(insn[11:7]) + int'(lmul) || (has_vector_vs1(
            insn
        ) && int'(insn[19:15]) == int'(insn[11:7]) + int'(lmul)))) begin
      widening_overlap_cov.sample(2'd1, is_fp_op(insn));
    end

    // Reductions and gathers of the requirements' corner cases
    if (f3 == OPFVV && f6 == F6_VFREDOSUM && model_vl() % 4 != 0 && any_kind(
            insn[24:20], sew, KindQuietNan, KindSignalingNan
        )) begin
      vfredosum_nan_cov.sample(1'b1);
    end
    if (f6 == F6_VRGATHER && (f3 == OPIVV || f3 == OPIVX || f3 == OPIVI)) sample_gather(issue, sew);
    if (is_fp_op(insn)) sample_divide_convert(insn, sew);
    if (f3 != OPFVV && f3 != OPFVF) sample_multiply(issue, sew);
    if (is_cross_lane(insn)) sample_permute(issue, sew);
  endfunction

  // Divide, square root, estimates and conversions
  function automatic void sample_divide_convert(logic [31:0] insn, int unsigned sew);
    logic [3:0] operation;
    logic [4:0] code;
    code = insn[19:15];
    operation = 4'd0;
    case (funct6(
        insn
    ))
      F6_VFDIV: operation = 4'd1;
      F6_VFRDIV: operation = 4'd2;
      F6_VFUNARY1: begin
        if (code == 5'b00000) operation = 4'd3;
        if (code == 5'b00101) operation = 4'd4;
        if (code == 5'b00100) operation = 4'd5;
      end
      F6_VFUNARY0: operation = (code[4:3] == 2'b00) ? 4'd6 : (code[4:3] == 2'b01) ? 4'd7 : 4'd8;
      default: ;
    endcase
    if (operation == 4'd0) return;
    random_fdiv_cov.sample(operation, model_frm(), insn[25], operation == 4'd7 && sew == 8);

    // Widening conversion of an FP16 subnormal
    if (operation == 4'd7 && sew == 16 && code == 5'b01100 && any_kind(
            insn[24:20], sew, KindSubnormal, KindSubnormal
        )) begin
      subnormal_formats_cov.sample(2'd0, 1'b1);
    end
    if (operation <= 4'd5 && any_kind(insn[24:20], sew, KindSubnormal, KindSubnormal)) begin
      subnormal_formats_cov.sample(width_code(sew), 1'b0);
    end
  endfunction

  // Integer multiply, divide and fixed point, with the divide edge cases
  function automatic void sample_multiply(issue_t issue, int unsigned sew);
    logic [31:0] insn;
    logic [5:0] f6;
    logic [3:0] operation;
    bit opm;
    bit wide;
    insn = issue.insn;
    f6 = funct6(insn);
    opm = funct3(insn) == OPMVV || funct3(insn) == OPMVX;
    operation = 4'd0;
    if (opm) begin
      case (f6)
        6'b100101: operation = 4'd1;
        6'b100100, 6'b100110, 6'b100111: operation = 4'd2;
        6'b101001, 6'b101011, 6'b101101, 6'b101111: operation = 4'd3;
        6'b111000, 6'b111010, 6'b111011: operation = 4'd4;
        6'b111100, 6'b111101, 6'b111110, 6'b111111: operation = 4'd5;
        6'b100000, 6'b100001, 6'b100010, 6'b100011: operation = 4'd6;
        6'b001000, 6'b001001, 6'b001010, 6'b001011: operation = 4'd8;
        default: ;
      endcase
    end else begin
      case (f6)
        6'b100000, 6'b100001, 6'b100010, 6'b100011: operation = 4'd7;
        6'b100111: operation = (funct3(insn) == OPIVI) ? 4'd0 : 4'd9;
        6'b101010, 6'b101011: operation = 4'd10;
        6'b101110, 6'b101111: operation = 4'd11;
        default: ;
      endcase
    end
    if (operation == 4'd0) return;
    wide = operation == 4'd4 || operation == 4'd5 || operation == 4'd11;
    random_intmul_cov.sample(wide ? 4'd0 : operation, wide ? operation : 4'd0, 3'(width_index(sew)),
                             (operation >= 4'd7) ? 3'(model_vxrm()) : 3'd4, 2'(insn[25]), 1'b0);
    if (operation >= 4'd7 && !model_vxsat()) saturation_check = 1'b1;
    if (operation == 4'd6) sample_divide_edges(issue, sew);
  endfunction

  function automatic void sample_divide_edges(issue_t issue, int unsigned sew);
    logic [31:0] insn;
    logic [63:0] most_negative;
    logic [63:0] minus_one;
    bit by_zero;
    bit overflow;
    insn = issue.insn;
    most_negative = 64'd1 << (sew - 1);
    minus_one = (sew == 64) ? '1 : (64'd1 << sew) - 64'd1;
    by_zero = 1'b0;
    overflow = 1'b0;
    for (int i = model_vstart(); i < int'(model_vl()); i++) begin
      logic [63:0] divisor;
      divisor = (funct3(insn) == OPMVX) ? issue.rs1 & minus_one :
          model_element(insn[19:15], sew, i);
      if (divisor == '0) by_zero = 1'b1;
      if (divisor == minus_one && model_element(
              insn[24:20], sew, i
          ) == most_negative && funct6(
              insn
          ) [0]) begin
        overflow = 1'b1;
      end
    end
    int_div_edges_cov.sample(by_zero, overflow);
  endfunction

  // Cross-lane operations by class, with offsets past VLMAX
  function automatic void sample_permute(issue_t issue, int unsigned sew);
    logic [31:0] insn;
    logic [5:0] f6;
    logic [2:0] f3;
    logic [3:0] operation;
    longint unsigned vlmax;
    bit past;
    insn = issue.insn;
    f6 = funct6(insn);
    f3 = funct3(insn);
    operation = 4'd0;
    vlmax = 64'(VLEN) / 64'(sew);
    vlmax = model_vlmul() [2] ? vlmax >> (4'd8 - 4'(model_vlmul())) : vlmax << model_vlmul();
    past = 1'b0;
    if (f3 == OPMVV) begin
      if (f6[5:3] == 3'b000) operation = 4'd11;
      if (f6 == F6_VCOMPRESS) operation = 4'd7;
      if (f6 == F6_VWXUNARY0 && insn[19:15] != 5'd0) operation = 4'd10;
      if (f6 == F6_VMUNARY0) operation = (insn[19:15] == 5'b10000) ? 4'd8 : 4'd9;
    end else if (f3 == OPFVV) begin
      if (f6 != F6_VWFUNARY0) operation = 4'd12;
    end else if (f3 == OPFVF) begin
      if (f6 != F6_VWFUNARY0) operation = 4'd4;
    end else if (f3 == OPMVX) begin
      if (f6 != F6_VWXUNARY0) operation = 4'd3;
    end else if (f6 == F6_VRGATHER) begin
      operation = 4'd5;
      past = gather_past_vlmax(issue, sew, vlmax);
    end else if (f6[5:1] == 5'b11000) begin
      operation = 4'd11;
    end else if (f3 == OPIVV) begin
      operation = 4'd6;
    end else begin
      operation = f6[0] ? 4'd2 : 4'd1;
      past = (f3 == OPIVX) ? issue.rs1 >= vlmax : longint'(insn[19:15]) >= vlmax;
    end
    if (operation == 4'd0) return;
    random_permute_cov.sample(operation, model_vlmul(), width_index(sew), insn[25], past, 1'b0);
  endfunction

  // Rules that the shape of an illegal instruction shows
  function automatic void sample_illegal_shape(logic [31:0] insn, int unsigned lmul);
    if (is_widening(
            insn
        ) && !is_wide_source(
            insn
        ) && (insn[24:20] == insn[11:7] || (has_vector_vs1(
            insn
        ) && insn[19:15] == insn[11:7]))) begin
      widening_overlap_cov.sample(2'd2, is_fp_op(insn));
    end
  endfunction

  function automatic void sample_integer(logic [31:0] insn, int unsigned sew);
    logic [2:0] f3;
    logic [1:0] form;
    logic [6:0] operation;
    logic [4:0] shape;
    f3 = funct3(insn);
    operation = {(f3 == OPMVV || f3 == OPMVX), funct6(insn)};
    form = (f3 == OPIVV || f3 == OPMVV) ? 2'd0 : (f3 == OPIVI) ? 2'd2 : 2'd1;
    shape = {width_index(sew), model_vlmul()};
    random_int_cov.sample(operation, form, insn[25], shape);
  endfunction

  function automatic logic [1:0] width_index(int unsigned sew);
    return (sew == 8) ? 2'd0 : (sew == 16) ? 2'd1 : (sew == 32) ? 2'd2 : 2'd3;
  endfunction

  // BF16 operation of an OP-V word: 0 to 3 for the four instructions, -1 for any other
  function automatic int bf16_operation(logic [31:0] insn);
    if (funct3(insn) == OPFVV && funct6(insn) == F6_VFUNARY0) begin
      if (insn[19:15] == VS1_VFWCVTBF16_F_F) return 0;
      if (insn[19:15] == VS1_VFNCVTBF16_F_F) return 1;
    end
    if (funct6(insn) == F6_VFWMACCBF16) begin
      if (funct3(insn) == OPFVV) return 2;
      if (funct3(insn) == OPFVF) return 3;
    end
    return -1;
  endfunction

  // Name the reserved case of an element-group instruction, checked in the model's order
  function automatic logic [3:0] crypto_rule(logic [31:0] insn);
    spw_ref_crypto_pkg::crypto_dec_t d;
    int unsigned egs;
    int unsigned regs;
    bit sha2;
    bit sm3;
    d = spw_ref_crypto_pkg::crypto_decode(insn);
    if (!insn[25]) return 4'd1;
    if (!d.valid) return 4'd2;
    sha2 = spw_ref_crypto_pkg::is_sha2(d.op);
    sm3 = spw_ref_crypto_pkg::is_sm3(d.op);
    if (model_vill() || (sha2 ? !(model_sew() inside {32, 64}) : model_sew() != 32)) return 4'd3;
    egs = sm3 ? 8 : 4;
    if (model_vl() % egs != 0) return 4'd4;
    if (model_vstart() % egs != 0) return 4'd5;
    regs = model_lmul_registers();
    if (int'(d.vd) % regs != 0 || (!d.scalar && int'(d.vs2) % regs != 0)
        || (d.vs1_reg && int'(d.vs1) % regs != 0))
      return 4'd6;
    if (d.scalar && int'(d.vs2) >= int'(d.vd) && int'(d.vs2) < int'(d.vd) + regs) return 4'd7;
    if (sha2) return 4'd8;
    if (sm3) return 4'd9;
    return 4'd0;
  endfunction

  // Forms, shapes and reserved cases of the element-group instructions
  function automatic void sample_crypto(logic [31:0] insn, bit done, bit illegal);
    spw_ref_crypto_pkg::crypto_dec_t d;
    d = spw_ref_crypto_pkg::crypto_decode(insn);
    if (illegal) begin
      logic [3:0] rule;
      rule = crypto_rule(insn);
      crypto_reserved_cov.sample(rule, {rule == 4'd3, d.valid && spw_ref_crypto_pkg::is_sha2(d.op)});
    end
    if (!done || !d.valid) return;
    crypto_ops_cov.sample(7'(d.op), width_code(model_sew()), model_vlmul(), model_vl() == 0,
                          model_vstart() != 0);
  endfunction

  // Shapes, rounding modes, scalars and reserved widths of the BF16 instructions
  function automatic void sample_bf16(issue_t issue, bit done, bit illegal);
    int operation;
    bit overflows;
    bit subnormal;
    operation = bf16_operation(issue.insn);
    if (operation < 0 || model_vill()) return;
    if (illegal && model_sew() != 16)
      bf16_illegal_sew_cov.sample(2'(operation), width_code(model_sew()));
    if (!done) return;
    bf16_ops_cov.sample(2'(operation), model_vlmul(), issue.insn[25]);
    if (operation == 3) bf16_scalar_cov.sample(&issue.frs1[63:16]);
    if (operation != 1) return;

    // Look for FP32 sources that overflow at RNE and sources in the subnormal range
    overflows = 1'b0;
    subnormal = 1'b0;
    for (int i = model_vstart(); i < int'(model_vl()); i++) begin
      logic [63:0] value;
      value = model_element(issue.insn[24:20], 32, i);
      if (value[30:0] >= 31'h7f7f_8000 && value[30:0] < 31'h7f80_0000) overflows = 1'b1;
      if (value[30:23] == 8'h00 && value[22:0] != '0) subnormal = 1'b1;
    end
    bf16_narrow_cov.sample(model_frm(), 2'd0);
    if (overflows) bf16_narrow_cov.sample(model_frm(), 2'd1);
    if (subnormal) bf16_narrow_cov.sample(model_frm(), 2'd2);
  endfunction

  // Zvbb and Zvbc operation of an OP-V word: 0 to 8 for the Zvbb forms, 9 vwsll, 10 vclmul,
  // 11 vclmulh, -1 for any other
  function automatic int zvb_operation(logic [31:0] insn);
    logic [2:0] f3;
    logic [5:0] f6;
    f3 = funct3(insn);
    f6 = funct6(insn);
    if (f3 inside {OPIVV, OPIVX} && f6 == 6'b000001) return 0;
    if (f3 == OPMVV && f6 == 6'b010010) begin
      case (insn[19:15])
        5'b01010: return 1;
        5'b01000: return 2;
        5'b01001: return 3;
        5'b01100: return 4;
        5'b01101: return 5;
        5'b01110: return 6;
        default: return -1;
      endcase
    end
    if (f3 inside {OPIVV, OPIVX} && f6 == 6'b010101) return 7;
    if (f3 inside {OPIVV, OPIVX, OPIVI} && f6 == 6'b010100) return 8;
    if (f3 == OPIVI && f6 == 6'b010101) return 8;
    if (f3 inside {OPIVV, OPIVX, OPIVI} && f6 == 6'b110101) return 9;
    if (f3 inside {OPMVV, OPMVX} && f6 == 6'b001100) return 10;
    if (f3 inside {OPMVV, OPMVX} && f6 == 6'b001101) return 11;
    return -1;
  endfunction

  // Reserved case of a Zvbb or Zvbc instruction reported illegal, -1 if none applies
  function automatic int zvb_illegal_rule(logic [31:0] insn, int operation);
    int lmul;
    int vd;
    int vs2;
    int vs1;
    int dst_regs;
    int src_regs;
    if (model_vill()) return 9;
    lmul = model_vlmul() [2] ? int'(model_vlmul()) - 8 : int'(model_vlmul());
    vd = int'(insn[11:7]);
    vs2 = int'(insn[24:20]);
    vs1 = int'(insn[19:15]);
    if (operation >= 10 && model_sew() != 64) return int'(width_code(model_sew()));
    if (operation == 9) begin
      if (model_sew() == 64) return 3;
      if (lmul == 3) return 4;
      dst_regs = (lmul + 1 > 0) ? 1 << (lmul + 1) : 1;
      src_regs = (lmul > 0) ? 1 << lmul : 1;
      if (vd % dst_regs != 0 || vs2 % src_regs != 0) return 7;
      if (funct3(insn) == OPIVV && vs1 % src_regs != 0) return 7;
      if (vs2 == vd || (funct3(insn) == OPIVV && vs1 == vd)) return (lmul < 0) ? 6 : 5;
    end
    if (!insn[25] && vd == 0) return 8;
    return -1;
  endfunction

  // Shapes, amounts and reserved cases of the Zvbb and Zvbc instructions
  function automatic void sample_zvb(issue_t issue, bit done, bit illegal);
    int operation;
    int rule;
    logic [1:0] overlap;
    logic [63:0] amount;
    int unsigned sew;
    operation = zvb_operation(issue.insn);
    if (operation < 0) return;
    sew = model_sew();
    if (illegal) begin
      rule = zvb_illegal_rule(issue.insn, operation);
      if (rule >= 0) zvb_illegal_cov.sample(4'(rule));
      return;
    end
    if (!done) return;
    if (operation <= 8) begin
      zvbb_ops_cov.sample(4'(operation), width_code(sew), model_vlmul(), issue.insn[25]);
    end
    if (operation >= 10) begin
      zvbc_ops_cov.sample(2'((operation - 10) * 2 + (funct3(issue.insn) == OPMVX)), model_vlmul(),
                          issue.insn[25]);
    end
    if (operation == 8 && funct3(issue.insn) == OPIVI) zvbb_vror_imm_cov.sample(issue.insn[26]);

    // Scalar amounts against SEW and 2*SEW
    if (funct3(issue.insn) == OPIVX && operation inside {7, 8, 9}) begin
      amount = issue.rs1;
      zvbb_amounts_cov.sample((operation == 7) ? 2'd0 : (operation == 8) ? 2'd1 : 2'd2,
                              (amount >= 64'(2 * sew)) ? 2'd2 : (amount >= 64'(sew)) ? 2'd1 : 2'd0);
    end

    // A source register in the upper half of the vwsll destination
    if (operation == 9) begin
      overlap = 2'd0;
      if (issue.insn[24:20] > issue.insn[11:7] &&
          int'(issue.insn[24:20]) < int'(issue.insn[11:7]) + 2 * model_lmul_registers())
        overlap = 2'd1;
      if (funct3(issue.insn) == OPIVV && issue.insn[19:15] > issue.insn[11:7] &&
          int'(issue.insn[19:15]) < int'(issue.insn[11:7]) + 2 * model_lmul_registers())
        overlap = 2'd2;
      zvbb_wsll_cov.sample(width_code(sew), model_vlmul(), issue.insn[25], overlap);
    end
  endfunction

  // Operand kinds of every active element, and the rounding mode in force
  function automatic void sample_fp(issue_t issue, int unsigned sew);
    logic [31:0] insn;
    logic [5:0] seen;
    bit boxing;
    insn = issue.insn;
    seen = '0;
    for (int i = model_vstart(); i < int'(model_vl()); i++) begin
      int unsigned source_sew;
      source_sew = is_wide_source(insn) ? 2 * sew : sew;
      if (source_sew <= 64)
        seen[fp_kind(model_element(insn[24:20], source_sew, i), source_sew)] = 1'b1;
      if (funct3(insn) == OPFVV) seen[fp_kind(model_element(insn[19:15], sew, i), sew)] = 1'b1;
    end
    boxing = 1'b0;
    if (funct3(insn) == OPFVF) begin
      if (sew < 64 && (issue.frs1 | ((64'd1 << sew) - 64'd1)) != '1) boxing = 1'b1;
      else seen[fp_kind(issue.frs1, sew)] = 1'b1;
    end
    seen[KindNormal] = 1'b1;
    for (int kind = 0; kind < 6; kind++) begin
      if (seen[kind])
        random_fp_cov.sample(width_code(sew), fp_kind_e'(kind), model_frm(), 1'b0, boxing);
    end

    // Widening FMA with an FP16 subnormal source
    if (sew == 16 && seen[KindSubnormal]) begin
      case (funct6(
          insn
      ))
        F6_VFWMACC: fwmacc_subnormal_cov.sample(2'd1, model_frm());
        F6_VFWNMSAC: fwmacc_subnormal_cov.sample(2'd2, model_frm());
        F6_VFWMUL: fwmacc_subnormal_cov.sample(2'd3, model_frm());
        default: ;
      endcase
    end
  endfunction

  function automatic bit any_kind(logic [4:0] base, int unsigned sew, fp_kind_e first,
                                  fp_kind_e second);
    for (int i = 0; i < int'(model_vl()); i++) begin
      fp_kind_e kind;
      kind = fp_kind(model_element(base, sew, i), sew);
      if (kind == first || kind == second) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One register read in two layouts by one instruction
  function automatic void sample_layout(logic [31:0] insn, int unsigned lmul);
    logic [2:0] f3;
    bit vector_vs1;
    f3 = funct3(insn);
    vector_vs1 = f3 == OPIVV || f3 == OPMVV || f3 == OPFVV;
    if (insn[25] == 1'b0 && (insn[24:20] == 5'd0 || (vector_vs1 && insn[19:15] == 5'd0))) begin
      layout_cov.sample(3'd5);
    end
    if (is_widening(
            insn
        ) && !is_wide_source(
            insn
        ) && (overlaps(
            insn[11:7], 2 * lmul, insn[24:20], lmul
        ) || (vector_vs1 && overlaps(
            insn[11:7], 2 * lmul, insn[19:15], lmul
        )))) begin
      layout_cov.sample(3'd1);
    end
    if (is_wide_source(
            insn
        ) && vector_vs1 && overlaps(
            insn[24:20], 2 * lmul, insn[19:15], lmul
        )) begin
      layout_cov.sample(3'd4);
    end
    if (is_narrowing(insn) && overlaps(insn[11:7], lmul, insn[24:20], 2 * lmul)) begin
      layout_cov.sample(3'd2);
    end
    if (funct6(
            insn
        ) [5:3] == 3'b011 &&
            (f3 == OPIVV || f3 == OPIVX || f3 == OPIVI || f3 == OPFVV || f3 == OPFVF) && (overlaps(
            insn[11:7], 1, insn[24:20], lmul
        ) || (vector_vs1 && overlaps(
            insn[11:7], 1, insn[19:15], lmul
        )))) begin
      layout_cov.sample(3'd3);
    end
    if (funct3(
            insn
        ) == OPIVV && funct6(
            insn
        ) == F6_VMADC && (insn[11:7] == insn[24:20] || insn[11:7] == insn[19:15])) begin
      layout_cov.sample(3'd3);
    end
  endfunction

  function automatic bit reduction(logic [31:0] insn);
    logic [5:0] f6;
    f6 = funct6(insn);
    case (funct3(
        insn
    ))
      OPMVV:   return f6[5:3] == 3'b000;
      OPFVV:   return (f6[5:3] == 3'b000 && f6[0]) || f6 == F6_VFWREDUSUM || f6 == F6_VFWREDOSUM;
      OPIVV:   return f6[5:1] == 5'b11000;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit gather_past_vlmax(issue_t issue, int unsigned sew, longint unsigned vlmax);
    logic [31:0] insn;
    insn = issue.insn;
    case (funct3(
        insn
    ))
      OPIVX: return issue.rs1 >= vlmax;
      OPIVI: return longint'(insn[19:15]) >= vlmax;
      default: begin
        for (int i = 0; i < int'(model_vl()); i++) begin
          if (model_element(insn[19:15], sew, i) >= vlmax) return 1'b1;
        end
        return 1'b0;
      end
    endcase
  endfunction

  // Gather indices at or past VLMAX
  function automatic void sample_gather(issue_t issue, int unsigned sew);
    longint unsigned vlmax;
    vlmax = 64'(VLEN) / 64'(sew);
    vlmax = model_vlmul() [2] ? vlmax >> (4'd8 - 4'(model_vlmul())) : vlmax << model_vlmul();
    if (!gather_past_vlmax(issue, sew, vlmax)) return;
    case (funct3(
        issue.insn
    ))
      OPIVX:   vrgather_past_vlmax_cov.sample(2'd1);
      OPIVI:   vrgather_past_vlmax_cov.sample(2'd2);
      default: vrgather_past_vlmax_cov.sample(2'd0);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Bad inputs of the robustness list
  // ---------------------------------------------------------------------------

  function automatic void sample_robust(logic [1:0] illegal_kind, logic [1:0] configuration,
                                        logic [1:0] fp_input, logic [2:0] subnormal,
                                        logic [1:0] misaligned, logic [1:0] fault,
                                        logic [2:0] axi_error);
    random_robust_cov.sample(illegal_kind, configuration, fp_input, subnormal, misaligned, fault,
                             axi_error);
  endfunction

  // Rename the register fields of an instruction apart, keeping their alignment, so that only
  // overlaps between its groups change
  function automatic logic [31:0] registers_apart(logic [31:0] insn);
    logic [31:0] renamed;
    renamed = insn;
    renamed[11:7] = 5'd8 + 5'(insn[9:7]);
    if (is_arith(insn)) renamed[24:20] = 5'd16 + 5'(insn[22:20]);
    if (is_vector_mem(insn) && insn[26]) renamed[24:20] = 5'd16 + 5'(insn[22:20]);
    if (is_arith(insn) && has_vector_vs1(insn)) renamed[19:15] = 5'd24 + 5'(insn[17:15]);
    return renamed;
  endfunction

  // Name why an instruction is illegal, from the reference decoder: 1 reserved encoding, 2 an
  // EEW and LMUL combination, 3 an overlap, 0 anything else (vill, vstart, frm, CSRs)
  function automatic logic [1:0] illegal_kind(logic [31:0] insn);
    spw_ref_dec_pkg::dec_t decoded;
    logic [63:0] vtype;
    if (tb_top.model == null || !(is_arith(insn) || is_vector_mem(insn))) return 2'd0;
    decoded = spw_ref_dec_pkg::ref_dec::decode(insn);
    if (decoded.grp == spw_ref_dec_pkg::GRP_ILLEGAL) return 2'd1;
    vtype = tb_top.model.vtype;
    if (vtype[63]) return 2'd0;
    if (spw_ref_dec_pkg::ref_dec::insn_legal(insn, vtype, model_vl(), 0, 3'd0)) return 2'd0;
    if (spw_ref_dec_pkg::ref_dec::insn_legal(registers_apart(insn), vtype, model_vl(), 0, 3'd0)) begin
      return 2'd3;
    end
    return 2'd2;
  endfunction

  // FP operand kinds of the active body elements of one source group
  function automatic bit source_has(logic [31:0] insn, logic [4:0] base, int unsigned sew,
                                    fp_kind_e kind);
    for (int i = model_vstart(); i < int'(model_vl()); i++) begin
      if (!element_active(insn, i)) continue;
      if (fp_kind(model_element(base, sew, i), sew) == kind) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void sample_bad_input(issue_t issue, report_t report);
    logic [31:0] insn;
    logic [5:0] f6;
    logic [2:0] f3;
    bit done;
    bit whole;
    int unsigned sew;
    insn = issue.insn;
    f6 = funct6(insn);
    f3 = funct3(insn);
    done = report.status == RPT_DONE;
    sew = model_sew();
    whole = (is_vector_mem(insn) && insn[27:26] == 2'b00 && insn[24:20] == 5'b01000)
        || (is_arith(insn) && f3 == OPIVI && f6 == F6_VMVNR);

    // Illegal instructions and the configuration they met
    if (report.status == RPT_ILLEGAL) begin
      sample_robust(illegal_kind(insn), 0, 0, 0, 0, 0, 0);
      if (model_vill() && (is_arith(insn) || is_vector_mem(insn))) sample_robust(0, 2'd1, 0, 0, 0, 0, 0);
    end
    if (done && !whole && (is_arith(insn) || is_vector_mem(insn)) && !model_vill()) begin
      if (model_vl() == 0) sample_robust(0, 2'd2, 0, 0, 0, 0, 0);
      if (model_vstart() != 0 && model_vstart() >= model_vl()) sample_robust(0, 2'd3, 0, 0, 0, 0, 0);
    end

    // Traps of memory accesses
    if (report.status == RPT_MEM_TRAP) begin
      if (report.cause == CAUSE_LOAD_MISALIGNED) sample_robust(0, 0, 0, 0, 2'd1, 0, 0);
      else if (report.cause == CAUSE_STORE_MISALIGNED) sample_robust(0, 0, 0, 0, 2'd2, 0, 0);
      else sample_robust(0, 0, 0, 0, 0, (report.vstart == 0) ? 2'd1 : 2'd2, 0);
    end

    // Error record read back after the drain
    if (done && is_csr(insn) && insn[31:20] == CSR_SPWERRINFO && report.result[0]) begin
      sample_robust(0, 0, 0, 0, 0, 0, 3'd5);
    end

    if (!done || !is_fp_op(insn) || tb_top.model == null) return;
    sample_fp_input(issue, sew);
  endfunction

  // Signaling NaNs, boxing and subnormals of a completed FP instruction
  function automatic void sample_fp_input(issue_t issue, int unsigned sew);
    logic [31:0] insn;
    logic [5:0] f6;
    logic [4:0] code;
    int unsigned source_sew;
    bit conversion;
    bit widening;
    bit vs2_fp;
    insn = issue.insn;
    f6 = funct6(insn);
    code = insn[19:15];
    if (sew < 16) return;
    conversion = f6 == F6_VFUNARY0 && funct3(insn) == OPFVV;
    source_sew = (is_wide_source(insn) || (conversion && code[4:3] == 2'b10)) ? 2 * sew : sew;

    // Narrow FP sources of widening forms, widening reductions and widening conversions
    widening = (is_widening(insn) && !is_wide_source(insn)) || f6 == F6_VFWREDUSUM
        || f6 == F6_VFWREDOSUM || (conversion && code[4:3] == 2'b01 && code[2:1] != 2'b01);

    // vs2 holds integers for conversions from integer, and nothing for vfmv.v.f
    vs2_fp = !(conversion && code[2:1] == 2'b01) && !(f6 == 6'b010111 && insn[25]);

    if (funct3(insn) == OPFVF) begin
      if (sew < 64 && (issue.frs1 | ((64'd1 << sew) - 64'd1)) != '1) begin
        sample_robust(0, 0, 2'd3, 0, 0, 0, 0);
      end else begin
        if (fp_kind(issue.frs1, sew) == KindSignalingNan) sample_robust(0, 0, 2'd2, 0, 0, 0, 0);
        if (fp_kind(issue.frs1, sew) == KindSubnormal) begin
          sample_robust(0, 0, 0, 3'(width_code(sew)), 0, 0, 0);
          if (widening) sample_robust(0, 0, 0, 3'(width_code(sew)) + 3'd3, 0, 0, 0);
        end
      end
    end
    if (!vs2_fp || source_sew > 64 || model_vl() == 0) return;
    if (source_has(insn, insn[24:20], source_sew, KindSignalingNan)
        || (funct3(insn) == OPFVV && source_has(insn, insn[19:15], sew, KindSignalingNan))) begin
      sample_robust(0, 0, 2'd1, 0, 0, 0, 0);
    end
    if (source_has(insn, insn[24:20], source_sew, KindSubnormal)) begin
      sample_robust(0, 0, 0, 3'(width_code(source_sew)), 0, 0, 0);
      if (widening) sample_robust(0, 0, 0, 3'(width_code(sew)) + 3'd3, 0, 0, 0);
    end
  endfunction

endmodule

bind spw_vpu spw_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .issue_valid_i(issue_valid_i),
    .issue_ready_o(issue_ready_o),
    .issue_i(issue_i),
    .report_valid_o(report_valid_o),
    .report_ready_i(report_ready_i),
    .report_o(report_o),
    .flush_i(flush_i),
    .tlb_req_valid_o(tlb_req_valid_o),
    .tlb_req_ready_i(tlb_req_ready_i),
    .tlb_resp_valid_i(tlb_resp_valid_i),
    .tlb_resp_i(tlb_resp_i),
    .axi_req_o(axi_req_o),
    .axi_resp_i(axi_resp_i),
    .drain_req_i(drain_req_i),
    .drain_ack_o(drain_ack_o),
    .store_count_o(store_count_o),
    .err_irq_o(err_irq_o)
);
