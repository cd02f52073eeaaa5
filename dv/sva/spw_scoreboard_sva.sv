// Scoreboard hazard checks

module spw_scoreboard_sva
  import spw_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    parameter int unsigned NumClear = 4,
    parameter int unsigned NumQuery = 7,
    parameter int unsigned Words = (Cfg.num_vregs + Cfg.num_scratch_vregs + Cfg.num_acc_vregs) * Cfg.vlen
        / (Cfg.num_lanes * Cfg.elen),
    localparam int unsigned Entries = Cfg.window_depth,
    localparam int unsigned IdW = $clog2(Entries),
    localparam int unsigned WordW = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [IdW-1:0] start_i,
    input logic alloc_valid_i,
    input logic [IdW-1:0] alloc_id_i,
    input logic [2:0] alloc_span_valid_i,
    input logic [2:0][WordW-1:0] alloc_span_lo_i,
    input logic [2:0][WordW-1:0] alloc_span_hi_i,
    input logic alloc_v0_i,
    input logic [NumClear-1:0] write_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] write_clear_id_i,
    input logic [NumClear-1:0] write_clear_last_i,
    input logic [NumClear-1:0] write_clear_set_i,
    input logic [NumClear-1:0][WordW-1:0] write_clear_lo_i,
    input logic [NumClear-1:0] read_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] read_clear_id_i,
    input logic [NumClear-1:0] read_clear_last_i,
    input logic [NumClear-1:0][1:0] read_clear_set_i,
    input logic [NumClear-1:0][1:0][WordW-1:0] read_clear_lo_i,
    input logic [Entries-1:0] drop_i,
    input logic [NumQuery-1:0] query_valid_i,
    input logic [NumQuery-1:0][IdW-1:0] query_id_i,
    input logic [NumQuery-1:0][1:0] query_read_valid_i,
    input logic [NumQuery-1:0][1:0][WordW-1:0] query_read_lo_i,
    input logic [NumQuery-1:0][1:0][WordW-1:0] query_read_hi_i,
    input logic [NumQuery-1:0] query_v0_i,
    input logic [NumQuery-1:0] query_write_valid_i,
    input logic [NumQuery-1:0][WordW-1:0] query_write_lo_i,
    input logic [NumQuery-1:0][WordW-1:0] query_write_hi_i,
    input logic [NumQuery-1:0] query_block_o
);

  localparam int unsigned V0Words = Cfg.vlen / (Cfg.num_lanes * Cfg.elen);

  function automatic logic [Words-1:0] span_words(input logic valid, input logic [WordW-1:0] lo,
                                                  input logic [WordW-1:0] hi);
    logic [Words-1:0] words;
    for (int w = 0; w < Words; w++) begin
      words[w] = valid && (WordW'(w) >= lo) && (WordW'(w) <= hi);
    end
    return words;
  endfunction

  function automatic logic [Words-1:0] below(input logic [WordW-1:0] lo);
    logic [Words-1:0] words;
    for (int w = 0; w < Words; w++) begin
      words[w] = (WordW'(w) < lo);
    end
    return words;
  endfunction

  // Take the words below each moved span as done
  logic [Entries-1:0][Words-1:0] write_done;
  logic [Entries-1:0][Words-1:0] read_a_done;
  logic [Entries-1:0][Words-1:0] read_b_done;
  logic [Entries-1:0][Words-1:0] read_v0_done;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      write_done[e]   = '0;
      read_a_done[e]  = '0;
      read_b_done[e]  = '0;
      read_v0_done[e] = '0;
      for (int c = 0; c < NumClear; c++) begin
        if (write_clear_valid_i[c] && write_clear_id_i[c] == IdW'(e)) begin
          if (write_clear_last_i[c]) begin
            write_done[e] = '1;
          end else if (write_clear_set_i[c]) begin
            write_done[e] |= below(write_clear_lo_i[c]);
          end
        end
        if (read_clear_valid_i[c] && read_clear_id_i[c] == IdW'(e)) begin
          if (read_clear_last_i[c]) begin
            read_a_done[e]  = '1;
            read_b_done[e]  = '1;
            read_v0_done[e] = '1;
          end else begin
            if (read_clear_set_i[c][0]) begin
              read_a_done[e] |= below(read_clear_lo_i[c][0]);
            end
            if (read_clear_set_i[c][1]) begin
              read_b_done[e] |= below(read_clear_lo_i[c][1]);
            end
          end
        end
      end
    end
  end

  // Reference window
  logic [Entries-1:0] live_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Words-1:0] write_next;
  logic [Entries-1:0][Words-1:0] read_pending;

  spw_scoreboard_window #(
      .Entries(Entries),
      .Words  (Words)
  ) u_window (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_id_i(alloc_id_i),
      .alloc_write_i(span_words(alloc_span_valid_i[0], alloc_span_lo_i[0], alloc_span_hi_i[0])),
      .alloc_read_a_i(span_words(alloc_span_valid_i[1], alloc_span_lo_i[1], alloc_span_hi_i[1])),
      .alloc_read_b_i(span_words(alloc_span_valid_i[2], alloc_span_lo_i[2], alloc_span_hi_i[2])),
      .alloc_read_v0_i(alloc_v0_i ? Words'((1 << V0Words) - 1) : '0),
      .write_done_i(write_done),
      .read_a_done_i(read_a_done),
      .read_b_done_i(read_b_done),
      .read_v0_done_i(read_v0_done),
      .drop_i(drop_i),
      .live_o(live_q),
      .older_o(older_q),
      .read_pending_o(read_pending),
      // Queries see this cycle's write progress and not its read progress
      .write_next_o(write_next),
      // verilator lint_off PINCONNECTEMPTY
      .write_pending_o(),
      .read_a_next_o(),
      .read_b_next_o(),
      .read_v0_next_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Gather the words each query reads and writes
  logic [NumQuery-1:0][Words-1:0] query_reads;
  logic [NumQuery-1:0][Words-1:0] query_writes;
  logic [NumQuery-1:0] query_checked;

  always_comb begin
    for (int q = 0; q < NumQuery; q++) begin
      query_reads[q] =
          span_words(query_read_valid_i[q][0], query_read_lo_i[q][0], query_read_hi_i[q][0]) |
          span_words(query_read_valid_i[q][1], query_read_lo_i[q][1], query_read_hi_i[q][1]) |
          (query_v0_i[q] ? Words'((1 << V0Words) - 1) : '0);
      query_writes[q] =
          span_words(query_write_valid_i[q], query_write_lo_i[q], query_write_hi_i[q]);
      query_checked[q] = query_valid_i[q] && live_q[query_id_i[q]];
    end
  end

  // Keep the entries that stay live in the same circular order from the new start, which is
  // what the age comparison in the scoreboard relies on
  logic order_kept;
  logic [IdW-1:0] next_start;

  always_comb begin
    next_start = alloc_id_i + 1'b1;
    order_kept = 1'b1;
    for (int o = 0; o < Entries; o++) begin
      for (int e = 0; e < Entries; e++) begin
        if (live_q[o] && !drop_i[o] && live_q[e] && !drop_i[e]
            && (((IdW'(o) - start_i) < (IdW'(e) - start_i))
                != ((IdW'(o) - next_start) < (IdW'(e) - next_start)))) begin
          order_kept = 1'b0;
        end
      end
    end
  end

  // Check the proof's assumptions. Drops and clears of a free entry are allowed, because the
  // sequencer drops every free entry and retires lane reads of a draining store. Neither
  // changes the scoreboard.
  alloc_keeps_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> order_kept);
  alloc_into_free_entry :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> !live_q[alloc_id_i] || drop_i[alloc_id_i]);

  // Block on every older write still pending after this cycle's write clears, and on every older
  // read pending at the start of the cycle, whatever this cycle's read clears say
  for (genvar q = 0; q < NumQuery; q++) begin : g_query_check
    for (genvar e = 0; e < Entries; e++) begin : g_older
      older_write_blocks :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        query_checked[q] && older_q[e][query_id_i[q]] && live_q[e] && !drop_i[e]
        && (query_reads[q] & write_next[e]) != '0 |-> query_block_o[q]);
      older_access_blocks :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        query_checked[q] && older_q[e][query_id_i[q]] && live_q[e] && !drop_i[e]
        && (query_writes[q] & (write_next[e] | read_pending[e])) != '0 |-> query_block_o[q]);
    end
  end

endmodule

bind spw_scoreboard spw_scoreboard_sva #(
    .Cfg(Cfg),
    .NumClear(NumClear),
    .NumQuery(NumQuery),
    .Words(Words)
) u_scoreboard_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(start_q),
    .alloc_valid_i(alloc_valid_i),
    .alloc_id_i(alloc_id_i),
    .alloc_span_valid_i(alloc_span_valid_i),
    .alloc_span_lo_i(alloc_span_lo_i),
    .alloc_span_hi_i(alloc_span_hi_i),
    .alloc_v0_i(alloc_v0_i),
    .write_clear_valid_i(write_clear_valid_i),
    .write_clear_id_i(write_clear_id_i),
    .write_clear_last_i(write_clear_last_i),
    .write_clear_set_i(write_clear_set_i),
    .write_clear_lo_i(write_clear_lo_i),
    .read_clear_valid_i(read_clear_valid_i),
    .read_clear_id_i(read_clear_id_i),
    .read_clear_last_i(read_clear_last_i),
    .read_clear_set_i(read_clear_set_i),
    .read_clear_lo_i(read_clear_lo_i),
    .drop_i(drop_i),
    .query_valid_i(query_valid_i),
    .query_id_i(query_id_i),
    .query_read_valid_i(query_read_valid_i),
    .query_read_lo_i(query_read_lo_i),
    .query_read_hi_i(query_read_hi_i),
    .query_v0_i(query_v0_i),
    .query_write_valid_i(query_write_valid_i),
    .query_write_lo_i(query_write_lo_i),
    .query_write_hi_i(query_write_hi_i),
    .query_block_o(query_block_o)
);
