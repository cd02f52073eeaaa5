// SHA-2 message schedule and compression core

module spw_crypto_sha2
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_crypto_pkg::*;
#(
    parameter type req_t = crypto_req_t,
    parameter type eg_t  = crypto_eg_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The SHA-2 instructions take no immediate
    input req_t req_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic valid_o,
    output eg_t  result_o
);

  localparam int unsigned Stages = CRYPTO_SHA2_LATENCY;
  localparam int unsigned NarrowW = 32;
  localparam int unsigned WideW = 64;

  // Decode the operation
  sha2_kind_e kind;

  always_comb begin
    unique case (req_i.op)
      XLN_SHA2CH: kind = SHA2_HIGH;
      XLN_SHA2CL: kind = SHA2_LOW;
      default: kind = SHA2_MESSAGE;
    endcase
  end

  // Track valid and width
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] wide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    wide_q <= {wide_q[Stages-2:0], req_i.sew == EW64};
  end

  // Run SHA-256 and SHA-512 in paths of their own
  logic [3:0][NarrowW-1:0] narrow_result;
  logic [3:0][  WideW-1:0] wide_result;

  spw_crypto_sha2_path #(
      .WordW(NarrowW)
  ) u_narrow (
      .clk_i   (clk_i),
      .kind_i  (kind),
      .vd_i    (req_i.vd[4*NarrowW-1:0]),
      .vs2_i   (req_i.vs2[4*NarrowW-1:0]),
      .vs1_i   (req_i.vs1[4*NarrowW-1:0]),
      .result_o(narrow_result)
  );

  spw_crypto_sha2_path #(
      .WordW(WideW)
  ) u_wide (
      .clk_i   (clk_i),
      .kind_i  (kind),
      .vd_i    (req_i.vd),
      .vs2_i   (req_i.vs2),
      .vs1_i   (req_i.vs1),
      .result_o(wide_result)
  );

  assign valid_o  = valid_q[Stages-1];
  assign result_o = wide_q[Stages-1] ? wide_result : eg_t'(narrow_result);

`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));
  sha2_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      req_i.op inside {XLN_SHA2MS, XLN_SHA2CH, XLN_SHA2CL});
  element_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      req_i.sew inside {EW32, EW64});
`endif

endmodule
