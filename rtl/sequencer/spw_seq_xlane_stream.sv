// Cross-lane instruction stream

module spw_seq_xlane_stream
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Window
    input iid_mask_t cand_i,
    input iid_t start_i,
    input entry_t [WINDOW_DEPTH-1:0] entry_i,
    input iid_mask_t permit_i,
    input iid_mask_t discard_i,

    // Scoreboard
    output sb_query_t query_o,
    input  logic      block_i,

    // Permute unit
    output logic xln_valid_o,
    input logic xln_ready_i,
    output vinsn_t xln_o,
    input logic xln_done_valid_i,
    input iid_t xln_done_iid_i,
    input logic [EG_IDX_W:0] xln_done_words_i,
    input logic [NUM_LANES-1:0] write_done_i,

    // Window updates
    output logic send_valid_o,
    output iid_t send_iid_o,
    output logic finish_valid_o,
    output iid_t finish_iid_o
);

  localparam int unsigned NumHeads = 1;
  localparam int unsigned WordCountW = EG_IDX_W + 1;

  logic [NumHeads-1:0] head_valid;
  logic head_ready;
  iid_t head_id;
  entry_t head_entry;
  entry_spans_t head_spans;
  logic send;

  logic active_q;
  iid_t active_iid_q;
  logic done_seen_q;
  logic [WordCountW-1:0] target_q;
  logic [WordCountW-1:0] written_q;
  logic [WordCountW-1:0] written;
  logic write_retire;
  logic finish;

  // Leave the busy port idle, because an instruction is sent whole from the head
  spw_seq_heads #(
      .NumHeads(NumHeads)
  ) u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_i      (cand_i),
      .start_i     (start_i),
      .stop_i      (discard_i),
      .busy_valid_i(1'b0),
      .busy_iid_i  ('0),
      .head_valid_o(head_valid),
      .next_valid_o(head_ready),
      .next_iid_o  (head_id)
  );

  assign head_entry = entry_i[head_id];

  // Send once the whole instruction is free of hazards
  assign head_spans = entry_spans(head_entry);

  always_comb begin
    query_o.valid = head_valid[0];
    query_o.iid = head_id;
    query_o.read[0] = head_spans.read_a;
    query_o.read[1] = head_spans.read_b;
    query_o.read_v0 = head_spans.read_v0;
    query_o.write = head_spans.write;
  end

  assign send = head_ready && permit_i[head_id] && !active_q && !xln_valid_o && !block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xln_valid_o <= 1'b0;
    end else if (send) begin
      xln_valid_o <= 1'b1;
    end else if (xln_ready_i) begin
      xln_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      xln_o <= head_entry.insn;
    end
  end

  assign send_valid_o = send;
  assign send_iid_o   = head_id;

  // Count the words written by the instruction in the permute unit
  spw_seq_report_count #(
      .Lanes (NUM_LANES),
      .CountW(4)
  ) u_write_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pulse_i  (write_done_i),
      .retire_o (write_retire),
      // Per-lane counts are not needed here
      // verilator lint_off PINCONNECTEMPTY
      .pending_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign written = written_q + WordCountW'(write_retire);
  assign finish  = active_q && done_seen_q && (written_q == target_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_iid_q <= '0;
      done_seen_q <= 1'b0;
      target_q <= '0;
      written_q <= '0;
    end else begin
      if (finish) begin
        active_q <= 1'b0;
        done_seen_q <= 1'b0;
        written_q <= '0;
      end else begin
        if (xln_valid_o && xln_ready_i) begin
          active_q <= 1'b1;
          active_iid_q <= xln_o.iid;
        end
        if (xln_done_valid_i) begin
          done_seen_q <= 1'b1;
          target_q <= xln_done_words_i;
        end
        written_q <= written;
      end
    end
  end

  assign finish_valid_o = finish;
  assign finish_iid_o   = active_iid_q;

`ifndef SYNTHESIS
  send_with_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> permit_i[head_id]);
  done_for_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xln_done_valid_i |-> active_q && !done_seen_q && xln_done_iid_i == active_iid_q);
  writes_within_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_seen_q |-> written_q <= target_q);
  writes_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_retire |-> active_q);
  xln_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xln_valid_o && !xln_ready_i |=> xln_valid_o && $stable(
      xln_o
  ));
`endif

endmodule
