// Port structs between the core, the units and the lanes

package spw_if_pkg;

  import spw_pkg::*;
  import spw_fp_pkg::*;

  // ---------------------------------------------------------------------------
  // Core boundary
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] insn;
    xlen_t rs1;
    xlen_t rs2;
    xlen_t frs1;
    tag_t tag;
  } issue_t;

  typedef enum logic [1:0] {
    RPT_DONE = 2'd0,
    RPT_ILLEGAL = 2'd1,
    RPT_MEM_TRAP = 2'd2
  } report_status_e;

  typedef struct packed {
    tag_t tag;
    report_status_e status;
    logic [5:0] cause;
    xlen_t tval;
    vl_t vstart;
    logic result_valid;
    xlen_t result;
  } report_t;

  // Exception causes
  localparam logic [5:0] CAUSE_ILLEGAL_INSN = 6'd2;
  localparam logic [5:0] CAUSE_LOAD_MISALIGNED = 6'd4;
  localparam logic [5:0] CAUSE_LOAD_ACCESS = 6'd5;
  localparam logic [5:0] CAUSE_STORE_MISALIGNED = 6'd6;
  localparam logic [5:0] CAUSE_STORE_ACCESS = 6'd7;
  localparam logic [5:0] CAUSE_LOAD_PAGE_FAULT = 6'd13;
  localparam logic [5:0] CAUSE_STORE_PAGE_FAULT = 6'd15;

  // ---------------------------------------------------------------------------
  // Translation port
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic is_store;
  } tlb_req_t;

  typedef enum logic [1:0] {
    TLB_OK = 2'd0,
    TLB_PAGE_FAULT = 2'd1,
    TLB_ACCESS_FAULT = 2'd2
  } tlb_fault_e;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    tlb_fault_e fault;
  } tlb_resp_t;

  // ---------------------------------------------------------------------------
  // AXI4 manager port
  // ---------------------------------------------------------------------------

  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    axi_id_t id;
    axi_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    axi_data_t data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   ar_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   r_valid;
    axi_r_t r;
  } axi_resp_t;

  // ---------------------------------------------------------------------------
  // Execution units and their operation codes
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    UNIT_NONE  = 3'd0,
    UNIT_FMA   = 3'd1,
    UNIT_FPU   = 3'd2,
    UNIT_INT   = 3'd3,
    UNIT_LOAD  = 3'd4,
    UNIT_STORE = 3'd5,
    UNIT_XLANE = 3'd6
  } unit_e;

  typedef logic [6:0] uop_code_t;

  typedef enum logic [6:0] {
    INT_ADD = 7'd0,
    INT_SUB = 7'd1,
    INT_RSUB = 7'd2,
    INT_ADC = 7'd3,
    INT_SBC = 7'd4,
    INT_MADC = 7'd5,
    INT_MSBC = 7'd6,
    INT_AND = 7'd7,
    INT_OR = 7'd8,
    INT_XOR = 7'd9,
    INT_SLL = 7'd10,
    INT_SRL = 7'd11,
    INT_SRA = 7'd12,
    INT_MSEQ = 7'd13,
    INT_MSNE = 7'd14,
    INT_MSLTU = 7'd15,
    INT_MSLT = 7'd16,
    INT_MSLEU = 7'd17,
    INT_MSLE = 7'd18,
    INT_MSGTU = 7'd19,
    INT_MSGT = 7'd20,
    INT_MINU = 7'd21,
    INT_MIN = 7'd22,
    INT_MAXU = 7'd23,
    INT_MAX = 7'd24,
    INT_MERGE = 7'd25,
    INT_MV = 7'd26,
    INT_WADDU = 7'd27,
    INT_WADD = 7'd28,
    INT_WSUBU = 7'd29,
    INT_WSUB = 7'd30,
    INT_ZEXT = 7'd31,
    INT_SEXT = 7'd32,
    INT_NSRL = 7'd33,
    INT_NSRA = 7'd34,
    INT_VID = 7'd35,
    INT_MAND = 7'd36,
    INT_MNAND = 7'd37,
    INT_MANDN = 7'd38,
    INT_MXOR = 7'd39,
    INT_MOR = 7'd40,
    INT_MNOR = 7'd41,
    INT_MORN = 7'd42,
    INT_MXNOR = 7'd43,
    INT_ANDN = 7'd44,
    INT_BREV = 7'd45,
    INT_BREV8 = 7'd46,
    INT_REV8 = 7'd47,
    INT_CLZ = 7'd48,
    INT_CTZ = 7'd49,
    INT_CPOP = 7'd50,
    INT_ROL = 7'd51,
    INT_ROR = 7'd52,
    INT_WSLL = 7'd53,
    INT_MUL = 7'd64,
    INT_MULH = 7'd65,
    INT_MULHU = 7'd66,
    INT_MULHSU = 7'd67,
    INT_MACC = 7'd68,
    INT_NMSAC = 7'd69,
    INT_MADD = 7'd70,
    INT_NMSUB = 7'd71,
    INT_WMUL = 7'd72,
    INT_WMULU = 7'd73,
    INT_WMULSU = 7'd74,
    INT_WMACC = 7'd75,
    INT_WMACCU = 7'd76,
    INT_WMACCSU = 7'd77,
    INT_WMACCUS = 7'd78,
    INT_DIVU = 7'd80,
    INT_DIV = 7'd81,
    INT_REMU = 7'd82,
    INT_REM = 7'd83,
    INT_CLMUL = 7'd88,
    INT_CLMULH = 7'd89,
    INT_SADDU = 7'd96,
    INT_SADD = 7'd97,
    INT_SSUBU = 7'd98,
    INT_SSUB = 7'd99,
    INT_AADDU = 7'd100,
    INT_AADD = 7'd101,
    INT_ASUBU = 7'd102,
    INT_ASUB = 7'd103,
    INT_SMUL = 7'd104,
    INT_SSRL = 7'd105,
    INT_SSRA = 7'd106,
    INT_NCLIPU = 7'd107,
    INT_NCLIP = 7'd108
  } int_op_e;

  typedef enum logic [6:0] {
    FPU_ADD = 7'd0,
    FPU_SUB = 7'd1,
    FPU_RSUB = 7'd2,
    FPU_MIN = 7'd3,
    FPU_MAX = 7'd4,
    FPU_MFEQ = 7'd5,
    FPU_MFNE = 7'd6,
    FPU_MFLT = 7'd7,
    FPU_MFLE = 7'd8,
    FPU_MFGT = 7'd9,
    FPU_MFGE = 7'd10,
    FPU_CLASS = 7'd11,
    FPU_SGNJ = 7'd12,
    FPU_SGNJN = 7'd13,
    FPU_SGNJX = 7'd14,
    FPU_MERGE = 7'd15,
    FPU_MV = 7'd16,
    FPU_CVT_XU_F = 7'd32,
    FPU_CVT_X_F = 7'd33,
    FPU_CVT_RTZ_XU_F = 7'd34,
    FPU_CVT_RTZ_X_F = 7'd35,
    FPU_CVT_F_XU = 7'd36,
    FPU_CVT_F_X = 7'd37,
    FPU_CVT_F_F = 7'd38,
    FPU_CVT_ROD_F_F = 7'd39,
    FPU_REC7 = 7'd40,
    FPU_RSQRT7 = 7'd41,
    FPU_CVT_BF16 = 7'd42,
    FPU_DIV = 7'd48,
    FPU_RDIV = 7'd49,
    FPU_SQRT = 7'd50
  } fpu_op_e;

  typedef enum logic [6:0] {
    FMA_MACC  = 7'd0,
    FMA_NMACC = 7'd1,
    FMA_MSAC  = 7'd2,
    FMA_NMSAC = 7'd3,
    FMA_MADD  = 7'd4,
    FMA_NMADD = 7'd5,
    FMA_MSUB  = 7'd6,
    FMA_NMSUB = 7'd7,
    FMA_MUL   = 7'd8,
    FMA_WMACC_BF16 = 7'd9
  } fma_op_e;

  typedef enum logic [6:0] {
    XLN_RESHUFFLE = 7'd0,
    XLN_MV_X_S = 7'd1,
    XLN_MV_S_X = 7'd2,
    XLN_FMV_F_S = 7'd3,
    XLN_FMV_S_F = 7'd4,
    XLN_MV_NR = 7'd5,
    XLN_SLIDEUP = 7'd16,
    XLN_SLIDEDOWN = 7'd17,
    XLN_SLIDE1UP = 7'd18,
    XLN_SLIDE1DOWN = 7'd19,
    XLN_FSLIDE1UP = 7'd20,
    XLN_FSLIDE1DOWN = 7'd21,
    XLN_RGATHER = 7'd22,
    XLN_RGATHEREI16 = 7'd23,
    XLN_COMPRESS = 7'd24,
    XLN_IOTA = 7'd25,
    XLN_CPOP = 7'd26,
    XLN_FIRST = 7'd27,
    XLN_MSBF = 7'd28,
    XLN_MSIF = 7'd29,
    XLN_MSOF = 7'd30,
    XLN_RED_SUM = 7'd32,
    XLN_RED_AND = 7'd33,
    XLN_RED_OR = 7'd34,
    XLN_RED_XOR = 7'd35,
    XLN_RED_MINU = 7'd36,
    XLN_RED_MIN = 7'd37,
    XLN_RED_MAXU = 7'd38,
    XLN_RED_MAX = 7'd39,
    XLN_RED_WSUMU = 7'd40,
    XLN_RED_WSUM = 7'd41,
    XLN_RED_FUSUM = 7'd48,
    XLN_RED_FOSUM = 7'd49,
    XLN_RED_FMIN = 7'd50,
    XLN_RED_FMAX = 7'd51,
    XLN_RED_FWUSUM = 7'd52,
    XLN_RED_FWOSUM = 7'd53,
    XLN_AESEF_VV = 7'd64,
    XLN_AESEF_VS = 7'd65,
    XLN_AESEM_VV = 7'd66,
    XLN_AESEM_VS = 7'd67,
    XLN_AESDF_VV = 7'd68,
    XLN_AESDF_VS = 7'd69,
    XLN_AESDM_VV = 7'd70,
    XLN_AESDM_VS = 7'd71,
    XLN_AESZ_VS = 7'd72,
    XLN_AESKF1 = 7'd73,
    XLN_AESKF2 = 7'd74,
    XLN_SHA2MS = 7'd80,
    XLN_SHA2CH = 7'd81,
    XLN_SHA2CL = 7'd82,
    XLN_GHSH = 7'd88,
    XLN_GMUL = 7'd89,
    XLN_SM4K = 7'd96,
    XLN_SM4R_VV = 7'd97,
    XLN_SM4R_VS = 7'd98,
    XLN_SM3ME = 7'd104,
    XLN_SM3C = 7'd105
  } xlane_op_e;

  // Fixed unit latencies, from the cycle a micro-op enters a unit to the cycle its result leaves
  localparam int unsigned FMA_LATENCY = 5;
  localparam int unsigned FP_ADD_LATENCY = 2;
  localparam int unsigned FCVT_LATENCY = 3;
  localparam int unsigned FDIV_LATENCY_F16 = 9;
  localparam int unsigned FDIV_LATENCY_F32 = 13;
  localparam int unsigned FDIV_LATENCY_F64 = 20;
  localparam int unsigned INT_ALU_LATENCY = 2;
  localparam int unsigned INT_MUL_LATENCY = 3;
  localparam int unsigned IDIV_LATENCY_E8 = 6;
  localparam int unsigned IDIV_LATENCY_E16 = 10;
  localparam int unsigned IDIV_LATENCY_E32 = 18;
  localparam int unsigned IDIV_LATENCY_E64 = 34;

  // Latency of an FPU port micro-op
  function automatic int unsigned fpu_latency(input uop_code_t op, input ew_e sew);
    if (op >= uop_code_t'(FPU_DIV)) begin
      unique case (sew)
        EW16: return FDIV_LATENCY_F16;
        EW32: return FDIV_LATENCY_F32;
        default: return FDIV_LATENCY_F64;
      endcase
    end
    if (op >= uop_code_t'(FPU_CVT_XU_F)) begin
      return FCVT_LATENCY;
    end
    return FP_ADD_LATENCY;
  endfunction

  // Latency of an integer port micro-op
  function automatic int unsigned int_latency(input uop_code_t op, input ew_e sew);
    if ((op >= uop_code_t'(INT_DIVU)) && (op <= uop_code_t'(INT_REM))) begin
      unique case (sew)
        EW8: return IDIV_LATENCY_E8;
        EW16: return IDIV_LATENCY_E16;
        EW32: return IDIV_LATENCY_E32;
        default: return IDIV_LATENCY_E64;
      endcase
    end
    if (((op >= uop_code_t'(INT_MUL)) && (op <= uop_code_t'(INT_WMACCUS)))
        || (op == uop_code_t'(INT_SMUL)) || (op == uop_code_t'(INT_CLMUL))
        || (op == uop_code_t'(INT_CLMULH))) begin
      return INT_MUL_LATENCY;
    end
    return INT_ALU_LATENCY;
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch to sequencer
  // ---------------------------------------------------------------------------

  // Register operand: physical base register, element width of its layout and group size
  typedef struct packed {
    logic valid;
    preg_t base;
    ew_e eew;
    logic mask_layout;
    logic [1:0] emul_log2;
  } vopnd_t;

  typedef struct packed {
    iid_t iid;
    unit_e unit;
    uop_code_t op;
    vopnd_t vd;
    vopnd_t vs1;
    vopnd_t vs2;
    logic vd_is_src;
    logic vm;
    logic scalar_op;
    xlen_t scalar;
    ew_e sew;
    logic wide_dst;
    logic wide_vs2;
    logic narrow;
    logic [1:0] ext_ratio;
    logic mask_dst;
    logic fold;
    logic [2:0] nf;
    vl_t vl;
    vl_t vstart;
    vl_t evl;
    rm_e frm;
    logic [1:0] vxrm;
    layout_e src_layout;
    layout_e dst_layout;
    vl_t vlmax;
  } vinsn_t;

  // ---------------------------------------------------------------------------
  // Dispatch to load-store unit
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    MEM_UNIT = 3'd0,
    MEM_STRIDED = 3'd1,
    MEM_INDEXED = 3'd2,
    MEM_INDEXED_ORD = 3'd3,
    MEM_WHOLE = 3'd4,
    MEM_MASK = 3'd5,
    MEM_FOF = 3'd6
  } mem_mode_e;

  typedef struct packed {
    iid_t iid;
    tag_t tag;
    logic is_store;
    mem_mode_e mode;
    ew_e eew;
    ew_e sew;
    logic [2:0] nf;
    logic [1:0] emul_log2;
    logic vm;
    vreg_t vd;
    vreg_t vs2;
    layout_e data_layout;
    layout_e index_layout;
    layout_e mask_layout;
    xlen_t base;
    xlen_t stride;
    vl_t evl;
    vl_t vstart;
  } mem_insn_t;

  // Translation outcome of one memory instruction
  typedef struct packed {
    iid_t iid;
    logic trap;
    logic [5:0] cause;
    xlen_t tval;
    vl_t vstart;
    logic trim;
    vl_t new_vl;
  } mem_report_t;

  // ---------------------------------------------------------------------------
  // Completion and scalar results
  // ---------------------------------------------------------------------------

  typedef struct packed {
    iid_t iid;
    fflags_t fflags;
    logic vxsat;
  } complete_t;

  typedef struct packed {
    iid_t  iid;
    xlen_t value;
  } scalar_result_t;

  // ---------------------------------------------------------------------------
  // Lane ports
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    PORT_FMA = 3'd0,
    PORT_FPU = 3'd1,
    PORT_INT = 3'd2,
    PORT_LSU_RD = 3'd3,
    PORT_LSU_WR = 3'd4,
    PORT_XLN_RD = 3'd5,
    PORT_XLN_WR = 3'd6
  } lane_port_e;

  localparam int unsigned NUM_PORTS = 7;

  // EG index of a micro-op, one bit wider than eg_idx_t for the 32 steps of a widening fold
  typedef logic [EG_IDX_W:0] uop_eg_t;

  // Micro-op for the FMA, FPU and integer ports, broadcast to every lane
  typedef struct packed {
    iid_t iid;
    uop_code_t op;
    ew_e sew;
    logic wide_dst;
    logic wide_vs2;
    logic narrow;
    logic [1:0] ext_ratio;
    logic [2:0] src_part;
    word_idx_t vd_word;
    word_idx_t vs1_word;
    word_idx_t vs2_word;
    logic rd_vs1;
    logic rd_vs2;
    logic rd_vd;
    logic scalar_op;
    xlen_t scalar;
    logic masked;
    uop_eg_t eg;
    vl_t vstart;
    vl_t vl;
    rm_e frm;
    logic [1:0] vxrm;
    logic mask_dst;
    logic mask_first;
    logic mask_last;
  } uop_t;

  // Raw word read for the LSU and cross-lane ports
  typedef struct packed {
    iid_t iid;
    word_idx_t word;
  } raw_rd_t;

  // Raw word write for the LSU and cross-lane ports, one per lane
  typedef struct packed {
    iid_t iid;
    word_idx_t word;
    lane_word_t data;
    lane_be_t be;
  } raw_wr_t;

  // Per-lane progress report, one cycle per event
  typedef struct packed {
    logic [NUM_PORTS-1:0] read_done;
    logic [NUM_PORTS-1:0] write_done;
    fflags_t fma_fflags;
    fflags_t fpu_fflags;
    logic int_vxsat;
  } lane_report_t;

  // ---------------------------------------------------------------------------
  // Load-store unit and sequencer
  // ---------------------------------------------------------------------------

  // Lane write grant for one element group of a load
  typedef struct packed {
    iid_t iid;
    eg_idx_t eg;
    word_idx_t word;
  } ldw_grant_t;

  // Element groups of one load, in grant order, whose data is in the load buffer. A load the
  // LSU no longer holds shows the all-ones value, so any grant for it is accepted.
  typedef logic [EG_IDX_W:0] ldw_count_t;
  localparam ldw_count_t LDW_COUNT_ALL = '1;

  typedef enum logic [1:0] {
    LSU_RD_DATA  = 2'd0,
    LSU_RD_INDEX = 2'd1,
    LSU_RD_MASK  = 2'd2
  } lsu_rd_kind_e;

  // Register read for the LSU (store data, indices, mask)
  typedef struct packed {
    iid_t iid;
    lsu_rd_kind_e kind;
    eg_idx_t eg;
    word_idx_t word;
  } lsu_rd_req_t;

  // ---------------------------------------------------------------------------
  // Trap control
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic valid;
    logic overflow;
    logic is_write;
    logic [1:0] resp;
    tag_t tag;
    logic [PADDR_W-1:0] addr;
  } err_record_t;

endpackage
