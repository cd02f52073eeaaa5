// Element-group buffer split by lane word

module spw_lsu_rdbuf
  import spw_pkg::*;
#(
    parameter  int unsigned Depth = 32,
    localparam int unsigned IdxW  = $clog2(Depth)
) (
    input logic clk_i,

    input logic write_i,
    input logic [IdxW-1:0] write_idx_i,
    input logic [EG_W-1:0] write_data_i,

    input  logic [1:0][IdxW-1:0] read_idx_i,
    output logic [1:0][EG_W-1:0] read_data_o
);

  // Each quarter holds one 64-bit word of every entry, so no array exceeds Depth x 64 bits
  for (genvar quarter = 0; quarter < NUM_LANES; quarter++) begin : g_quarter
    lane_word_t storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        storage_q[write_idx_i] <= write_data_i[quarter*LANE_WORD_W+:LANE_WORD_W];
      end
    end

    for (genvar port = 0; port < 2; port++) begin : g_port
      assign read_data_o[port][quarter*LANE_WORD_W+:LANE_WORD_W] = storage_q[read_idx_i[port]];
    end
  end

endmodule
