// Lane types and helpers

package spw_lane_pkg;

  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;

  localparam int unsigned NUM_OPERANDS = 4;
  localparam int unsigned MAX_SLOTS = 8;
  localparam int unsigned FP_SLOTS = 4;
  localparam int unsigned MASK_SHARE_W = 2 * LANE_WORD_W;
  localparam int unsigned SLOT_COUNT_W = $clog2(LANE_WORD_W + 1);

  // Units behind the FPU port
  localparam int unsigned FPU_UNIT_ADD = 0;
  localparam int unsigned FPU_UNIT_FCVT = 1;
  localparam int unsigned FPU_UNIT_FDIV = 2;
  localparam int unsigned NUM_FPU_UNITS = 3;

  typedef logic [1:0] unit_sel_t;

  // Destination-style EG index, which reaches 2 * MAX_EGS - 1 in widening reduction folds
  typedef logic [EG_IDX_W:0] lane_eg_t;

  typedef logic [BANK_IDX_W-1:0] row_t;
  typedef logic [$clog2(NUM_BANKS)-1:0] bank_t;
  typedef logic [MAX_SLOTS-1:0] slot_mask_t;
  typedef logic [MASK_SHARE_W-1:0] mask_share_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;

  // Operand positions in a collector entry
  typedef enum logic [1:0] {
    OPND_VS1 = 2'd0,
    OPND_VS2 = 2'd1,
    OPND_VD = 2'd2,
    OPND_VS2_HI = 2'd3
  } opnd_e;

  // Micro-op as held by an FU collector
  typedef struct packed {
    uop_code_t op;
    ew_e sew;
    logic wide_dst;
    logic wide_vs2;
    logic narrow;
    logic [1:0] ext_ratio;
    logic [2:0] src_part;
    word_idx_t vd_word;
    logic masked;
    logic v0_data;
    lane_eg_t eg;
    rm_e frm;
    logic [1:0] vxrm;
    logic mask_dst;
    logic mask_first;
    logic mask_last;
    logic mask_logic;
    lane_word_t body;
  } fu_entry_t;

  // Controls that travel with the operands into a functional unit
  typedef struct packed {
    uop_code_t op;
    ew_e sew;
    logic wide_dst;
    logic wide_vs2;
    logic narrow;
    logic [1:0] ext_ratio;
    logic [2:0] src_part;
    lane_eg_t eg;
    rm_e frm;
    logic [1:0] vxrm;
    logic masked;
    slot_mask_t v0;
  } fu_ctrl_t;

  // Result handling that runs beside a functional unit
  typedef struct packed {
    unit_sel_t unit;
    word_idx_t vd_word;
    logic mask_dst;
    logic mask_first;
    logic mask_last;
    logic mask_logic;
    logic [5:0] mask_offset;
    lane_word_t enable;
    lane_word_t old_vd;
    slot_mask_t active;
    logic lane_result;
    lane_word_t lane_data;
  } fu_side_t;

  // Pending bank write, from a result buffer or a raw write queue
  typedef struct packed {
    word_idx_t word;
    lane_word_t data;
    lane_word_t enable;
    logic mask_dst;
    logic mask_last;
    fflags_t fflags;
    logic vxsat;
  } wb_entry_t;

  // Latency of a micro-op on one functional unit port
  function automatic int unsigned port_latency(input lane_port_e port, input uop_code_t op,
                                               input ew_e sew);
    unique case (port)
      PORT_FPU: return fpu_latency(op, sew);
      PORT_INT: return int_latency(op, sew);
      default:  return FMA_LATENCY;
    endcase
  endfunction

  function automatic logic port_divide(input lane_port_e port, input uop_code_t op);
    unique case (port)
      PORT_FPU: return op >= uop_code_t'(FPU_DIV);
      PORT_INT: return (op >= uop_code_t'(INT_DIVU)) && (op <= uop_code_t'(INT_REM));
      default:  return 1'b0;
    endcase
  endfunction

  // Longest latency of any micro-op on one port
  function automatic int unsigned port_max_latency(input lane_port_e port);
    int unsigned longest;
    longest = 0;
    for (int op = 0; op < 128; op++) begin
      for (int sew = 0; sew < 4; sew++) begin
        if (port_latency(port, uop_code_t'(op), ew_e'(sew)) > longest) begin
          longest = port_latency(port, uop_code_t'(op), ew_e'(sew));
        end
      end
    end
    return longest;
  endfunction

  // Element width code of the destination slots
  function automatic ew_e elem_width(input ew_e sew, input logic wide_dst);
    return wide_dst ? ew_e'(sew + 2'd1) : sew;
  endfunction

  // Replicate the low element of a scalar into every slot
  function automatic lane_word_t replicate(input xlen_t value, input ew_e ew);
    lane_word_t result;
    unique case (ew)
      EW8: result = {8{value[7:0]}};
      EW16: result = {4{value[15:0]}};
      EW32: result = {2{value[31:0]}};
      default: result = value;
    endcase
    return result;
  endfunction

  // Lowest count bits set
  function automatic lane_word_t thermometer(input slot_count_t count);
    lane_word_t result;
    for (int unsigned b = 0; b < LANE_WORD_W; b++) begin
      result[b] = (SLOT_COUNT_W'(b) < count);
    end
    return result;
  endfunction

  // Slots k of the sequence base + 4k that lie below bound
  function automatic slot_count_t slots_below(input vl_t bound, input vl_t base,
                                              input slot_count_t slots);
    vl_t span;
    vl_t count;
    span  = bound - base;
    count = (span + vl_t'(3)) >> 2;
    if (bound <= base) begin
      return '0;
    end
    if (count > vl_t'(slots)) begin
      return slots;
    end
    return count[SLOT_COUNT_W-1:0];
  endfunction

  // Body of one lane word, per slot or per bit of the mask layout
  function automatic lane_word_t body_bits(input lane_eg_t eg, input logic [1:0] lane,
                                           input ew_e ew, input logic mask_layout,
                                           input vl_t vstart, input vl_t vl);
    vl_t base;
    slot_count_t slots;
    if (mask_layout) begin
      base  = (vl_t'(eg) << 8) | vl_t'(lane);
      slots = SLOT_COUNT_W'(LANE_WORD_W);
    end else begin
      base  = (vl_t'(eg) << (3'd5 - 3'(ew))) | vl_t'(lane);
      slots = SLOT_COUNT_W'(MAX_SLOTS >> ew);
    end
    return thermometer(
        slots_below(vl, base, slots)
    ) & ~thermometer(
        slots_below(vstart, base, slots)
    );
  endfunction

  // v0 bits of the slots of one destination word
  function automatic slot_mask_t v0_slots(input mask_share_t v0, input lane_eg_t eg, input ew_e ew);
    logic [2*MASK_SHARE_W-1:0] padded;
    padded = {{MASK_SHARE_W{1'b0}}, v0};
    return padded[(8'(eg)<<(2'd3-2'(ew)))+:MAX_SLOTS];
  endfunction

  // Take b where the slot is selected, a elsewhere
  function automatic lane_word_t merge_slots(input lane_word_t a, input lane_word_t b,
                                             input slot_mask_t select, input ew_e ew);
    lane_word_t result;
    for (int unsigned j = 0; j < LANE_WORD_BYTES; j++) begin
      result[8*j+:8] = select[j>>ew] ? b[8*j+:8] : a[8*j+:8];
    end
    return result;
  endfunction

  // Byte enables of the given slots
  function automatic lane_be_t slot_bytes(input slot_mask_t slots, input ew_e ew);
    lane_be_t result;
    for (int unsigned j = 0; j < LANE_WORD_BYTES; j++) begin
      result[j] = slots[j>>ew];
    end
    return result;
  endfunction

  // Bit enables of the given bytes
  function automatic lane_word_t byte_bits(input lane_be_t be);
    lane_word_t result;
    for (int unsigned b = 0; b < LANE_WORD_W; b++) begin
      result[b] = be[b>>3];
    end
    return result;
  endfunction

  // Byte enables taken back from bit enables
  function automatic lane_be_t bits_bytes(input lane_word_t enable);
    lane_be_t result;
    for (int unsigned j = 0; j < LANE_WORD_BYTES; j++) begin
      result[j] = enable[8*j];
    end
    return result;
  endfunction

endpackage
