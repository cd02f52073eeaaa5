// LSU element walker

module spw_lsu_walk
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Instruction being walked
    input logic start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the address, mode and length fields of the entry are used here
    input lsu_entry_t ent_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic abort_i,
    input vmask_t mask_i,
    input logic mask_ready_i,
    output logic busy_o,
    output logic end_o,

    // Index buffer head
    input logic index_valid_i,
    input lane_word_t index_word_i,
    output logic [1:0] index_word_sel_o,
    output logic index_pop_o,

    // Items towards translation
    output logic item_valid_o,
    input logic item_ready_i,
    output walk_item_t item_o
);

  localparam int unsigned InitStepW = $clog2(VL_W + 1);
  localparam int unsigned EgElemW = BLOCK_OFF_W;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_INIT,
    WALK_RUN
  } walk_state_e;

  walk_state_e state_q;
  logic [InitStepW-1:0] init_step_q;
  logic indexed;
  xlen_t stride;

  assign indexed = (ent_i.mode == MEM_INDEXED) || (ent_i.mode == MEM_INDEXED_ORD);

  // Hold the entry fields of the running walk
  // The element stage reads them every cycle, and taking them from the queue multiplexer would put
  // the queue index and its fanout tree in front of the index pop.
  vl_t evl_q;
  logic masked_q;
  logic indexed_q;
  ew_e index_eew_q;
  ew_e eew_q;
  logic [2:0] nf_q;
  logic [2:0] eew_mask;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      evl_q <= ent_i.evl;
      masked_q <= ent_i.masked;
      indexed_q <= indexed;
      index_eew_q <= ent_i.index_eew;
      eew_q <= ent_i.eew;
      nf_q <= ent_i.nf;
    end
  end

  assign eew_mask = (3'(1) << eew_q) - 3'(1);

  // Unit-stride segments step over every field of a segment
  always_comb begin
    if (ent_i.mode == MEM_STRIDED) begin
      stride = ent_i.stride;
    end else begin
      stride = (XLEN'(ent_i.nf) + XLEN'(1)) << ent_i.eew;
    end
  end

  // ---------------------------------------------------------------------------
  // Element stage: mask bit and index of the next element
  // ---------------------------------------------------------------------------

  logic a_valid_q;
  vl_t a_elem_q;
  logic a_active_q;
  xlen_t a_index_q;
  vl_t next_elem_q;
  logic a_load;
  logic a_take;
  logic a_can_load;
  logic [EgElemW-1:0] index_byte;
  logic index_group_end;
  lane_word_t index_shifted;
  xlen_t index_value;

  assign index_byte = EgElemW'(next_elem_q << index_eew_q);
  assign index_word_sel_o = index_byte[EgElemW-1:3];

  // Last element of an index group, or of the access
  always_comb begin
    unique case (index_eew_q)
      EW8: index_group_end = &next_elem_q[4:0];
      EW16: index_group_end = &next_elem_q[3:0];
      EW32: index_group_end = &next_elem_q[2:0];
      default: index_group_end = &next_elem_q[1:0];
    endcase
    if ((next_elem_q + vl_t'(1)) == evl_q) begin
      index_group_end = 1'b1;
    end
  end

  // Extract and zero-extend one index
  always_comb begin
    index_shifted = index_word_i >> {index_byte[2:0], 3'b000};
    unique case (index_eew_q)
      EW8: index_value = XLEN'(index_shifted[7:0]);
      EW16: index_value = XLEN'(index_shifted[15:0]);
      EW32: index_value = XLEN'(index_shifted[31:0]);
      default: index_value = XLEN'(index_shifted);
    endcase
  end

  assign a_can_load = (state_q == WALK_RUN) && !abort_i && (next_elem_q < evl_q)
      && (!masked_q || mask_ready_i) && (!indexed_q || index_valid_i);
  assign a_load = a_can_load && (!a_valid_q || a_take);
  assign index_pop_o = a_load && indexed_q && index_group_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q   <= 1'b0;
      next_elem_q <= '0;
    end else begin
      if (start_i) begin
        a_valid_q   <= 1'b0;
        next_elem_q <= ent_i.vstart;
      end else if (abort_i) begin
        a_valid_q <= 1'b0;
      end else if (a_load) begin
        a_valid_q   <= 1'b1;
        next_elem_q <= next_elem_q + vl_t'(1);
      end else if (a_take) begin
        a_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_load) begin
      a_elem_q   <= next_elem_q;
      a_active_q <= !masked_q || mask_i[$clog2(MASK_BITS)'(next_elem_q)];
      a_index_q  <= index_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Address stage: one field address per cycle through a single adder
  // ---------------------------------------------------------------------------

  logic b_valid_q;
  vl_t b_elem_q;
  logic [2:0] b_field_q;
  logic b_active_q;
  logic first_q;
  xlen_t addr_q;
  xlen_t seg_addr_q;
  logic b_next_field;
  logic b_advance;
  logic b_load;
  xlen_t sum_a;
  xlen_t sum_b;
  xlen_t sum;
  logic handshake;

  assign handshake = item_valid_o && item_ready_i;
  assign b_advance = (state_q == WALK_RUN) && !abort_i && (!b_valid_q || handshake);
  assign b_next_field = b_valid_q && (b_field_q != nf_q);
  assign b_load = b_advance && !b_next_field && a_valid_q;
  assign a_take = b_load;

  // Pick the adder operands
  // Resuming a strided access needs base + vstart * stride, which the init steps build one
  // vstart bit at a time (Horner) on the same adder instead of a multiplier.
  always_comb begin
    sum_a = seg_addr_q;
    sum_b = '0;
    if (state_q == WALK_INIT) begin
      if (init_step_q != '0) begin
        sum_a = seg_addr_q << 1;
        sum_b = ent_i.vstart[init_step_q-1] ? stride : '0;
      end else begin
        sum_b = ent_i.base;
      end
    end else if (b_next_field) begin
      sum_a = addr_q;
      sum_b = XLEN'(1) << eew_q;
    end else if (indexed_q) begin
      sum_a = ent_i.base;
      sum_b = a_index_q;
    end else if (!first_q) begin
      sum_b = stride;
    end
  end

  assign sum = sum_a + sum_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      init_step_q <= '0;
      b_valid_q <= 1'b0;
      first_q <= 1'b0;
    end else begin
      if (start_i) begin
        b_valid_q <= 1'b0;
        first_q <= 1'b1;
        init_step_q <= InitStepW'(VL_W);
        if (!indexed && (ent_i.vstart != '0)) begin
          state_q <= WALK_INIT;
        end else begin
          state_q <= WALK_RUN;
        end
      end else if (abort_i || (handshake && item_o.last)) begin
        state_q   <= WALK_IDLE;
        b_valid_q <= 1'b0;
      end else if (state_q == WALK_INIT) begin
        init_step_q <= init_step_q - InitStepW'(1);
        if (init_step_q == '0) begin
          state_q <= WALK_RUN;
        end
      end else if (b_advance) begin
        b_valid_q <= b_next_field || a_valid_q;
        if (b_load) begin
          first_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      seg_addr_q <= (!indexed && (ent_i.vstart != '0)) ? '0 : ent_i.base;
    end else if (state_q == WALK_INIT) begin
      seg_addr_q <= sum;
    end else if (b_advance && b_next_field) begin
      addr_q <= sum;
      b_field_q <= b_field_q + 3'(1);
    end else if (b_load) begin
      seg_addr_q <= sum;
      addr_q <= sum;
      b_field_q <= '0;
      b_elem_q <= a_elem_q;
      b_active_q <= a_active_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Item towards translation
  // ---------------------------------------------------------------------------

  logic [VPN_W-1:0] last_vpn_q;
  logic last_vpn_valid_q;
  logic misaligned;

  assign misaligned = b_active_q && ((addr_q[2:0] & eew_mask) != '0);

  always_comb begin
    item_o.elem = b_elem_q;
    item_o.field = b_field_q;
    item_o.vaddr = addr_q;
    item_o.skip = !b_active_q;
    item_o.misaligned = misaligned;
    item_o.lookup = b_active_q && !misaligned
        && !(last_vpn_valid_q && (addr_q[VADDR_W-1:PAGE_BITS] == last_vpn_q));
    item_o.seg_last = (b_field_q == nf_q);
    item_o.last = misaligned || ((b_field_q == nf_q) && ((b_elem_q + vl_t'(1)) == evl_q));
  end

  assign item_valid_o = (state_q == WALK_RUN) && b_valid_q && !abort_i;

  // Remember the page of the last lookup, so that elements on it need none
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_vpn_valid_q <= 1'b0;
      last_vpn_q <= '0;
    end else begin
      if (start_i) begin
        last_vpn_valid_q <= 1'b0;
      end else if (handshake && item_o.lookup) begin
        last_vpn_valid_q <= 1'b1;
        last_vpn_q <= addr_q[VADDR_W-1:PAGE_BITS];
      end
    end
  end

  assign busy_o = (state_q != WALK_IDLE);
  assign end_o  = busy_o && (abort_i || (handshake && item_o.last));

`ifndef SYNTHESIS
  item_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_ready_i |=> abort_i || (item_valid_o && $stable(
      item_o
  )));
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  elements_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o |-> b_elem_q < evl_q && b_elem_q >= ent_i.vstart);
  index_before_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) index_pop_o |-> index_valid_i);
`endif

endmodule
