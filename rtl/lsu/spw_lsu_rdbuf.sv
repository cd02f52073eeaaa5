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

    // Entries read_idx_i and read_idx_i + 1, in that order
    input  logic [IdxW-1:0]           read_idx_i,
    output logic [     1:0][EG_W-1:0] read_data_o
);

  localparam int unsigned HalfDepth = Depth / 2;
  localparam int unsigned HalfIdxW = IdxW - 1;

  logic [HalfIdxW-1:0] even_idx;
  logic [HalfIdxW-1:0] odd_idx;
  logic [EG_W-1:0] even_data;
  logic [EG_W-1:0] odd_data;

  // Read one even and one odd entry, since two neighbours are never in the same half
  assign even_idx = HalfIdxW'((read_idx_i + 1'b1) >> 1);
  assign odd_idx  = HalfIdxW'(read_idx_i >> 1);

  // Each quarter holds one 64-bit word of every entry, so no array exceeds Depth x 64 bits
  for (genvar quarter = 0; quarter < NUM_LANES; quarter++) begin : g_quarter
    lane_word_t even_q[HalfDepth];
    lane_word_t odd_q [HalfDepth];

    always_ff @(posedge clk_i) begin
      if (write_i && !write_idx_i[0]) begin
        even_q[write_idx_i[IdxW-1:1]] <= write_data_i[quarter*LANE_WORD_W+:LANE_WORD_W];
      end
      if (write_i && write_idx_i[0]) begin
        odd_q[write_idx_i[IdxW-1:1]] <= write_data_i[quarter*LANE_WORD_W+:LANE_WORD_W];
      end
    end

    assign even_data[quarter*LANE_WORD_W+:LANE_WORD_W] = even_q[even_idx];
    assign odd_data[quarter*LANE_WORD_W+:LANE_WORD_W]  = odd_q[odd_idx];
  end

  assign read_data_o[0] = read_idx_i[0] ? odd_data : even_data;
  assign read_data_o[1] = read_idx_i[0] ? even_data : odd_data;

endmodule
