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
    localparam int unsigned NumSpans = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Oldest position of the window, from which the entries are allocated in order
    input logic [IdW-1:0] start_i,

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

  logic [Entries-1:0][NumSpans-1:0] span_valid_q;
  logic [Entries-1:0][NumSpans-1:0][WordW-1:0] span_lo_q;
  logic [Entries-1:0][NumSpans-1:0][WordW-1:0] span_hi_q;
  logic [Entries-1:0] v0_q;
  logic [Entries-1:0][NumSpans-1:0] span_valid_d;
  logic [Entries-1:0][NumSpans-1:0][WordW-1:0] span_lo_d;
  logic [Entries-1:0] v0_d;

  // Compare from the lowest bit up, so each bit costs one XOR and one multiplexer
  function automatic logic word_le(input logic [WordW-1:0] a, input logic [WordW-1:0] b);
    logic le;
    le = 1'b1;
    for (int i = 0; i < WordW; i++) begin
      le = (a[i] ^ b[i]) ? b[i] : le;
    end
    return le;
  endfunction

  // Compare ages the same way
  function automatic logic age_lt(input logic [IdW-1:0] a, input logic [IdW-1:0] b);
    logic lt;
    lt = 1'b0;
    for (int i = 0; i < IdW; i++) begin
      lt = (a[i] ^ b[i]) ? b[i] : lt;
    end
    return lt;
  endfunction

  logic [Entries-1:0][NumSpans-1:0] span_live;
  logic [Entries-1:0] v0_write;
  logic [Entries-1:0][IdW-1:0] age;
  logic [NumQuery-1:0][IdW-1:0] query_age;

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

  // Queries see this cycle's progress, so a dependent micro-op can issue in the cycle its
  // producer's report arrives. Only a 7-bit span bound lies between the report and the compare.
  // A span whose low bound passed its high bound is not treated as empty. The streams clear a
  // kind with its last access before that can happen, and a stale span only blocks more.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      age[e] = IdW'(e) - start_i;
      span_live[e] = span_valid_d[e];
      v0_write[e] = span_live[e][SpanWrite] && word_le(span_lo_d[e][SpanWrite], V0Last);
    end
  end

  // Answer the queries
  for (genvar q = 0; q < NumQuery; q++) begin : g_query
    logic [Entries-1:0] older_hit;

    assign query_age[q] = query_id_i[q] - start_i;

    for (genvar e = 0; e < Entries; e++) begin : g_entry
      logic read_hit;
      logic write_hit;

      always_comb begin
        read_hit = query_read_valid_i[q][0] && span_live[e][SpanWrite] &&
            word_le(query_read_lo_i[q][0], span_hi_q[e][SpanWrite]) &&
            word_le(span_lo_d[e][SpanWrite], query_read_hi_i[q][0]);
        if (QueryReadB[q]) begin
          read_hit |= query_read_valid_i[q][1] && span_live[e][SpanWrite] &&
              word_le(query_read_lo_i[q][1], span_hi_q[e][SpanWrite]) &&
              word_le(span_lo_d[e][SpanWrite], query_read_hi_i[q][1]);
        end
        if (QueryV0[q]) begin
          read_hit |= query_v0_i[q] && v0_write[e];
        end
      end

      always_comb begin
        write_hit = 1'b0;
        if (QueryWrite[q]) begin
          for (int s = 0; s < NumSpans; s++) begin
            write_hit |= span_live[e][s] && word_le(query_write_lo_i[q], span_hi_q[e][s]) &&
                word_le(span_lo_d[e][s], query_write_hi_i[q]);
          end
          write_hit |= v0_d[e] && word_le(query_write_lo_i[q], V0Last);
          write_hit &= query_write_valid_i[q];
        end
      end

      assign older_hit[e] = age_lt(age[e], query_age[q]) && (read_hit || write_hit);
    end

    assign query_block_o[q] = query_valid_i[q] && (|older_hit);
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
