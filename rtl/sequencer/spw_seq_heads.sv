// Oldest heads of a stream

module spw_seq_heads
  import spw_pkg::*;
#(
    parameter int unsigned NumHeads = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Window
    input iid_mask_t cand_i,
    input iid_t start_i,
    input iid_mask_t stop_i,

    // Instruction the stream is working on
    input logic busy_valid_i,
    input iid_t busy_iid_i,

    // Registered heads and the one to start next
    output logic [NumHeads-1:0] head_valid_o,
    output logic next_valid_o,
    output iid_t next_iid_o
);

  logic [NumHeads-1:0] pick_valid;
  iid_t [NumHeads-1:0] pick_id;
  logic [NumHeads-1:0] head_valid_q;
  iid_t [NumHeads-1:0] head_id_q;

  spw_seq_pick #(
      .Entries(WINDOW_DEPTH),
      .NumPick(NumHeads)
  ) u_pick (
      .cand_i (cand_i),
      .start_i(start_i),
      .valid_o(pick_valid),
      .id_o   (pick_id)
  );

  // Register the oldest candidates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      head_id_q <= '0;
    end else begin
      head_valid_q <= pick_valid;
      head_id_q <= pick_id;
    end
  end

  assign head_valid_o = head_valid_q;

  // Pick the oldest waiting head other than the busy one
  always_comb begin
    next_valid_o = 1'b0;
    next_iid_o   = head_id_q[0];
    for (int h = NumHeads - 1; h >= 0; h--) begin
      if (head_valid_q[h] && cand_i[head_id_q[h]] && !stop_i[head_id_q[h]]
          && !(busy_valid_i && (head_id_q[h] == busy_iid_i))) begin
        next_valid_o = 1'b1;
        next_iid_o   = head_id_q[h];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar h = 1; h < NumHeads; h++) begin : g_head_check
    heads_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q[h] |-> head_valid_q[h-1]);
    heads_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q[h] |-> head_id_q[h] != head_id_q[h-1]);
  end
`endif

endmodule
