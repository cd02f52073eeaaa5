// Scoreboard proof harness at two registers and two lanes

module spw_scoreboard_formal
  import spw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic alloc_valid_i,
  input logic [1:0] alloc_id_i,
  input logic [2:0] alloc_span_valid_i,
  input logic [2:0][1:0] alloc_span_lo_i,
  input logic [2:0][1:0] alloc_span_hi_i,
  input logic alloc_v0_i,
  input logic [1:0] write_clear_valid_i,
  input logic [1:0][1:0] write_clear_id_i,
  input logic [1:0] write_clear_last_i,
  input logic [1:0] write_clear_set_i,
  input logic [1:0][1:0] write_clear_lo_i,
  input logic [1:0] read_clear_valid_i,
  input logic [1:0][1:0] read_clear_id_i,
  input logic [1:0] read_clear_last_i,
  input logic [1:0][1:0] read_clear_set_i,
  input logic [1:0][1:0][1:0] read_clear_lo_i,
  input logic [3:0] drop_i,
  input logic [3:0][0:0] write_port_i,
  input logic query_valid_i,
  input logic [1:0] query_id_i,
  input logic [1:0] query_read_valid_i,
  input logic [1:0][1:0] query_read_lo_i,
  input logic [1:0][1:0] query_read_hi_i,
  input logic query_v0_i,
  input logic query_write_valid_i,
  input logic [1:0] query_write_lo_i,
  input logic [1:0] query_write_hi_i,
  input logic [3:0][3:0] write_done_i,
  input logic [3:0][3:0] read_a_done_i,
  input logic [3:0][3:0] read_b_done_i,
  input logic [3:0][3:0] read_v0_done_i
);

  localparam spw_cfg_t SmallCfg = '{
    vlen: 256,
    elen: 64,
    num_lanes: 2,
    num_vregs: 2,
    num_scratch_vregs: 0,
    num_acc_vregs: 0,
    window_depth: 4,
    lane_queue_depth: 8,
    read_slots: 32,
    write_slots: 16,
    tag_width: 8,
    vaddr_width: 64,
    paddr_width: 56,
    page_bits: 12,
    axi_data_width: 256,
    axi_id_width: 5,
    max_burst_beats: 8
  };
  localparam int unsigned Entries = 4;
  localparam int unsigned Words = 4;
  localparam logic [Words-1:0] V0Words = 4'b0011;

  logic query_block;
  logic [1:0] last_alloc_q;
  logic [1:0] start;
  logic [1:0] next_start;

  // Allocate after the youngest entry, or after a rollback over dropped entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_alloc_q <= '1;
    end else if (alloc_valid_i) begin
      last_alloc_q <= alloc_id_i;
    end
  end

  assign start = last_alloc_q + 2'd1;
  assign next_start = alloc_id_i + 2'd1;

  spw_scoreboard #(
    .Cfg (SmallCfg),
    .NumClear (2),
    .NumQuery (1)
  ) u_scoreboard (
    .clk_i (clk_i),
    .rst_ni (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_id_i (alloc_id_i),
    .alloc_span_valid_i (alloc_span_valid_i),
    .alloc_span_lo_i (alloc_span_lo_i),
    .alloc_span_hi_i (alloc_span_hi_i),
    .alloc_v0_i (alloc_v0_i),
    .write_clear_valid_i (write_clear_valid_i),
    .write_clear_id_i (write_clear_id_i),
    .write_clear_last_i (write_clear_last_i),
    .write_clear_set_i (write_clear_set_i),
    .write_clear_lo_i (write_clear_lo_i),
    .read_clear_valid_i (read_clear_valid_i),
    .read_clear_id_i (read_clear_id_i),
    .read_clear_last_i (read_clear_last_i),
    .read_clear_set_i (read_clear_set_i),
    .read_clear_lo_i (read_clear_lo_i),
    .drop_i (drop_i),
    .write_port_i (write_port_i),
    .query_valid_i (query_valid_i),
    .query_id_i (query_id_i),
    .query_read_valid_i (query_read_valid_i),
    .query_read_lo_i (query_read_lo_i),
    .query_read_hi_i (query_read_hi_i),
    .query_v0_i (query_v0_i),
    .query_write_valid_i (query_write_valid_i),
    .query_write_lo_i (query_write_lo_i),
    .query_write_hi_i (query_write_hi_i),
    .query_block_o (query_block)
  );

  // Start in reset
  logic init_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done_q <= 1'b1;
  end

  always_comb begin
    if (!init_done_q) begin
      assume (!rst_ni);
    end
  end

  // Words of a span
  function automatic logic [Words-1:0] span_words(input logic valid, input logic [1:0] lo,
                                                  input logic [1:0] hi);
    logic [Words-1:0] words;
    words = '0;
    for (int w = 0; w < Words; w++) begin
      words[w] = valid && (2'(w) >= lo) && (2'(w) <= hi);
    end
    return words;
  endfunction

  function automatic logic [Words-1:0] below(input logic [1:0] lo);
    logic [Words-1:0] words;
    for (int w = 0; w < Words; w++) begin
      words[w] = (2'(w) < lo);
    end
    return words;
  endfunction

  // Shadow window: liveness, age order and exactly the pending words
  logic [Entries-1:0] live_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Words-1:0] write_pending;
  logic [Entries-1:0][Words-1:0] read_pending;
  logic [Entries-1:0][Words-1:0] write_next;
  logic [Entries-1:0][Words-1:0] read_a_next;
  logic [Entries-1:0][Words-1:0] read_b_next;
  logic [Entries-1:0][Words-1:0] read_v0_next;

  spw_scoreboard_window #(
    .Entries (Entries),
    .Words (Words)
  ) u_window (
    .clk_i (clk_i),
    .rst_ni (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_id_i (alloc_id_i),
    .alloc_write_i (span_words(alloc_span_valid_i[0], alloc_span_lo_i[0], alloc_span_hi_i[0])),
    .alloc_read_a_i (span_words(alloc_span_valid_i[1], alloc_span_lo_i[1], alloc_span_hi_i[1])),
    .alloc_read_b_i (span_words(alloc_span_valid_i[2], alloc_span_lo_i[2], alloc_span_hi_i[2])),
    .alloc_read_v0_i (alloc_v0_i ? V0Words : '0),
    .write_done_i (write_done_i),
    .read_a_done_i (read_a_done_i),
    .read_b_done_i (read_b_done_i),
    .read_v0_done_i (read_v0_done_i),
    .drop_i (drop_i),
    .live_o (live_q),
    .older_o (older_q),
    .write_pending_o (write_pending),
    .read_pending_o (read_pending),
    .write_next_o (write_next),
    .read_a_next_o (read_a_next),
    .read_b_next_o (read_b_next),
    .read_v0_next_o (read_v0_next)
  );

  // Environment of the sequencer. A stream moves a span only past words that are done, and
  // clears a whole kind only when all of its words are done.
  always_comb begin
    if (rst_ni) begin
      assume (!alloc_valid_i || !live_q[alloc_id_i] || drop_i[alloc_id_i]);

      // Keep the entries that stay live in the same circular order from the new start
      for (int o = 0; o < Entries; o++) begin
        for (int e = 0; e < Entries; e++) begin
          if (alloc_valid_i && live_q[o] && !drop_i[o] && live_q[e] && !drop_i[e]) begin
            assume (((2'(o) - start) < (2'(e) - start))
                == ((2'(o) - next_start) < (2'(e) - next_start)));
          end
        end
      end
      assume ((drop_i & ~live_q) == '0);
      for (int c = 0; c < 2; c++) begin
        if (write_clear_valid_i[c] && live_q[write_clear_id_i[c]] && !drop_i[write_clear_id_i[c]]) begin
          if (write_clear_last_i[c]) begin
            assume (write_next[write_clear_id_i[c]] == '0);
          end
          if (write_clear_set_i[c]) begin
            assume ((write_next[write_clear_id_i[c]] & below(write_clear_lo_i[c])) == '0);
          end
        end
        if (read_clear_valid_i[c] && live_q[read_clear_id_i[c]] && !drop_i[read_clear_id_i[c]]) begin
          if (read_clear_last_i[c]) begin
            assume (read_a_next[read_clear_id_i[c]] == '0);
            assume (read_b_next[read_clear_id_i[c]] == '0);
            assume (read_v0_next[read_clear_id_i[c]] == '0);
          end
          if (read_clear_set_i[c][0]) begin
            assume ((read_a_next[read_clear_id_i[c]] & below(read_clear_lo_i[c][0])) == '0);
          end
          if (read_clear_set_i[c][1]) begin
            assume ((read_b_next[read_clear_id_i[c]] & below(read_clear_lo_i[c][1])) == '0);
          end
        end
      end
    end
  end

  // Block on every older write still pending after this cycle's write progress on a word the
  // query reads, and on every such write, or read pending at the start of the cycle, of a word it
  // writes. The port of each entry is left free, so a write clear from any port may or may not
  // act in its own cycle, and read progress must not unblock a query before the next cycle.
  always_comb begin
    logic [Words-1:0] reads;
    logic [Words-1:0] writes;
    reads = span_words(query_read_valid_i[0], query_read_lo_i[0], query_read_hi_i[0])
        | span_words(query_read_valid_i[1], query_read_lo_i[1], query_read_hi_i[1])
        | (query_v0_i ? V0Words : '0);
    writes = span_words(query_write_valid_i, query_write_lo_i, query_write_hi_i);
    if (rst_ni && init_done_q && query_valid_i && live_q[query_id_i]) begin
      for (int e = 0; e < Entries; e++) begin
        if (older_q[e][query_id_i] && live_q[e] && !drop_i[e]) begin
          assert (((reads & write_next[e]) == '0) || query_block);
          assert (((writes & (write_next[e] | read_pending[e])) == '0) || query_block);
        end
      end
    end
  end

endmodule
