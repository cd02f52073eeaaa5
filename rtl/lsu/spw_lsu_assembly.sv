// Element assembly buffer

module spw_lsu_assembly
  import spw_pkg::*;
  import spw_lsu_pkg::*;
#(
    parameter  int unsigned Depth = 8,
    parameter  int unsigned Slots = 32,
    localparam int unsigned IdxW  = $clog2(Depth),
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue state
    input qmask_t done_i,
    input qmask_t discarded_i,

    // Record waiting to be placed, with the read slot and byte place of its element
    input  logic                      record_valid_i,
    input  qidx_t                     record_qidx_i,
    input  eg_idx_t                   record_eg_i,
    input  logic    [            2:0] record_field_i,
    input  logic    [            2:0] record_nf_i,
    input  logic                      record_take_i,
    input  logic                      record_read_i,
    input  logic    [      SlotW-1:0] record_slot_i,
    input  ew_e                       record_eew_i,
    input  logic    [BLOCK_OFF_W-1:0] record_pos_i,
    input  logic    [BLOCK_OFF_W-1:0] record_rotate_i,
    output logic                      record_room_o,

    // Every returned read beat, and element reads dropped before they were sent
    input logic beat_valid_i,
    input logic [SlotW-1:0] beat_slot_i,
    input logic beat_error_i,
    input logic [EG_W-1:0] beat_data_i,
    input logic cancel_i,
    input logic [SlotW-1:0] cancel_slot_i,

    // Completed entries, one per cycle in grant order
    output logic  count_valid_o,
    output qidx_t count_qidx_o,

    // Oldest counted entry and its release
    output logic             head_valid_o,
    output qidx_t            head_qidx_o,
    output logic  [IdxW-1:0] head_entry_o,
    input  logic             pop_i,

    // Data of one entry
    input  logic   [IdxW-1:0] read_entry_i,
    output logic   [EG_W-1:0] read_data_o,
    output eg_be_t            read_be_o,

    output qmask_t held_o,
    output logic   idle_o
);

  localparam int unsigned PtrW = IdxW + 1;
  localparam int unsigned PendingW = $clog2(EG_BYTES + 1);

  typedef logic [IdxW-1:0] entry_t;
  typedef logic [PtrW-1:0] ptr_t;

  logic [Depth-1:0] valid_q;
  qidx_t [Depth-1:0] qidx_q;
  logic [Depth-1:0][PendingW-1:0] pending_q;
  eg_be_t [Depth-1:0] be_q;
  logic [Depth-1:0][EG_W-1:0] data_q;
  ptr_t head_q;
  ptr_t count_q;
  ptr_t tail_q;

  // Row of the record stream that is still being filled
  logic open_valid_q;
  qidx_t open_qidx_q;
  eg_idx_t open_eg_q;
  entry_t open_base_q;
  logic [2:0] open_nf_q;

  // Place the record in the open row, or open a row of nf + 1 entries
  logic same_row;
  logic new_row;
  logic open_close;
  logic [PtrW:0] free;
  entry_t record_entry;

  assign same_row = open_valid_q && (record_qidx_i == open_qidx_q) && (record_eg_i == open_eg_q);
  assign free = (PtrW + 1)'(Depth) - (PtrW + 1)'(ptr_t'(tail_q - head_q));
  assign record_room_o = same_row || (free >= (PtrW + 1)'(record_nf_i) + 1'b1);
  assign record_entry = (same_row ? open_base_q : entry_t'(tail_q)) + entry_t'(record_field_i);
  assign new_row = record_take_i && !same_row;

  // Element reads in flight, by read slot
  // The returned beat is matched to its entry here rather than in the load pipeline, so the
  // slot lookup on the R channel's ID ends in this buffer's registers.
  logic [Slots-1:0] slot_open_q;
  entry_t [Slots-1:0] slot_entry_q;
  ew_e [Slots-1:0] slot_eew_q;
  logic [Slots-1:0][BLOCK_OFF_W-1:0] slot_pos_q;
  logic [Slots-1:0][BLOCK_OFF_W-1:0] slot_rotate_q;
  logic slot_take;
  logic fill;
  entry_t fill_entry;
  entry_t cancel_entry;

  assign slot_take = record_take_i && record_read_i;
  assign fill = beat_valid_i && slot_open_q[beat_slot_i];
  assign fill_entry = slot_entry_q[beat_slot_i];
  assign cancel_entry = slot_entry_q[cancel_slot_i];

  always_ff @(posedge clk_i) begin
    if (slot_take) begin
      slot_entry_q[record_slot_i]  <= record_entry;
      slot_eew_q[record_slot_i]    <= record_eew_i;
      slot_pos_q[record_slot_i]    <= record_pos_i;
      slot_rotate_q[record_slot_i] <= record_rotate_i;
    end
  end

  // Close the row once a record of another row waits, or once no more records will come
  assign open_close = open_valid_q && !(record_valid_i && same_row)
      && (record_valid_i || done_i[open_qidx_q] || discarded_i[open_qidx_q]);

  logic [Depth-1:0] in_open;
  logic [Depth-1:0] opening;
  logic [Depth-1:0] complete;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      entry_t offset;
      offset = entry_t'(e) - open_base_q;
      in_open[e] = open_valid_q && (offset <= entry_t'(open_nf_q));
      offset = entry_t'(e) - entry_t'(tail_q);
      opening[e] = new_row && (offset <= entry_t'(record_nf_i));
      complete[e] = valid_q[e] && !in_open[e] && (pending_q[e] == '0);
    end
  end

  // Scan entries in order and count the complete ones for their load
  entry_t scan;
  logic   scan_valid;
  logic   scan_skip;
  logic   scan_advance;

  assign scan = entry_t'(count_q);
  assign scan_valid = count_q != tail_q;
  assign scan_skip = discarded_i[qidx_q[scan]];
  assign scan_advance = scan_valid && (scan_skip || complete[scan]);
  assign count_valid_o = scan_advance && !scan_skip;
  assign count_qidx_o = qidx_q[scan];

  // Release counted entries on their grant, and discarded ones once their reads are back
  entry_t head;
  logic   head_counted;
  logic   drop;
  logic   pop;

  assign head = entry_t'(head_q);
  assign head_counted = head_q != count_q;
  assign drop = head_counted && discarded_i[qidx_q[head]] && (pending_q[head] == '0);
  assign pop = pop_i || drop;
  assign head_valid_o = head_counted && !discarded_i[qidx_q[head]];
  assign head_qidx_o = qidx_q[head];
  assign head_entry_o = head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      slot_open_q <= '0;
      qidx_q <= '0;
      pending_q <= '0;
      head_q <= '0;
      count_q <= '0;
      tail_q <= '0;
      open_valid_q <= 1'b0;
      open_qidx_q <= '0;
      open_eg_q <= '0;
      open_base_q <= '0;
      open_nf_q <= '0;
    end else begin
      // Open a row or close the current one
      if (new_row) begin
        open_valid_q <= 1'b1;
        open_qidx_q <= record_qidx_i;
        open_eg_q <= record_eg_i;
        open_base_q <= entry_t'(tail_q);
        open_nf_q <= record_nf_i;
        tail_q <= tail_q + ptr_t'(record_nf_i) + 1'b1;
      end else if (open_close) begin
        open_valid_q <= 1'b0;
      end

      // Track reads in flight per slot and per entry
      if (slot_take) begin
        slot_open_q[record_slot_i] <= 1'b1;
      end
      if (fill) begin
        slot_open_q[beat_slot_i] <= 1'b0;
      end
      if (cancel_i) begin
        slot_open_q[cancel_slot_i] <= 1'b0;
      end
      for (int e = 0; e < Depth; e++) begin
        logic [PendingW-1:0] pending;
        pending = opening[e] ? '0 : pending_q[e];
        pending = pending + PendingW'(slot_take && (record_entry == entry_t'(e)));
        pending = pending - PendingW'(fill && (fill_entry == entry_t'(e)));
        pending = pending - PendingW'(cancel_i && (cancel_entry == entry_t'(e)));
        pending_q[e] <= pending;
        if (opening[e]) begin
          valid_q[e] <= 1'b1;
          qidx_q[e]  <= record_qidx_i;
        end
      end

      if (scan_advance) begin
        count_q <= count_q + 1'b1;
      end
      if (pop) begin
        valid_q[head] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Place a returned element
  // The beat is rotated from the element's block position to its position in the field's group,
  // in one stage per bit of the amount, which is half the size of a wide shift. An error beat
  // merges no bytes, so the element stays undisturbed.
  logic [EG_W-1:0] fill_data;
  eg_be_t fill_be;

  always_comb begin
    eg_be_t bytes;
    fill_data = beat_data_i;
    for (int k = 0; k < BLOCK_OFF_W; k++) begin
      if (slot_rotate_q[beat_slot_i][k]) begin
        fill_data = EG_W'({fill_data, fill_data} >> (8 << k));
      end
    end
    unique case (slot_eew_q[beat_slot_i])
      EW8: bytes = eg_be_t'(8'h01);
      EW16: bytes = eg_be_t'(8'h03);
      EW32: bytes = eg_be_t'(8'h0f);
      default: bytes = eg_be_t'(8'hff);
    endcase
    fill_be = beat_error_i ? '0 : (bytes << slot_pos_q[beat_slot_i]);
  end

  // Merge returned element bytes
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Depth; e++) begin
      if (opening[e]) begin
        be_q[e] <= '0;
      end else if (fill && (fill_entry == entry_t'(e))) begin
        be_q[e] <= be_q[e] | fill_be;
      end
      for (int b = 0; b < EG_BYTES; b++) begin
        if (fill && (fill_entry == entry_t'(e)) && fill_be[b]) begin
          data_q[e][b*8+:8] <= fill_data[b*8+:8];
        end
      end
    end
  end

  assign read_data_o = data_q[read_entry_i];
  assign read_be_o   = be_q[read_entry_i];

  always_comb begin
    held_o = '0;
    for (int e = 0; e < Depth; e++) begin
      if (valid_q[e]) begin
        held_o[qidx_q[e]] = 1'b1;
      end
    end
  end

  assign idle_o = (head_q == tail_q) && !open_valid_q;

`ifndef SYNTHESIS
  no_overfill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_row |-> free >= (PtrW + 1)'(record_nf_i) + 1'b1);
  take_needs_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_take_i |-> record_valid_i && record_room_o);
  fill_has_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill |-> valid_q[fill_entry] && (pending_q[fill_entry] != '0));
  cancel_has_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cancel_i |-> slot_open_q[cancel_slot_i] && valid_q[cancel_entry]
                 && (pending_q[cancel_entry] != '0));
  fill_cancel_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill && cancel_i |-> fill_entry != cancel_entry || pending_q[fill_entry] > 1);
  slot_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_take |-> !slot_open_q[record_slot_i]);
  pop_counted_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o && complete[head]);
  pointers_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptr_t'(count_q - head_q) <= ptr_t'(tail_q - head_q) && 32'(ptr_t'(tail_q - head_q)) <= Depth);
`endif

endmodule
