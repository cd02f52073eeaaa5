// Window scoreboard

module spw_scoreboard
  import spw_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    parameter int unsigned NumClear = 4,
    parameter int unsigned NumQuery = 7,
    parameter logic [NumQuery-1:0] QueryReadB = '1,
    parameter logic [NumQuery-1:0] QueryV0 = '1,
    parameter logic [NumQuery-1:0] QueryWrite = '1,
    localparam int unsigned Entries = Cfg.window_depth,
    localparam int unsigned Words = (Cfg.num_vregs + Cfg.num_scratch_vregs + Cfg.num_acc_vregs) * Cfg.vlen / (Cfg.num_lanes * Cfg.elen),
    localparam int unsigned IdW = $clog2(Entries),
    localparam int unsigned WordW = $clog2(Words),
    localparam int unsigned NumSpans = 3,
    localparam int unsigned PortW = (NumClear > 1) ? $clog2(NumClear) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // New entry: its write span, two read spans and the v0 read
    input logic alloc_valid_i,
    input logic [IdW-1:0] alloc_id_i,
    input logic [NumSpans-1:0] alloc_span_valid_i,
    input logic [NumSpans-1:0][WordW-1:0] alloc_span_lo_i,
    input logic [NumSpans-1:0][WordW-1:0] alloc_span_hi_i,
    input logic alloc_v0_i,

    // Progress reported by the streams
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

    // Clear port that reports each entry's writes. A wrong port only holds its clears for a cycle,
    // and a value of NumClear or more stands for none.
    input logic [Entries-1:0][PortW-1:0] write_port_i,

    // Words one entry is about to read and write
    input logic [NumQuery-1:0] query_valid_i,
    input logic [NumQuery-1:0][IdW-1:0] query_id_i,
    input logic [NumQuery-1:0][1:0] query_read_valid_i,
    input logic [NumQuery-1:0][1:0][WordW-1:0] query_read_lo_i,
    input logic [NumQuery-1:0][1:0][WordW-1:0] query_read_hi_i,
    input logic [NumQuery-1:0] query_v0_i,
    input logic [NumQuery-1:0] query_write_valid_i,
    input logic [NumQuery-1:0][WordW-1:0] query_write_lo_i,
    input logic [NumQuery-1:0][WordW-1:0] query_write_hi_i,
    output logic [NumQuery-1:0] query_block_o
);

  localparam int unsigned SpanWrite = 0;
  localparam int unsigned SpanReadA = 1;
  localparam int unsigned SpanReadB = 2;
  localparam logic [WordW-1:0] V0Last = WordW'(Cfg.vlen / (Cfg.num_lanes * Cfg.elen) - 1);

  logic [IdW-1:0] start_q;
  logic [Entries-1:0][NumSpans-1:0] span_valid_q;
  logic [Entries-1:0][NumSpans-1:0][WordW-1:0] span_lo_q;
  logic [Entries-1:0][NumSpans-1:0][WordW-1:0] span_hi_q;
  logic [Entries-1:0] v0_q;
  logic [Entries-1:0][NumSpans-1:0] span_valid_d;
  logic [Entries-1:0][NumSpans-1:0][WordW-1:0] span_lo_d;
  logic [Entries-1:0] v0_d;

  // Compare from the lowest bit up, so each bit costs one XOR and one multiplexer
  function automatic logic word_le(input logic [WordW-1:0] a, input logic [WordW-1:0] b);
    logic below;
    below = 1'b1;
    for (int i = 0; i < WordW; i++) begin
      below = (a[i] ^ b[i]) ? b[i] : below;
    end
    return below;
  endfunction

  // Copy the window's oldest position from the allocations. The age compare lies on the path from
  // the query ports to the block bits, so its start must come from a flop of this block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (alloc_valid_i) begin
      start_q <= alloc_id_i + 1'b1;
    end
  end

  // Apply this cycle's progress
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      span_valid_d[e] = span_valid_q[e];
      span_lo_d[e] = span_lo_q[e];
      v0_d[e] = v0_q[e];
      for (int c = 0; c < NumClear; c++) begin
        if (write_clear_valid_i[c] && (write_clear_id_i[c] == IdW'(e))) begin
          if (write_clear_last_i[c]) begin
            span_valid_d[e][SpanWrite] = 1'b0;
          end
          if (write_clear_set_i[c]) begin
            span_lo_d[e][SpanWrite] = write_clear_lo_i[c];
          end
        end
        if (read_clear_valid_i[c] && (read_clear_id_i[c] == IdW'(e))) begin
          if (read_clear_last_i[c]) begin
            span_valid_d[e][SpanReadA] = 1'b0;
            span_valid_d[e][SpanReadB] = 1'b0;
            v0_d[e] = 1'b0;
          end
          if (read_clear_set_i[c][0]) begin
            span_lo_d[e][SpanReadA] = read_clear_lo_i[c][0];
          end
          if (read_clear_set_i[c][1]) begin
            span_lo_d[e][SpanReadB] = read_clear_lo_i[c][1];
          end
        end
      end
      if (drop_i[e]) begin
        span_valid_d[e] = '0;
        v0_d[e] = 1'b0;
      end
    end
  end

  // Hold the spans, a new entry replacing whatever its iid held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_valid_q <= '0;
      v0_q <= '0;
    end else begin
      span_valid_q <= span_valid_d;
      v0_q <= v0_d;
      if (alloc_valid_i) begin
        span_valid_q[alloc_id_i] <= alloc_span_valid_i;
        v0_q[alloc_id_i] <= alloc_v0_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    span_lo_q <= span_lo_d;
    if (alloc_valid_i) begin
      span_lo_q[alloc_id_i] <= alloc_span_lo_i;
      span_hi_q[alloc_id_i] <= alloc_span_hi_i;
    end
  end

  // Query fields, with the kinds a query port never asks for tied off
  typedef struct packed {
    logic [1:0] read_valid;
    logic [1:0][WordW-1:0] read_lo;
    logic [1:0][WordW-1:0] read_hi;
    logic v0;
    logic write_valid;
    logic [WordW-1:0] write_lo;
    logic [WordW-1:0] write_hi;
  } query_t;

  function automatic logic overlap(input logic [WordW-1:0] lo_a, input logic [WordW-1:0] hi_a,
                                   input logic [WordW-1:0] lo_b, input logic [WordW-1:0] hi_b);
    return word_le(lo_a, hi_b) && word_le(lo_b, hi_a);
  endfunction

  // Compare a write span's low bound with the high end of each kind a query asks for, in the
  // order read A, read B, v0 and write
  function automatic logic [3:0] low_reaches(input logic [1:0][WordW-1:0] read_hi,
                                             input logic [WordW-1:0] write_hi,
                                             input logic [WordW-1:0] lo);
    return {word_le(lo, write_hi), word_le(lo, V0Last), word_le(lo, read_hi[1]),
            word_le(lo, read_hi[0])};
  endfunction

  // Compare a write span's high bound with the low end of each kind, v0 starting at word 0
  function automatic logic [3:0] high_reaches(input logic [1:0][WordW-1:0] read_lo,
                                              input logic [WordW-1:0] write_lo,
                                              input logic [WordW-1:0] hi);
    return {word_le(write_lo, hi), 1'b1, word_le(read_lo[1], hi), word_le(read_lo[0], hi)};
  endfunction

  // Hits on the older read spans A and B and the v0 read, by a write of the query
  function automatic logic [2:0] read_span_hits(
      input logic write_valid, input logic [WordW-1:0] write_lo, input logic [WordW-1:0] write_hi,
      input logic [1:0] valid, input logic [1:0][WordW-1:0] lo, input logic [1:0][WordW-1:0] hi,
      input logic v0);
    logic [2:0] hits;
    hits[0] = valid[0] && overlap(write_lo, write_hi, lo[0], hi[0]);
    hits[1] = valid[1] && overlap(write_lo, write_hi, lo[1], hi[1]);
    hits[2] = v0 && word_le(write_lo, V0Last);
    return write_valid ? hits : '0;
  endfunction

  logic [Entries-1:0][NumSpans-1:0] span_held;
  logic [Entries-1:0] v0_held;
  logic [Entries-1:0] from_start;
  logic [Entries-1:0][PortW-1:0] port;
  logic [Entries-1:0] clear_acts;
  logic [Entries-1:0] clear_moves;
  logic [Entries-1:0] write_valid_next;
  query_t [NumQuery-1:0] query;

  // Apply this cycle's drops to the held spans, and work out what a clear from the entry's own
  // port leaves of its write span. Only the clear's valid bit is late, and it picks one of the two
  // write hits of the entry just before the OR over the entries below.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      from_start[e] = (IdW'(e) >= start_q);
      span_held[e] = drop_i[e] ? '0 : span_valid_q[e];
      v0_held[e] = v0_q[e] && !drop_i[e];
      port[e] = write_port_i[e];
      clear_acts[e] = 1'b0;
      clear_moves[e] = 1'b0;
      write_valid_next[e] = span_held[e][SpanWrite];
      for (int c = 0; c < NumClear; c++) begin
        if ((port[e] == PortW'(c)) && (write_clear_id_i[c] == IdW'(e))) begin
          clear_acts[e] = write_clear_valid_i[c];
          clear_moves[e] = write_clear_set_i[c];
          if (write_clear_last_i[c]) begin
            write_valid_next[e] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NumQuery; q++) begin
      query[q].read_valid[0] = query_read_valid_i[q][0];
      query[q].read_valid[1] = QueryReadB[q] && query_read_valid_i[q][1];
      query[q].read_lo = query_read_lo_i[q];
      query[q].read_hi = query_read_hi_i[q];
      query[q].v0 = QueryV0[q] && query_v0_i[q];
      query[q].write_valid = QueryWrite[q] && query_write_valid_i[q];
      query[q].write_lo = query_write_lo_i[q];
      query[q].write_hi = query_write_hi_i[q];
    end
  end

  // Compare the queries with the registered spans, except that a write clear from the entry's own
  // port acts on the queries in its own cycle. Each entry's write span is compared before and after
  // the port's clear, and the clear's valid bit picks one, so that a lane's write report reaches
  // the issue through a multiplexer and the OR over the entries. Write clears from another port and
  // every read clear act from the next cycle, which only blocks more.
  // A span whose low bound passed its high bound is not treated as empty. The streams clear a
  // kind with its last access before that can happen, and a stale span only blocks more.
  for (genvar q = 0; q < NumQuery; q++) begin : g_query
    logic wrap;
    logic [NumClear-1:0][3:0] clear_low;
    logic [Entries-1:0][3:0] held_low;
    logic [Entries-1:0][3:0] high;
    logic [Entries-1:0][3:0] next_low;
    logic [3:0] kinds;
    logic [Entries-1:0] older;
    logic [Entries-1:0] write_hit_held;
    logic [Entries-1:0] write_hit_next;
    logic [Entries-1:0] read_hit;
    logic [Entries-1:0] hit;

    // Find the older entries from start_q up to the query, going round the window past its end
    assign wrap = (query_id_i[q] < start_q);
    assign kinds = {query[q].write_valid, query[q].v0, query[q].read_valid};

    // Compare the low bound that each port's clear sets once per port, because it is the same
    // for every entry of the port
    always_comb begin
      for (int c = 0; c < NumClear; c++) begin
        clear_low[c] = low_reaches(query[q].read_hi, query[q].write_hi, write_clear_lo_i[c]);
      end
    end

    always_comb begin
      for (int e = 0; e < Entries; e++) begin
        older[e] = wrap ? (from_start[e] || (IdW'(e) < query_id_i[q]))
                        : (from_start[e] && (IdW'(e) < query_id_i[q]));
        held_low[e] = low_reaches(query[q].read_hi, query[q].write_hi, span_lo_q[e][SpanWrite]);
        high[e] = high_reaches(query[q].read_lo, query[q].write_lo, span_hi_q[e][SpanWrite]);
        next_low[e] = clear_moves[e] ? clear_low[port[e]] : held_low[e];
        write_hit_held[e] = span_held[e][SpanWrite] && |(kinds & held_low[e] & high[e]);
        write_hit_next[e] = write_valid_next[e] && |(kinds & next_low[e] & high[e]);
        read_hit[e] = |read_span_hits(
          query[q].write_valid,
          query[q].write_lo,
          query[q].write_hi,
          span_held[e][SpanReadB:SpanReadA],
          span_lo_q[e][SpanReadB:SpanReadA],
          span_hi_q[e][SpanReadB:SpanReadA],
          v0_held[e]
        );
        hit[e] = older[e] && ((clear_acts[e] ? write_hit_next[e] : write_hit_held[e])
                              || read_hit[e]);
      end
    end

    assign query_block_o[q] = query_valid_i[q] && |hit;
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < Entries; e++) begin : g_entry_check
    dropped_entry_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_i[e] && !(alloc_valid_i && alloc_id_i == IdW'(e)) |=> span_valid_q[e] == '0
      && !v0_q[e]);
  end

  for (genvar c = 0; c < NumClear; c++) begin : g_clear_check
    write_lo_forward :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_clear_valid_i[c] && write_clear_set_i[c] && !drop_i[write_clear_id_i[c]]
      && span_valid_q[write_clear_id_i[c]][SpanWrite] |->
        write_clear_lo_i[c] >= span_lo_q[write_clear_id_i[c]][SpanWrite]);
  end
`endif

endmodule
