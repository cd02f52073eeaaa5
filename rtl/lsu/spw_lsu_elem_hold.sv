// LSU element record hold

module spw_lsu_elem_hold
  import spw_pkg::*;
  import spw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Records from translation
    input logic push_i,
    input elem_rec_t rec_i,
    input logic is_store_i,
    input logic commit_i,
    input logic rollback_i,
    input qmask_t discarded_i,
    input logic pending_i,
    output logic room_o,

    // Committed records towards the pipelines
    output logic head_valid_o,
    output elem_rec_t head_o,
    output logic head_is_store_o,
    input logic pop_i,

    output logic   empty_o,
    output qmask_t busy_o
);

  localparam int unsigned PtrW = $clog2(HOLD_DEPTH) + 1;
  localparam int unsigned SlotW = PtrW - 1;

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] commit_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_base;
  elem_rec_t [HOLD_DEPTH-1:0] rec_q;
  logic [HOLD_DEPTH-1:0] is_store_q;
  logic [PtrW-1:0] count;

  // A rollback drops the uncommitted fields of a segment that did not translate cleanly, or
  // whose instruction was discarded before its last field arrived
  logic discard_open;
  assign discard_open = (write_ptr_q != commit_ptr_q)
      && discarded_i[rec_q[SlotW'(commit_ptr_q)].qidx];
  assign write_base = (rollback_i || discard_open) ? commit_ptr_q : write_ptr_q;

  // Leave room for the record that may be in the stage before the push
  assign count = write_ptr_q - read_ptr_q;
  assign room_o = (count + PtrW'(pending_i)) < PtrW'(HOLD_DEPTH);

  assign head_valid_o = (commit_ptr_q != read_ptr_q);
  assign empty_o = (write_ptr_q == read_ptr_q);
  assign head_o = rec_q[SlotW'(read_ptr_q)];
  assign head_is_store_o = is_store_q[SlotW'(read_ptr_q)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      commit_ptr_q <= '0;
      read_ptr_q   <= '0;
    end else begin
      write_ptr_q <= write_base + PtrW'(push_i);
      if (commit_i) begin
        commit_ptr_q <= write_base + PtrW'(push_i);
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + PtrW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      rec_q[SlotW'(write_base)] <= rec_i;
      is_store_q[SlotW'(write_base)] <= is_store_i;
    end
  end

  // Owners of the records still held
  always_comb begin
    busy_o = '0;
    for (int s = 0; s < HOLD_DEPTH; s++) begin
      if (PtrW'(SlotW'(SlotW'(s) - SlotW'(read_ptr_q))) < count) begin
        busy_o[rec_q[s].qidx] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (write_base - read_ptr_q) < PtrW'(HOLD_DEPTH));
  pop_when_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
  pointers_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (commit_ptr_q - read_ptr_q) <= (write_ptr_q - read_ptr_q));
  no_push_with_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && rollback_i && commit_i));
`endif

endmodule
