// Window scoreboard

module spw_scoreboard
  import spw_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    parameter int unsigned NumClear = 4,
    parameter int unsigned NumQuery = 7,
    parameter logic [NumQuery-1:0] ReadQueries = '1,
    localparam int unsigned Entries = Cfg.window_depth,
    localparam int unsigned Words = (Cfg.num_vregs + Cfg.num_scratch_vregs + Cfg.num_acc_vregs) * Cfg.vlen / (Cfg.num_lanes * Cfg.elen),
    localparam int unsigned IdW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Oldest position of the window, from which the entries are allocated in order
    input logic [IdW-1:0] start_i,

    // New entry and the words it touches
    input logic alloc_valid_i,
    input logic [IdW-1:0] alloc_id_i,
    input logic [Words-1:0] alloc_write_i,
    input logic [Words-1:0] alloc_read_i,

    // Progress reported by the lanes
    input logic [NumClear-1:0] write_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] write_clear_id_i,
    input logic [NumClear-1:0][Words-1:0] write_clear_words_i,
    input logic [NumClear-1:0] read_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] read_clear_id_i,
    input logic [NumClear-1:0][Words-1:0] read_clear_words_i,
    input logic [Entries-1:0] drop_i,

    // Pending older writes and reads seen by one entry
    input  logic [NumQuery-1:0][Entries-1:0] query_i,
    output logic [NumQuery-1:0][  Words-1:0] query_write_o,
    output logic [NumQuery-1:0][  Words-1:0] query_read_o
);

  logic [Entries-1:0][Words-1:0] write_pend_q;
  logic [Entries-1:0][Words-1:0] read_pend_q;
  logic [Entries-1:0][Words-1:0] write_pend;
  logic [Entries-1:0][Words-1:0] read_pend;
  logic [Entries-1:0][IdW-1:0] age;
  logic [NumQuery-1:0][IdW-1:0] query_age;
  logic [NumQuery-1:0][Entries-1:0] older;

  // Apply this cycle's progress. The queries below see it at once, which lets a dependent
  // micro-op issue in the cycle its producer's report arrives. This is the chaining path.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic [Words-1:0] write_clear;
      logic [Words-1:0] read_clear;
      write_clear = '0;
      read_clear  = '0;
      for (int c = 0; c < NumClear; c++) begin
        if (write_clear_valid_i[c] && (write_clear_id_i[c] == IdW'(e))) begin
          write_clear |= write_clear_words_i[c];
        end
        if (read_clear_valid_i[c] && (read_clear_id_i[c] == IdW'(e))) begin
          read_clear |= read_clear_words_i[c];
        end
      end
      write_pend[e] = drop_i[e] ? '0 : (write_pend_q[e] & ~write_clear);
      read_pend[e]  = drop_i[e] ? '0 : (read_pend_q[e] & ~read_clear);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pend_q <= '0;
      read_pend_q  <= '0;
    end else begin
      write_pend_q <= write_pend;
      read_pend_q  <= read_pend;
      if (alloc_valid_i) begin
        write_pend_q[alloc_id_i] <= alloc_write_i;
        read_pend_q[alloc_id_i]  <= alloc_read_i;
      end
    end
  end

  // Find the entries older than each querying entry. Every older entry is either still live or
  // holds no pending word, so its whole pending set can be merged. The words that the querying
  // entry touches then see exactly the pending accesses of its older entries.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      age[e] = IdW'(e) - start_i;
    end
    for (int q = 0; q < NumQuery; q++) begin
      query_age[q] = '0;
      for (int e = 0; e < Entries; e++) begin
        if (query_i[q][e]) begin
          query_age[q] |= age[e];
        end
      end
      for (int e = 0; e < Entries; e++) begin
        older[q][e] = (age[e] < query_age[q]);
      end
    end
  end

  // Answer the queries
  always_comb begin
    for (int q = 0; q < NumQuery; q++) begin
      query_write_o[q] = '0;
      query_read_o[q]  = '0;
      for (int e = 0; e < Entries; e++) begin
        query_write_o[q] |= write_pend[e] & {Words{older[q][e]}};
        if (ReadQueries[q]) begin
          query_read_o[q] |= read_pend[e] & {Words{older[q][e]}};
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check each single-word write against what is still pending
  for (genvar c = 0; c < NumClear; c++) begin : g_clear_check
    write_within_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_clear_valid_i[c] && $onehot(
        write_clear_words_i[c]
    ) && !drop_i[write_clear_id_i[c]] |->
        |(write_pend_q[write_clear_id_i[c]] & write_clear_words_i[c]));
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry_check
    dropped_entry_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_i[e] && !(alloc_valid_i && alloc_id_i == IdW'(e)) |=> write_pend_q[e] == '0
      && read_pend_q[e] == '0);
  end

  for (genvar q = 0; q < NumQuery; q++) begin : g_query_check
    query_one_hot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(query_i[q]));
  end
`endif

endmodule
