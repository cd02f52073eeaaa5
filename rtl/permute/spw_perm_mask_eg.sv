// Set-before-first, population count and find-first of one mask group

module spw_perm_mask_eg
  import spw_pkg::*;
#(
    localparam int unsigned CountW = $clog2(EG_W + 1),
    localparam int unsigned IndexW = $clog2(EG_W)
) (
    input logic [EG_W-1:0] mask_i,
    input logic [EG_W-1:0] active_i,
    input logic [EG_W-1:0] old_i,
    input logic found_i,
    input logic set_before_i,
    input logic set_at_i,
    output logic [EG_W-1:0] result_o,
    output logic [CountW-1:0] count_o,
    output logic first_valid_o,
    output logic [IndexW-1:0] first_index_o,
    output logic found_o
);

  localparam int unsigned Levels = $clog2(EG_W);

  logic [EG_W-1:0] hits;
  logic [EG_W-1:0] prefix;
  logic [EG_W-1:0] earlier;
  logic [EG_W-1:0] first_hot;
  logic [EG_W-1:0] computed;

  assign hits = mask_i & active_i;

  // Build the inclusive prefix OR in log depth
  always_comb begin
    prefix = hits;
    for (int level = 0; level < Levels; level++) begin
      prefix = prefix | (prefix << (1 << level));
    end
  end

  assign earlier   = (prefix << 1) | {EG_W{found_i}};
  assign first_hot = hits & ~earlier;

  // Select set-before, set-including or set-only-first per bit
  always_comb begin
    for (int j = 0; j < EG_W; j++) begin
      computed[j] = (set_before_i && !earlier[j] && !hits[j]) || (set_at_i && first_hot[j])
          || (set_before_i && set_at_i && !earlier[j]);
    end
    result_o = (computed & active_i) | (old_i & ~active_i);
  end

  // Count the hits in a tree
  logic [EG_W-1:0][CountW-1:0] partial;

  always_comb begin
    for (int j = 0; j < EG_W; j++) begin
      partial[j] = CountW'(hits[j]);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int j = 0; j < (EG_W >> (level + 1)); j++) begin
        partial[j] = partial[2*j] + partial[2*j+1];
      end
    end
    count_o = partial[0];
  end

  // Encode the first hit
  always_comb begin
    first_index_o = '0;
    for (int j = 0; j < EG_W; j++) begin
      if (first_hot[j]) begin
        first_index_o = first_index_o | IndexW'(j);
      end
    end
  end

  assign first_valid_o = !found_i && (|hits);
  assign found_o = found_i || (|hits);

endmodule
