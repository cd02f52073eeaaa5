// Addend alignment shifter

module spw_fma_align #(
    parameter int unsigned Precision = 24,
    parameter int unsigned FrameW = 80,
    parameter int unsigned ShiftW = 7
) (
    input logic [Precision-1:0] significand_i,
    input logic [ShiftW-1:0] shift_i,
    output logic [FrameW-1:0] aligned_o,
    output logic sticky_o
);

  // Place the addend with its top bit two below the frame top
  localparam int unsigned BasePosition = FrameW - 2 - Precision;

  logic [FrameW-1:0] placed;

  assign placed = {2'b00, significand_i, BasePosition'(0)};
  assign aligned_o = placed >> shift_i;

  // Collect the bits shifted out below the frame
  always_comb begin
    logic [ShiftW:0] below;
    below = {1'b0, shift_i} - (ShiftW + 1)'(BasePosition);
    sticky_o = 1'b0;
    for (int unsigned index = 0; index < Precision; index++) begin
      if (!below[ShiftW] && (ShiftW + 1)'(index) < below) begin
        sticky_o = sticky_o | significand_i[index];
      end
    end
  end

endmodule
