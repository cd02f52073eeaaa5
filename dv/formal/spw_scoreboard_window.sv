// Scoreboard reference window

module spw_scoreboard_window #(
    parameter int unsigned Entries = 4,
    parameter int unsigned Words = 4,
    parameter int unsigned NumClear = 2,
    localparam int unsigned IdW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input logic [IdW-1:0] alloc_id_i,
    input logic [Words-1:0] alloc_access_i,
    input logic [Words-1:0] alloc_write_i,
    input logic [Words-1:0] alloc_read_i,
    input logic [NumClear-1:0] write_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] write_clear_id_i,
    input logic [NumClear-1:0][Words-1:0] write_clear_words_i,
    input logic [NumClear-1:0] read_clear_valid_i,
    input logic [NumClear-1:0][IdW-1:0] read_clear_id_i,
    input logic [NumClear-1:0][Words-1:0] read_clear_words_i,
    input logic [Entries-1:0] drop_i,

    // Window state, with this cycle's clears applied to the pending words
    output logic [Entries-1:0] live_o,
    output logic [Entries-1:0][Entries-1:0] older_o,
    output logic [Entries-1:0][Words-1:0] access_o,
    output logic [Entries-1:0][Words-1:0] write_o,
    output logic [Entries-1:0][Words-1:0] write_pending_o,
    output logic [Entries-1:0][Words-1:0] read_pending_o
);

  logic [Entries-1:0] live_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Words-1:0] access_q;
  logic [Entries-1:0][Words-1:0] write_q;
  logic [Entries-1:0][Words-1:0] write_pending_q;
  logic [Entries-1:0][Words-1:0] read_pending_q;

  // Apply this cycle's clears
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      write_pending_o[e] = write_pending_q[e];
      read_pending_o[e]  = read_pending_q[e];
      for (int c = 0; c < NumClear; c++) begin
        if (write_clear_valid_i[c] && write_clear_id_i[c] == IdW'(e)) begin
          write_pending_o[e] &= ~write_clear_words_i[c];
        end
        if (read_clear_valid_i[c] && read_clear_id_i[c] == IdW'(e)) begin
          read_pending_o[e] &= ~read_clear_words_i[c];
        end
      end
    end
  end

  // Track allocation order and pending words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      older_q <= '0;
      access_q <= '0;
      write_q <= '0;
      write_pending_q <= '0;
      read_pending_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        write_pending_q[e] <= drop_i[e] ? '0 : write_pending_o[e];
        read_pending_q[e]  <= drop_i[e] ? '0 : read_pending_o[e];
        if (drop_i[e]) begin
          live_q[e] <= 1'b0;
        end
      end
      if (alloc_valid_i) begin
        live_q[alloc_id_i] <= 1'b1;
        access_q[alloc_id_i] <= alloc_access_i;
        write_q[alloc_id_i] <= alloc_write_i;
        write_pending_q[alloc_id_i] <= alloc_write_i;
        read_pending_q[alloc_id_i] <= alloc_read_i;
        for (int e = 0; e < Entries; e++) begin
          older_q[e][alloc_id_i] <= live_q[e] && !drop_i[e];
          older_q[alloc_id_i][e] <= 1'b0;
        end
      end
    end
  end

  assign live_o = live_q;
  assign older_o = older_q;
  assign access_o = access_q;
  assign write_o = write_q;

endmodule
