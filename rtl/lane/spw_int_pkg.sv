// Integer unit element helpers

package spw_int_pkg;

  import spw_pkg::*;

  localparam int unsigned INT_SLOTS = 8;

  typedef logic [INT_SLOTS-1:0] int_slots_t;
  typedef logic [LANE_WORD_BYTES-1:0] int_bytes_t;

  // Half of the double-width product that a multiply returns
  typedef enum logic [1:0] {
    PICK_LOW,
    PICK_HIGH,
    PICK_ROUNDED
  } mul_pick_e;

  // Multiplier controls, decoded from the op code by the unit
  typedef struct packed {
    ew_e ew;
    logic swap;
    logic accumulate;
    logic negate;
    logic x_signed;
    logic y_signed;
    mul_pick_e pick;
  } mul_ctrl_t;

  // Bytes that start an element
  function automatic int_bytes_t element_starts(input ew_e ew);
    int_bytes_t result;
    result = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned j = 0; j < LANE_WORD_BYTES; j += 1 << w) begin
          result[j] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // Slot of one byte
  function automatic logic [2:0] byte_slot(input int unsigned byte_index, input ew_e ew);
    return 3'(byte_index >> ew);
  endfunction

  // Byte mask of the given slots
  function automatic int_bytes_t slot_bytes(input int_slots_t slots, input ew_e ew);
    int_bytes_t result;
    for (int unsigned j = 0; j < LANE_WORD_BYTES; j++) begin
      result[j] = slots[byte_slot(j, ew)];
    end
    return result;
  endfunction

  // Bit mask of the given slots
  function automatic lane_word_t slot_bits(input int_slots_t slots, input ew_e ew);
    lane_word_t result;
    int_bytes_t bytes;
    bytes = slot_bytes(slots, ew);
    for (int unsigned b = 0; b < LANE_WORD_W; b++) begin
      result[b] = bytes[b>>3];
    end
    return result;
  endfunction

  // Top bit of every element
  function automatic int_slots_t element_signs(input lane_word_t source, input ew_e ew);
    int_slots_t result;
    result = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned k = 0; k < (INT_SLOTS >> w); k++) begin
          result[k] = source[((k+1)<<(3+w))-1];
        end
      end
    end
    return result;
  endfunction

  // Carry out of the last byte of each element
  function automatic int_slots_t element_carries(input int_bytes_t carries, input ew_e ew);
    int_slots_t result;
    result = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned k = 0; k < (INT_SLOTS >> w); k++) begin
          result[k] = carries[((k+1)<<w)-1];
        end
      end
    end
    return result;
  endfunction

endpackage
