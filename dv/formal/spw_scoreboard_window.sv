// Scoreboard reference window

module spw_scoreboard_window #(
    parameter int unsigned Entries = 4,
    parameter int unsigned Words = 4,
    localparam int unsigned IdW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input logic [IdW-1:0] alloc_id_i,
    input logic [Words-1:0] alloc_write_i,
    input logic [Words-1:0] alloc_read_a_i,
    input logic [Words-1:0] alloc_read_b_i,
    input logic [Words-1:0] alloc_read_v0_i,

    // Words whose access is done in this cycle, per entry
    input logic [Entries-1:0][Words-1:0] write_done_i,
    input logic [Entries-1:0][Words-1:0] read_a_done_i,
    input logic [Entries-1:0][Words-1:0] read_b_done_i,
    input logic [Entries-1:0][Words-1:0] read_v0_done_i,
    input logic [Entries-1:0] drop_i,

    // Registered window state
    output logic [Entries-1:0] live_o,
    output logic [Entries-1:0][Entries-1:0] older_o,
    output logic [Entries-1:0][Words-1:0] write_pending_o,
    output logic [Entries-1:0][Words-1:0] read_pending_o,

    // Pending words once this cycle's done words are removed
    output logic [Entries-1:0][Words-1:0] write_next_o,
    output logic [Entries-1:0][Words-1:0] read_a_next_o,
    output logic [Entries-1:0][Words-1:0] read_b_next_o,
    output logic [Entries-1:0][Words-1:0] read_v0_next_o
);

  logic [Entries-1:0] live_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Words-1:0] write_q;
  logic [Entries-1:0][Words-1:0] read_a_q;
  logic [Entries-1:0][Words-1:0] read_b_q;
  logic [Entries-1:0][Words-1:0] read_v0_q;

  // Remove the done words
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      write_next_o[e] = write_q[e] & ~write_done_i[e];
      read_a_next_o[e] = read_a_q[e] & ~read_a_done_i[e];
      read_b_next_o[e] = read_b_q[e] & ~read_b_done_i[e];
      read_v0_next_o[e] = read_v0_q[e] & ~read_v0_done_i[e];
      write_pending_o[e] = write_q[e];
      read_pending_o[e] = read_a_q[e] | read_b_q[e] | read_v0_q[e];
    end
  end

  // Track allocation order and pending words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      older_q <= '0;
      write_q <= '0;
      read_a_q <= '0;
      read_b_q <= '0;
      read_v0_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        write_q[e]   <= drop_i[e] ? '0 : write_next_o[e];
        read_a_q[e]  <= drop_i[e] ? '0 : read_a_next_o[e];
        read_b_q[e]  <= drop_i[e] ? '0 : read_b_next_o[e];
        read_v0_q[e] <= drop_i[e] ? '0 : read_v0_next_o[e];
        if (drop_i[e]) begin
          live_q[e] <= 1'b0;
        end
      end
      if (alloc_valid_i) begin
        live_q[alloc_id_i] <= 1'b1;
        write_q[alloc_id_i] <= alloc_write_i;
        read_a_q[alloc_id_i] <= alloc_read_a_i;
        read_b_q[alloc_id_i] <= alloc_read_b_i;
        read_v0_q[alloc_id_i] <= alloc_read_v0_i;
        for (int e = 0; e < Entries; e++) begin
          older_q[e][alloc_id_i] <= live_q[e] && !drop_i[e];
          older_q[alloc_id_i][e] <= 1'b0;
        end
      end
    end
  end

  assign live_o  = live_q;
  assign older_o = older_q;

endmodule
