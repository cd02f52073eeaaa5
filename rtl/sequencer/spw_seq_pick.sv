// Oldest entries of a stream

module spw_seq_pick #(
    parameter int unsigned Entries = 32,
    parameter int unsigned NumPick = 3,
    localparam int unsigned IdW = $clog2(Entries)
) (
    input logic [Entries-1:0] cand_i,
    input logic [IdW-1:0] start_i,
    output logic [NumPick-1:0] valid_o,
    output logic [NumPick-1:0][IdW-1:0] id_o
);

  logic [Entries-1:0] rotated;

  // Rotate so that the oldest position comes first
  always_comb begin
    for (int k = 0; k < Entries; k++) begin
      rotated[k] = cand_i[IdW'(k)+start_i];
    end
  end

  // Take the lowest set bits in turn
  always_comb begin
    logic [Entries-1:0] left;
    left = rotated;
    valid_o = '0;
    id_o = '0;
    for (int p = 0; p < NumPick; p++) begin
      logic [IdW-1:0] offset;
      offset = '0;
      for (int e = Entries - 1; e >= 0; e--) begin
        if (left[e]) begin
          offset = IdW'(e);
        end
      end
      valid_o[p] = |left;
      id_o[p] = offset + start_i;
      left[offset] = 1'b0;
    end
  end

endmodule
