// Slide of one destination element group

module spw_perm_slide
  import spw_pkg::*;
#(
    localparam int unsigned SrcEgs = MAX_EGS,
    localparam int unsigned ByteOffsetW = $clog2(MAX_EGS * EG_BYTES + 1)
) (
    input logic [SrcEgs-1:0][EG_W-1:0] src_i,
    input eg_idx_t eg_i,
    input logic down_i,
    input logic [ByteOffsetW-1:0] offset_bytes_i,
    input logic [ByteOffsetW-1:0] vlmax_bytes_i,
    output logic [EG_W-1:0] data_o,
    output logic [EG_BYTES-1:0] in_range_o
);

  localparam int unsigned EgBytesLog2 = $clog2(EG_BYTES);
  localparam int unsigned StartW = ByteOffsetW + 2;

  typedef logic signed [StartW-1:0] start_t;

  start_t start;
  start_t low_eg;
  start_t high_eg;
  logic [EgBytesLog2-1:0] shift;
  logic [EG_W-1:0] low_data;
  logic [EG_W-1:0] high_data;
  // verilator lint_off UNUSEDSIGNAL
  // The top half of the shifted window is never selected
  logic [2*EG_W-1:0] window;
  // verilator lint_on UNUSEDSIGNAL

  // Locate the first source byte of the group
  always_comb begin
    start = start_t'({eg_i, EgBytesLog2'(0)});
    if (down_i) begin
      start = start + start_t'(offset_bytes_i);
    end else begin
      start = start - start_t'(offset_bytes_i);
    end
    low_eg  = start >>> EgBytesLog2;
    high_eg = low_eg + start_t'(1);
    shift   = start[EgBytesLog2-1:0];
  end

  // Pick the two source groups the window spans
  always_comb begin
    low_data  = '0;
    high_data = '0;
    for (int g = 0; g < SrcEgs; g++) begin
      if (low_eg == start_t'(g)) begin
        low_data = src_i[g];
      end
      if (high_eg == start_t'(g)) begin
        high_data = src_i[g];
      end
    end
    window = {high_data, low_data} >> {shift, 3'b000};
    data_o = window[EG_W-1:0];
  end

  // Flag bytes whose source lies inside the group
  always_comb begin
    for (int b = 0; b < EG_BYTES; b++) begin
      if (down_i) begin
        in_range_o[b] = (start + start_t'(b)) < start_t'(vlmax_bytes_i);
      end else begin
        in_range_o[b] = (start + start_t'(b)) >= start_t'(0);
      end
    end
  end

endmodule
