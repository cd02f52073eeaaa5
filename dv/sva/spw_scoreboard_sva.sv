// Scoreboard hazard checks

module spw_scoreboard_sva
  import spw_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    parameter int unsigned NumClear = 4,
    parameter int unsigned NumQuery = 7,
    parameter logic [NumQuery-1:0] ReadQueries = '1,
    parameter int unsigned Words = (Cfg.num_vregs + Cfg.num_scratch_vregs + Cfg.num_acc_vregs) * Cfg.vlen
        / (Cfg.num_lanes * Cfg.elen),
    localparam int unsigned Entries = Cfg.window_depth,
    localparam int unsigned IdW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [IdW-1:0] start_i,
    input logic alloc_valid_i,
    input logic [IdW-1:0] alloc_id_i,
    input logic [Words-1:0] alloc_write_i,
    input logic [Words-1:0] alloc_read_i,
    input logic [NumClear-1:0] write_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] write_clear_id_i,
    input logic [NumClear-1:0][Words-1:0] write_clear_words_i,
    input logic [NumClear-1:0] read_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] read_clear_id_i,
    input logic [NumClear-1:0][Words-1:0] read_clear_words_i,
    input logic [Entries-1:0] drop_i,
    input logic [NumQuery-1:0][Entries-1:0] query_i,
    input logic [NumQuery-1:0][Words-1:0] query_write_o,
    input logic [NumQuery-1:0][Words-1:0] query_read_o
);

  // Reference window
  logic [Entries-1:0] live_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Words-1:0] access_q;
  logic [Entries-1:0][Words-1:0] write_q;
  logic [Entries-1:0][Words-1:0] write_pending;
  logic [Entries-1:0][Words-1:0] read_pending;

  spw_scoreboard_window #(
      .Entries (Entries),
      .Words   (Words),
      .NumClear(NumClear)
  ) u_window (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_id_i(alloc_id_i),
      .alloc_access_i(alloc_write_i | alloc_read_i),
      .alloc_write_i(alloc_write_i),
      .alloc_read_i(alloc_read_i),
      .write_clear_valid_i(write_clear_valid_i),
      .write_clear_id_i(write_clear_id_i),
      .write_clear_words_i(write_clear_words_i),
      .read_clear_valid_i(read_clear_valid_i),
      .read_clear_id_i(read_clear_id_i),
      .read_clear_words_i(read_clear_words_i),
      .drop_i(drop_i),
      .live_o(live_q),
      .older_o(older_q),
      .access_o(access_q),
      .write_o(write_q),
      .write_pending_o(write_pending),
      .read_pending_o(read_pending)
  );

  // Decode each query and gather what its older entries hold
  logic [NumQuery-1:0][IdW-1:0] query_entry;
  logic [NumQuery-1:0] query_checked;
  logic [NumQuery-1:0][Words-1:0] older_writes;
  logic [NumQuery-1:0][Words-1:0] older_reads;

  always_comb begin
    for (int q = 0; q < NumQuery; q++) begin
      query_entry[q] = '0;
      for (int e = 0; e < Entries; e++) begin
        if (query_i[q][e]) begin
          query_entry[q] = IdW'(e);
        end
      end

      // Check only queries of a live entry that is not dropped or allocated in this cycle,
      // because a stream can keep querying an entry that has left the window and ignore the answer.
      query_checked[q] = (query_i[q] != '0) && ((query_i[q] & (~live_q | drop_i)) == '0)
          && !(alloc_valid_i && query_i[q][alloc_id_i]);
      older_writes[q] = '0;
      older_reads[q] = '0;
      for (int e = 0; e < Entries; e++) begin
        if (older_q[e][query_entry[q]] && live_q[e] && !drop_i[e]) begin
          older_writes[q] |= write_pending[e];
          older_reads[q] |= read_pending[e];
        end
      end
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

  // Report every pending older access
  for (genvar q = 0; q < NumQuery; q++) begin : g_query_check
    for (genvar e = 0; e < Entries; e++) begin : g_older
      older_write_reported :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        query_checked[q] && older_q[e][query_entry[q]] && live_q[e] && !drop_i[e] |->
          (access_q[query_entry[q]] & write_pending[e] & ~query_write_o[q]) == '0);
      older_read_reported :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ReadQueries[q] && query_checked[q] && older_q[e][query_entry[q]] && live_q[e] && !drop_i[e] |->
          (write_q[query_entry[q]] & read_pending[e] & ~query_read_o[q]) == '0);
    end

    // Report nothing else
    write_hazard_is_older :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      query_checked[q] |-> (query_write_o[q] & ~older_writes[q]) == '0);
    read_hazard_is_older :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      query_checked[q] |-> (query_read_o[q] & ~older_reads[q]) == '0);
  end

endmodule

bind spw_scoreboard spw_scoreboard_sva #(
    .Cfg(Cfg),
    .NumClear(NumClear),
    .NumQuery(NumQuery),
    .ReadQueries(ReadQueries),
    .Words(Words)
) u_scoreboard_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(start_i),
    .alloc_valid_i(alloc_valid_i),
    .alloc_id_i(alloc_id_i),
    .alloc_write_i(alloc_write_i),
    .alloc_read_i(alloc_read_i),
    .write_clear_valid_i(write_clear_valid_i),
    .write_clear_id_i(write_clear_id_i),
    .write_clear_words_i(write_clear_words_i),
    .read_clear_valid_i(read_clear_valid_i),
    .read_clear_id_i(read_clear_id_i),
    .read_clear_words_i(read_clear_words_i),
    .drop_i(drop_i),
    .query_i(query_i),
    .query_write_o(query_write_o),
    .query_read_o(query_read_o)
);
