// LSU index buffer

module spw_lsu_index_buf
  import spw_pkg::*;
  import spw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot allocation on the index read handshake
    output logic  room_o,
    input  logic  alloc_i,
    input  qidx_t alloc_qidx_i,

    // Fill in allocation order
    input logic fill_i,
    input logic [EG_W-1:0] fill_data_i,

    // Head slot towards the walker
    input qidx_t walk_qidx_i,
    input logic [1:0] word_sel_i,
    output logic head_valid_o,
    output lane_word_t head_word_o,
    input logic pop_i,

    // Owners that no longer walk drop their slots
    input  qmask_t drop_i,
    output qmask_t busy_o
);

  localparam int unsigned PtrW = INDEX_SLOT_W + 1;

  logic [PtrW-1:0] alloc_ptr_q;
  logic [PtrW-1:0] fill_ptr_q;
  logic [PtrW-1:0] head_ptr_q;
  qidx_t [INDEX_SLOTS-1:0] owner_q;
  logic [INDEX_SLOTS-1:0] used_q;
  lane_word_t [NUM_LANES-1:0] words_q[INDEX_SLOTS];
  index_slot_t head_slot;
  logic [INDEX_SLOTS-1:0] filled;
  logic [INDEX_SLOTS-1:0] drop;
  logic head_filled;
  logic [INDEX_SLOTS-1:0] walker_owns_q;
  logic head_free;
  logic head_advance;
  logic [PtrW-1:0] fill_count;

  assign head_slot = index_slot_t'(head_ptr_q);
  assign fill_count = fill_ptr_q - head_ptr_q;
  assign head_filled = (fill_ptr_q != head_ptr_q);
  assign room_o = (alloc_ptr_q - head_ptr_q) < PtrW'(INDEX_SLOTS);

  // Mark filled slots and those of instructions that the walker has left
  always_comb begin
    for (int s = 0; s < INDEX_SLOTS; s++) begin
      filled[s] = PtrW'(index_slot_t'(index_slot_t'(s) - head_slot)) < fill_count;
      drop[s]   = used_q[s] && filled[s] && drop_i[owner_q[s]];
    end
  end

  // Register which slots belong to the walked instruction
  // The match is one cycle old, which is safe because the walker starts at least one cycle after
  // walk_qidx_i moves, and a slot is filled at least one cycle after it is allocated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_owns_q <= '0;
    end else begin
      for (int s = 0; s < INDEX_SLOTS; s++) begin
        walker_owns_q[s] <= (owner_q[s] == walk_qidx_i);
      end
    end
  end

  // Serve the walker from the head slot
  // Index reads arrive in program order, and slots of older instructions are dropped once the
  // walker leaves them, so the walked instruction always owns the head.
  assign head_valid_o = head_filled && used_q[head_slot] && walker_owns_q[head_slot];
  assign head_word_o = words_q[head_slot][word_sel_i];

  // Advance the head on a pop or over a slot already dropped
  assign head_free = head_filled && !used_q[head_slot];
  assign head_advance = head_free || (pop_i && head_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      fill_ptr_q <= '0;
      head_ptr_q <= '0;
      used_q <= '0;
    end else begin
      if (alloc_i) begin
        alloc_ptr_q <= alloc_ptr_q + PtrW'(1);
      end
      if (fill_i) begin
        fill_ptr_q <= fill_ptr_q + PtrW'(1);
      end
      if (head_advance) begin
        head_ptr_q <= head_ptr_q + PtrW'(1);
      end
      for (int s = 0; s < INDEX_SLOTS; s++) begin
        if (drop[s]) begin
          used_q[s] <= 1'b0;
        end
      end
      if (pop_i && head_valid_o) begin
        used_q[head_slot] <= 1'b0;
      end
      if (alloc_i) begin
        used_q[index_slot_t'(alloc_ptr_q)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      owner_q[index_slot_t'(alloc_ptr_q)] <= alloc_qidx_i;
    end
    if (fill_i) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        words_q[index_slot_t'(fill_ptr_q)][lane] <= fill_data_i[lane*LANE_WORD_W+:LANE_WORD_W];
      end
    end
  end

  always_comb begin
    busy_o = '0;
    for (int s = 0; s < INDEX_SLOTS; s++) begin
      if (used_q[s]) begin
        busy_o[owner_q[s]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  alloc_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> room_o);
  fill_was_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_i |-> fill_ptr_q != alloc_ptr_q);
  pop_when_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
  pop_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> (owner_q[head_slot] == walk_qidx_i) && !drop_i[walk_qidx_i]);

  logic [INDEX_SLOTS-1:0] used_outside;
  always_comb begin
    for (int s = 0; s < INDEX_SLOTS; s++) begin
      used_outside[s] = used_q[s]
          && !(PtrW'(index_slot_t'(index_slot_t'(s) - head_slot)) < (alloc_ptr_q - head_ptr_q));
    end
  end
  used_slots_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_outside == '0);

  // A filled head slot of another live instruction must not hide slots of the walked one
  head_owned_by_walker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_filled && used_q[head_slot] && (owner_q[head_slot] != walk_qidx_i)
        && !drop_i[owner_q[head_slot]] |-> !busy_o[walk_qidx_i]);
`endif

endmodule
