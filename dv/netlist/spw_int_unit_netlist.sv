// Integer unit netlist wrapper

// The flow synthesizes spw_int_unit with its default LaneId of 0 and drops the parameter, so
// this wrapper restores it for the unit testbench and refuses any other lane.
module spw_int_unit
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_int_pkg::*;
#(
    parameter int unsigned LaneId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    output logic ready_o,
    input int_op_e op_i,
    input ew_e sew_i,
    input logic wide_dst_i,
    input logic wide_vs2_i,
    input logic narrow_i,
    input logic [1:0] ext_ratio_i,
    input logic [2:0] src_part_i,
    input eg_idx_t eg_i,
    input logic masked_i,
    input logic [7:0] v0_i,
    input lane_word_t a_i,
    input lane_word_t a_hi_i,
    input lane_word_t b_i,
    input lane_word_t c_i,
    input logic [1:0] vxrm_i,

    output logic valid_o,
    output lane_word_t result_o,
    output logic [7:0] mask_o,
    output logic [7:0] sat_o
);

  // Check the lane of the netlist
  if (LaneId != 0) begin : g_lane_check
    $error("spw_int_unit netlist: synthesized for LaneId 0 only");
  end

  spw_int_unit_gates u_gates (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .ready_o    (ready_o),
      .op_i       (op_i),
      .sew_i      (sew_i),
      .wide_dst_i (wide_dst_i),
      .wide_vs2_i (wide_vs2_i),
      .narrow_i   (narrow_i),
      .ext_ratio_i(ext_ratio_i),
      .src_part_i (src_part_i),
      .eg_i       (eg_i),
      .masked_i   (masked_i),
      .v0_i       (v0_i),
      .a_i        (a_i),
      .a_hi_i     (a_hi_i),
      .b_i        (b_i),
      .c_i        (c_i),
      .vxrm_i     (vxrm_i),
      .valid_o    (valid_o),
      .result_o   (result_o),
      .mask_o     (mask_o),
      .sat_o      (sat_o)
  );

endmodule
