// SM4 round and key expansion core

module spw_crypto_sm4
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
    // The SM4 instructions read no vs1 group
    input req_t req_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic valid_o,
    output eg_t  result_o
);

  localparam int unsigned GroupW = 128;
  localparam int unsigned NumGroups = 2;
  localparam int unsigned Rounds = 4;
  localparam int unsigned Stages = CRYPTO_SM4_LATENCY;

  typedef logic [31:0] word_t;
  typedef word_t [3:0] group_t;

  // Key expansion constants of each round group
  function automatic group_t key_constants(input logic [2:0] round_group);
    unique case (round_group)
      3'd0: return {32'h545B6269, 32'h383F464D, 32'h1C232A31, 32'h00070E15};
      3'd1: return {32'hC4CBD2D9, 32'hA8AFB6BD, 32'h8C939AA1, 32'h70777E85};
      3'd2: return {32'h343B4249, 32'h181F262D, 32'hFC030A11, 32'hE0E7EEF5};
      3'd3: return {32'hA4ABB2B9, 32'h888F969D, 32'h6C737A81, 32'h50575E65};
      3'd4: return {32'h141B2229, 32'hF8FF060D, 32'hDCE3EAF1, 32'hC0C7CED5};
      3'd5: return {32'h848B9299, 32'h686F767D, 32'h4C535A61, 32'h30373E45};
      3'd6: return {32'hF4FB0209, 32'hD8DFE6ED, 32'hBCC3CAD1, 32'hA0A7AEB5};
      default: return {32'h646B7279, 32'h484F565D, 32'h2C333A41, 32'h10171E25};
    endcase
  endfunction

  function automatic word_t linear_round(input word_t value);
    return value ^ rol32(value, 2) ^ rol32(value, 10) ^ rol32(value, 18) ^ rol32(value, 24);
  endfunction

  function automatic word_t linear_key(input word_t value);
    return value ^ rol32(value, 13) ^ rol32(value, 23);
  endfunction

  // Select the state and the round keys. Key expansion runs the same rounds
  // on the current key with the constants as round keys.
  logic expand_key;
  group_t [NumGroups-1:0] state_in;
  group_t [NumGroups-1:0] keys_in;

  assign expand_key = (req_i.op == XLN_SM4K);

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      state_in[group] = expand_key ? req_i.vs2[group*GroupW+:GroupW] :
          req_i.vd[group*GroupW+:GroupW];
      if (expand_key) begin
        keys_in[group] = key_constants(req_i.uimm[2:0]);
      end else if (req_i.op == XLN_SM4R_VS) begin
        keys_in[group] = req_i.vs2[GroupW-1:0];
      end else begin
        keys_in[group] = req_i.vs2[group*GroupW+:GroupW];
      end
    end
  end

  // Register the operands
  logic [Stages-1:0] valid_q;
  logic [Rounds-1:0] expand_key_q;
  group_t [Stages-1:0][NumGroups-1:0] state_q;
  group_t [Stages-2:0][NumGroups-1:0] keys_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    expand_key_q[0] <= expand_key;
    state_q[0] <= state_in;
    keys_q[0] <= keys_in;
  end

  // Run one round per stage, sliding the four-word window
  for (genvar stage = 0; stage < Rounds; stage++) begin : g_round
    for (genvar group = 0; group < NumGroups; group++) begin : g_group
      word_t mixed;
      word_t substituted;
      word_t next_word;

      assign mixed = state_q[stage][group][1] ^ state_q[stage][group][2]
          ^ state_q[stage][group][3] ^ keys_q[stage][group][stage];

      for (genvar index = 0; index < 4; index++) begin : g_byte
        spw_crypto_sm4_sbox u_sbox (
            .byte_i(mixed[8*index+:8]),
            .byte_o(substituted[8*index+:8])
        );
      end

      assign next_word = state_q[stage][group][0] ^ (expand_key_q[stage] ? linear_key(
          substituted
      ) : linear_round(
          substituted
      ));

      always_ff @(posedge clk_i) begin
        state_q[stage+1][group] <= {next_word, state_q[stage][group][3:1]};
      end
    end

    if (stage < Rounds - 1) begin : g_control
      always_ff @(posedge clk_i) begin
        expand_key_q[stage+1] <= expand_key_q[stage];
        keys_q[stage+1] <= keys_q[stage];
      end
    end
  end

  assign valid_o  = valid_q[Stages-1];
  assign result_o = state_q[Stages-1];

`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));
  sm4_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      req_i.op inside {XLN_SM4K, XLN_SM4R_VV, XLN_SM4R_VS});
  element_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> req_i.sew == EW32);
`endif

endmodule
