// FMA port of the lane with its ready input tied

module m53_fma_port
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
  import spw_lane_pkg::*;
#(
    parameter bit Ready = 1'b1,
    localparam int unsigned NumUnits = NUM_FPU_UNITS
) (
    input logic clk_i,
    input logic rst_ni,
    output logic [FMA_LATENCY:0] latency_ready_o,
    input logic pop_i,
    input fu_entry_t head_i,
    input lane_word_t [NUM_OPERANDS-1:0] head_data_i,
    input mask_share_t v0_i,
    output logic [NumUnits-1:0] unit_valid_o,
    output fu_ctrl_t unit_ctrl_o,
    output lane_word_t unit_a_o,
    output lane_word_t unit_a_hi_o,
    output lane_word_t unit_b_o,
    output lane_word_t unit_c_o,
    input logic [NumUnits-1:0] unit_valid_i,
    input lane_word_t [NumUnits-1:0] unit_result_i,
    input fflags_t [NumUnits-1:0][MAX_SLOTS-1:0] unit_flags_i,
    input slot_mask_t [NumUnits-1:0] unit_bits_i,
    input slot_mask_t [NumUnits-1:0] unit_sat_i,
    output logic wb_valid_o,
    output wb_entry_t wb_o,
    input logic wb_done_i
);

  // Match the FMA port of spw_lane, whose ready input is the constant that the row changes
  spw_lane_fu_port #(
      .Port(PORT_FMA),
      .RbDepth(FMA_LATENCY + 3),
      .MaskResults(1'b0),
      .LaneMerge(1'b0)
  ) u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .latency_ready_o(latency_ready_o),
      .pop_i          (pop_i),
      .head_i         (head_i),
      .head_data_i    (head_data_i),
      .v0_i           (v0_i),
      .unit_valid_o   (unit_valid_o),
      .unit_ctrl_o    (unit_ctrl_o),
      .unit_a_o       (unit_a_o),
      .unit_a_hi_o    (unit_a_hi_o),
      .unit_b_o       (unit_b_o),
      .unit_c_o       (unit_c_o),
      .unit_ready_i   (Ready),
      .unit_valid_i   (unit_valid_i),
      .unit_result_i  (unit_result_i),
      .unit_flags_i   (unit_flags_i),
      .unit_bits_i    (unit_bits_i),
      .unit_sat_i     (unit_sat_i),
      .wb_valid_o     (wb_valid_o),
      .wb_o           (wb_o),
      .wb_done_i      (wb_done_i)
  );

endmodule
