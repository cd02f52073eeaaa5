// Dispatch internal types

package spw_dispatch_pkg;

  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;

  // How an instruction leaves dispatch
  typedef enum logic [1:0] {
    KIND_SEQ = 2'd0,
    KIND_VSET = 2'd1,
    KIND_CSR = 2'd2,
    KIND_ILLEGAL = 2'd3
  } insn_kind_e;

  // Shape of a vector operand before vtype is applied
  typedef enum logic [3:0] {
    SHAPE_NONE = 4'd0,
    SHAPE_SEW = 4'd1,
    SHAPE_WIDE = 4'd2,
    SHAPE_MASK = 4'd3,
    SHAPE_ELEM0 = 4'd4,
    SHAPE_EXT = 4'd5,
    SHAPE_EI16 = 4'd6,
    SHAPE_MEM = 4'd7,
    SHAPE_INDEX = 4'd8,
    SHAPE_WHOLE = 4'd9,
    SHAPE_WIDE_ELEM0 = 4'd10
  } opnd_shape_e;

  // Constraint on the vm bit
  typedef enum logic [1:0] {
    VM_ANY  = 2'd0,
    VM_ZERO = 2'd1,
    VM_ONE  = 2'd2
  } vm_rule_e;

  // Scalar operand source
  typedef enum logic [2:0] {
    SCALAR_NONE = 3'd0,
    SCALAR_X = 3'd1,
    SCALAR_F = 3'd2,
    SCALAR_SIMM = 3'd3,
    SCALAR_UIMM = 3'd4,
    SCALAR_UIMM6 = 3'd5
  } scalar_src_e;

  // Encoding-level description of one instruction
  typedef struct packed {
    logic known;
    logic supported;
    logic is_mem;
    logic is_store;
    mem_mode_e mem_mode;
    logic [2:0] nf;
    logic [1:0] mem_eew;
    unit_e unit;
    uop_code_t op;
    opnd_shape_e vd_shape;
    opnd_shape_e vs2_shape;
    opnd_shape_e vs1_shape;
    logic [1:0] ext_log;
    logic vd_is_src;
    vm_rule_e vm_rule;
    logic vs2_zero;
    logic v0_exempt;
    logic no_overlap;
    logic vs2_no_overlap;
    logic overlap_free;
    logic vstart_zero;
    logic [3:0] sew_ok;
    logic uses_rm;
    logic fp_scalar;
    scalar_src_e scalar_src;
    logic needs_vtype;
    logic wait_scalar;
    logic whole_move;
    logic [1:0] egs_log2;
  } insn_shape_t;

  // Operand after vtype is applied
  typedef struct packed {
    logic valid;
    vreg_t base;
    ew_e eew;
    logic mask;
    logic signed [3:0] emul_log2;
    logic [3:0] regs;
  } opnd_t;

  // Register set and wanted layout per register
  typedef logic [NUM_VREGS-1:0] vreg_mask_t;
  typedef layout_e [NUM_VREGS-1:0] layout_table_t;

  // Copy of one source group into a scratch slot
  typedef struct packed {
    logic valid;
    vreg_t base;
    logic [3:0] regs;
    layout_e layout;
  } copy_req_t;

  localparam int unsigned NUM_COPY_SLOTS = 2;
  localparam int unsigned COPY_COUNT_W = $clog2(NUM_COPY_SLOTS * MAX_LMUL + 1);

  // Layout bookkeeping of one instruction, prepared before the tag stage
  typedef struct packed {
    copy_req_t [NUM_COPY_SLOTS-1:0] copy;
    logic [COPY_COUNT_W-1:0] copy_total;
    vreg_mask_t want;
    layout_table_t want_layout;
    vreg_mask_t uniform;
    vreg_t uniform_base;
    layout_e uniform_layout;
    vreg_mask_t dst;
    vreg_t dst_base;
    logic [3:0] dst_regs;
    layout_e dst_layout;
    logic dst_copy;
  } layout_req_t;

  // CSR access prepared in decode
  typedef struct packed {
    logic [11:0] addr;
    logic [2:0] funct3;
    logic writes;
    xlen_t operand;
  } csr_access_t;

  // Decoded instruction between the decode and tag stages
  typedef struct packed {
    insn_kind_e kind;
    tag_t tag;
    logic [31:0] insn;
    logic is_mem;
    logic wait_scalar;
    logic result_valid;
    xlen_t result;
    vtype_t new_vtype;
    vinsn_t vinsn;
    mem_insn_t mem;
    layout_req_t layout;
  } dec_insn_t;

  // Report-queue entry written at allocation
  typedef struct packed {
    tag_t tag;
    logic internal;
    report_status_e status;
    xlen_t value;
    logic result_valid;
    logic wait_mem;
    logic wait_scalar;
    logic complete;
    logic is_vset;
    vtype_t vtype;
    logic clears_vstart;
    logic dst_valid;
    vreg_t dst_base;
    logic [3:0] dst_regs;
    layout_e dst_layout;
  } rq_entry_t;

  // State changes that follow a report handshake
  typedef struct packed {
    logic vset;
    vtype_t vtype;
    vl_t vl;
    logic vstart_valid;
    vl_t vstart;
    logic trim;
    vl_t new_vl;
  } rq_commit_t;

  // Issue FIFO in front of decode, its head being the decode stage
  localparam int unsigned ISSUE_DEPTH = 4;
  localparam int unsigned ISSUE_FILL_W = $clog2(ISSUE_DEPTH + 1);

  // Register stage to the sequencer and the LSU
  localparam int unsigned SEND_DEPTH = 2;
  localparam int unsigned SEND_FILL_W = $clog2(SEND_DEPTH + 1);

  // Memory instructions and stores held in dispatch: the issue handshake, the issue FIFO, the
  // tag stage and the register stage
  localparam int unsigned HELD_MEM_MAX = 1 + ISSUE_DEPTH + 1 + SEND_DEPTH;
  localparam int unsigned HELD_MEM_W = $clog2(HELD_MEM_MAX + 1);

  // One entry of the register stage
  typedef struct packed {
    vinsn_t insn;
    logic is_mem;
    mem_insn_t mem;
  } send_entry_t;

  // Layout of an element width code
  function automatic layout_e ew_layout(input ew_e ew);
    return layout_e'({1'b0, ew});
  endfunction

  // First register of a scratch slot
  function automatic preg_t scratch_base(input int unsigned slot);
    return preg_t'(NUM_VREGS + slot * SCRATCH_SLOT_REGS);
  endfunction

  // Registers of a group as a mask
  function automatic vreg_mask_t group_mask(input vreg_t base, input logic [3:0] regs);
    vreg_mask_t mask;
    for (int unsigned reg_index = 0; reg_index < NUM_VREGS; reg_index++) begin
      mask[reg_index] = (reg_index >= 32'(base)) && (reg_index < 32'(base) + 32'(regs));
    end
    return mask;
  endfunction

  // Reductions that fold in the lanes and end in the reduction unit
  function automatic logic split_reduction(input unit_e unit, input uop_code_t op);
    return (unit == UNIT_XLANE)
        && (((op >= uop_code_t'(XLN_RED_SUM)) && (op <= uop_code_t'(XLN_RED_WSUM)))
            || (op == uop_code_t'(XLN_RED_FUSUM)) || (op == uop_code_t'(XLN_RED_FMIN))
            || (op == uop_code_t'(XLN_RED_FMAX)) || (op == uop_code_t'(XLN_RED_FWUSUM)));
  endfunction

  function automatic logic widening_reduction(input uop_code_t op);
    return (op == uop_code_t'(XLN_RED_WSUMU)) || (op == uop_code_t'(XLN_RED_WSUM))
        || (op == uop_code_t'(XLN_RED_FWUSUM));
  endfunction

  function automatic logic fp_reduction(input uop_code_t op);
    return op >= uop_code_t'(XLN_RED_FUSUM);
  endfunction

  // Element-wise operation of the fold
  function automatic uop_code_t fold_op(input uop_code_t op);
    unique case (op)
      XLN_RED_AND: return INT_AND;
      XLN_RED_OR: return INT_OR;
      XLN_RED_XOR: return INT_XOR;
      XLN_RED_MINU: return INT_MINU;
      XLN_RED_MIN: return INT_MIN;
      XLN_RED_MAXU: return INT_MAXU;
      XLN_RED_MAX: return INT_MAX;
      XLN_RED_WSUMU: return INT_WADDU;
      XLN_RED_WSUM: return INT_WADD;
      XLN_RED_FUSUM, XLN_RED_FWUSUM: return FPU_ADD;
      XLN_RED_FMIN: return FPU_MIN;
      XLN_RED_FMAX: return FPU_MAX;
      default: return INT_ADD;
    endcase
  endfunction

  // Start value of every accumulator slot, at the accumulator width
  function automatic xlen_t fold_identity(input uop_code_t op, input ew_e acc_ew, input rm_e frm);
    xlen_t ones;
    xlen_t sign;
    ones = xlen_t'('1) >> (XLEN - (8 << acc_ew));
    sign = ones ^ (ones >> 1);
    unique case (op)
      XLN_RED_AND, XLN_RED_MINU: return ones;
      XLN_RED_MIN: return ones >> 1;
      XLN_RED_MAX: return sign;
      // A sum of only negative zeros stays -0.0, and -0.0 is the identity except under RDN
      XLN_RED_FUSUM, XLN_RED_FWUSUM: return (frm == RM_RDN) ? '0 : sign;
      XLN_RED_FMIN, XLN_RED_FMAX: begin
        unique case (acc_ew)
          EW16: return xlen_t'(F16_QNAN);
          EW32: return xlen_t'(F32_QNAN);
          default: return xlen_t'(F64_QNAN);
        endcase
      end
      default: return '0;
    endcase
  endfunction

  // Accumulator register as an operand
  function automatic vopnd_t acc_opnd(input logic acc_sel, input ew_e acc_ew);
    vopnd_t opnd;
    opnd = '0;
    opnd.valid = 1'b1;
    opnd.base = preg_t'(ACC_VREG_BASE) + preg_t'(acc_sel);
    opnd.eew = acc_ew;
    return opnd;
  endfunction

  // Fold instruction of a split reduction, accumulating the source group into one accumulator
  function automatic vinsn_t fold_insn(input vinsn_t red, input logic acc_sel);
    vinsn_t fold;
    ew_e acc_ew;
    logic wide;
    wide = widening_reduction(red.op);
    acc_ew = ew_e'(2'(red.sew) + 2'(wide));
    fold = red;
    fold.unit = fp_reduction(red.op) ? UNIT_FPU : UNIT_INT;
    fold.op = fold_op(red.op);
    fold.fold = 1'b1;
    fold.vd = acc_opnd(acc_sel, acc_ew);
    fold.vd_is_src = 1'b0;
    fold.scalar_op = 1'b0;
    fold.scalar = fold_identity(red.op, acc_ew, red.frm);
    fold.wide_dst = wide;
    fold.wide_vs2 = wide;
    fold.narrow = 1'b0;
    fold.ext_ratio = '0;
    fold.mask_dst = 1'b0;
    fold.nf = '0;
    fold.evl = red.vl;
    if (wide) begin
      fold.vs1 = red.vs2;
      fold.vs2 = acc_opnd(acc_sel, acc_ew);
    end else begin
      fold.vs1 = acc_opnd(acc_sel, acc_ew);
    end
    return fold;
  endfunction

  // Combine instruction, which reads the accumulator in place of the source group
  function automatic vinsn_t combine_insn(input vinsn_t red, input logic acc_sel);
    vinsn_t combine;
    combine = red;
    combine.vs2 = acc_opnd(acc_sel, ew_e'(2'(red.sew) + 2'(widening_reduction(red.op))));
    return combine;
  endfunction

endpackage
