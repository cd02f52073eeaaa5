// Scoreboard proof harness at two registers and two lanes

module spw_scoreboard_formal
  import spw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic alloc_valid_i,
  input logic [1:0] alloc_id_i,
  input logic [3:0] alloc_write_i,
  input logic [3:0] alloc_read_i,
  input logic [1:0] write_clear_valid_i,
  input logic [1:0][1:0] write_clear_id_i,
  input logic [1:0][3:0] write_clear_words_i,
  input logic [1:0] read_clear_valid_i,
  input logic [1:0][1:0] read_clear_id_i,
  input logic [1:0][3:0] read_clear_words_i,
  input logic [3:0] drop_i,
  input logic [3:0] query_i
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

  logic [3:0] query_write;
  logic [3:0] query_read;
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
    .start_i (start),
    .alloc_valid_i (alloc_valid_i),
    .alloc_id_i (alloc_id_i),
    .alloc_write_i (alloc_write_i),
    .alloc_read_i (alloc_read_i),
    .write_clear_valid_i (write_clear_valid_i),
    .write_clear_id_i (write_clear_id_i),
    .write_clear_words_i (write_clear_words_i),
    .read_clear_valid_i (read_clear_valid_i),
    .read_clear_id_i (read_clear_id_i),
    .read_clear_words_i (read_clear_words_i),
    .drop_i (drop_i),
    .query_i (query_i),
    .query_write_o (query_write),
    .query_read_o (query_read)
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

  // Shadow window: liveness, age order and pending words
  logic [Entries-1:0] live_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Words-1:0] access_q;
  logic [Entries-1:0][Words-1:0] write_q;
  logic [Entries-1:0][Words-1:0] wpend_now;
  logic [Entries-1:0][Words-1:0] rpend_now;

  spw_scoreboard_window #(
    .Entries (Entries),
    .Words (Words),
    .NumClear (2)
  ) u_window (
    .clk_i (clk_i),
    .rst_ni (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_id_i (alloc_id_i),
    .alloc_access_i (alloc_write_i | alloc_read_i),
    .alloc_write_i (alloc_write_i),
    .alloc_read_i (alloc_read_i),
    .write_clear_valid_i (write_clear_valid_i),
    .write_clear_id_i (write_clear_id_i),
    .write_clear_words_i (write_clear_words_i),
    .read_clear_valid_i (read_clear_valid_i),
    .read_clear_id_i (read_clear_id_i),
    .read_clear_words_i (read_clear_words_i),
    .drop_i (drop_i),
    .live_o (live_q),
    .older_o (older_q),
    .access_o (access_q),
    .write_o (write_q),
    .write_pending_o (wpend_now),
    .read_pending_o (rpend_now)
  );

  // Environment of the sequencer
  logic [1:0] query_id;

  always_comb begin
    query_id = '0;
    for (int e = 0; e < Entries; e++) begin
      if (query_i[e]) begin
        query_id = 2'(e);
      end
    end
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
      assume ((query_i & (query_i - 4'd1)) == '0);
      assume ((query_i & ~live_q) == '0);
      assume ((query_i & drop_i) == '0);
      assume (!(alloc_valid_i && query_i[alloc_id_i]));
      for (int c = 0; c < 2; c++) begin
        assume (!write_clear_valid_i[c] || live_q[write_clear_id_i[c]]);
        assume (!read_clear_valid_i[c] || live_q[read_clear_id_i[c]]);
      end
    end
  end

  // Every pending older write or read of a word the entry touches shows up, and nothing else does
  always_comb begin
    logic [Words-1:0] older_writes;
    logic [Words-1:0] older_reads;
    older_writes = '0;
    older_reads = '0;
    if (rst_ni && init_done_q && (query_i != '0)) begin
      for (int e = 0; e < Entries; e++) begin
        if (older_q[e][query_id] && live_q[e] && !drop_i[e]) begin
          assert (((access_q[query_id] & wpend_now[e]) & ~query_write) == '0);
          assert (((write_q[query_id] & rpend_now[e]) & ~query_read) == '0);
          older_writes |= wpend_now[e];
          older_reads |= rpend_now[e];
        end
      end
      assert ((query_write & ~older_writes) == '0);
      assert ((query_read & ~older_reads) == '0);
    end
  end

endmodule
