// Sparwood-VPU configuration

package spw_pkg;

  // Configuration struct
  typedef struct packed {
    int unsigned vlen;
    int unsigned elen;
    int unsigned num_lanes;
    int unsigned num_vregs;
    int unsigned num_scratch_vregs;
    int unsigned num_acc_vregs;
    int unsigned window_depth;
    int unsigned lane_queue_depth;
    int unsigned read_slots;
    int unsigned write_slots;
    int unsigned tag_width;
    int unsigned vaddr_width;
    int unsigned paddr_width;
    int unsigned page_bits;
    int unsigned axi_data_width;
    int unsigned axi_id_width;
    int unsigned max_burst_beats;
  } spw_cfg_t;

  localparam spw_cfg_t SpwDefaultCfg = '{
      vlen: 512,
      elen: 64,
      num_lanes: 4,
      num_vregs: 32,
      num_scratch_vregs: 16,
      num_acc_vregs: 2,
      window_depth: 32,
      lane_queue_depth: 8,
      read_slots: 32,
      write_slots: 16,
      tag_width: 8,
      vaddr_width: 64,
      paddr_width: 56,
      page_bits: 12,
      axi_data_width: 256,
      axi_id_width: 5,
      max_burst_beats: 8
  };

  // Derived sizes
  localparam int unsigned VLEN = SpwDefaultCfg.vlen;
  localparam int unsigned VLENB = VLEN / 8;
  localparam int unsigned ELEN = SpwDefaultCfg.elen;
  localparam int unsigned NUM_LANES = SpwDefaultCfg.num_lanes;
  localparam int unsigned NUM_VREGS = SpwDefaultCfg.num_vregs;
  // Hidden scratch registers follow v31, in two copy slots of up to one LMUL=8 group each
  localparam int unsigned NUM_SCRATCH_VREGS = SpwDefaultCfg.num_scratch_vregs;
  // Reduction accumulators follow the scratch registers and are used in turn
  localparam int unsigned NUM_ACC_VREGS = SpwDefaultCfg.num_acc_vregs;
  localparam int unsigned ACC_VREG_BASE = NUM_VREGS + NUM_SCRATCH_VREGS;
  localparam int unsigned NUM_PREGS = ACC_VREG_BASE + NUM_ACC_VREGS;
  localparam int unsigned PREG_W = $clog2(NUM_PREGS);
  localparam int unsigned SCRATCH_SLOT_REGS = NUM_SCRATCH_VREGS / 2;
  localparam int unsigned LANE_WORD_W = ELEN;
  localparam int unsigned LANE_WORD_BYTES = LANE_WORD_W / 8;
  localparam int unsigned EG_W = NUM_LANES * LANE_WORD_W;
  localparam int unsigned EG_BYTES = EG_W / 8;
  localparam int unsigned WORDS_PER_REG = VLEN / EG_W;
  localparam int unsigned NUM_WORDS = NUM_PREGS * WORDS_PER_REG;
  localparam int unsigned WORD_IDX_W = $clog2(NUM_WORDS);
  localparam int unsigned LANE_REG_W = VLEN / NUM_LANES;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_DEPTH = NUM_WORDS / NUM_BANKS;
  localparam int unsigned BANK_IDX_W = $clog2(BANK_DEPTH);
  localparam int unsigned MAX_LMUL = 8;
  localparam int unsigned MAX_EGS = MAX_LMUL * WORDS_PER_REG;
  localparam int unsigned EG_IDX_W = $clog2(MAX_EGS);
  localparam int unsigned VLMAX_MAX = MAX_LMUL * VLEN / 8;
  localparam int unsigned VL_W = $clog2(VLMAX_MAX + 1);
  localparam int unsigned WINDOW_DEPTH = SpwDefaultCfg.window_depth;
  localparam int unsigned IID_W = $clog2(WINDOW_DEPTH);
  localparam int unsigned LANE_QUEUE_DEPTH = SpwDefaultCfg.lane_queue_depth;
  localparam int unsigned TAG_W = SpwDefaultCfg.tag_width;
  localparam int unsigned XLEN = 64;
  localparam int unsigned FLEN = 64;
  localparam int unsigned VADDR_W = SpwDefaultCfg.vaddr_width;
  localparam int unsigned PADDR_W = SpwDefaultCfg.paddr_width;
  localparam int unsigned PAGE_BITS = SpwDefaultCfg.page_bits;
  localparam int unsigned VPN_W = VADDR_W - PAGE_BITS;
  localparam int unsigned PPN_W = PADDR_W - PAGE_BITS;
  localparam int unsigned AXI_ADDR_W = PADDR_W;
  localparam int unsigned AXI_DATA_W = SpwDefaultCfg.axi_data_width;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = SpwDefaultCfg.axi_id_width;
  localparam int unsigned READ_SLOTS = SpwDefaultCfg.read_slots;
  localparam int unsigned WRITE_SLOTS = SpwDefaultCfg.write_slots;
  localparam int unsigned MAX_BURST_BEATS = SpwDefaultCfg.max_burst_beats;

  // Common scalar types
  typedef logic [IID_W-1:0] iid_t;
  typedef logic [WINDOW_DEPTH-1:0] iid_mask_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [VL_W-1:0] vl_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [EG_IDX_W-1:0] eg_idx_t;
  typedef logic [LANE_WORD_W-1:0] lane_word_t;
  typedef logic [LANE_WORD_BYTES-1:0] lane_be_t;
  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [4:0] vreg_t;
  typedef logic [PREG_W-1:0] preg_t;

  // Element width code, SEW = 8 << code
  typedef enum logic [1:0] {
    EW8  = 2'd0,
    EW16 = 2'd1,
    EW32 = 2'd2,
    EW64 = 2'd3
  } ew_e;

  // Register layout tag
  typedef enum logic [2:0] {
    LAYOUT_E8   = 3'd0,
    LAYOUT_E16  = 3'd1,
    LAYOUT_E32  = 3'd2,
    LAYOUT_E64  = 3'd3,
    LAYOUT_MASK = 3'd4
  } layout_e;

  // vtype.vlmul encoding
  typedef enum logic [2:0] {
    LMUL_1 = 3'b000,
    LMUL_2 = 3'b001,
    LMUL_4 = 3'b010,
    LMUL_8 = 3'b011,
    LMUL_RSVD = 3'b100,
    LMUL_F8 = 3'b101,
    LMUL_F4 = 3'b110,
    LMUL_F2 = 3'b111
  } lmul_e;

  typedef struct packed {
    logic vill;
    logic vma;
    logic vta;
    logic [2:0] vsew;
    lmul_e vlmul;
  } vtype_t;

  // Bank of register word n
  function automatic logic [1:0] word_bank(input word_idx_t word);
    logic [WORD_IDX_W-1:0] sum;
    sum = word + (word >> 2) + (word >> 4);
    return sum[1:0];
  endfunction

  // Row of register word n inside its bank
  function automatic logic [BANK_IDX_W-1:0] word_row(input word_idx_t word);
    return word[WORD_IDX_W-1:2];
  endfunction

  // Elements of one lane word at a width code
  function automatic int unsigned lane_elems(input ew_e ew);
    return LANE_WORD_W >> (3 + ew);
  endfunction

endpackage
