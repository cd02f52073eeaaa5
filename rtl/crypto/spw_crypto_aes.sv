// AES round and key schedule core

module spw_crypto_aes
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
    // The AES instructions read no vs1 group
    input req_t req_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic valid_o,
    output eg_t  result_o
);

  localparam int unsigned GroupW = 128;
  localparam int unsigned NumGroups = 2;
  localparam int unsigned GroupBytes = GroupW / 8;
  localparam int unsigned Stages = CRYPTO_AES_LATENCY;

  typedef logic [GroupW-1:0] group_t;

  typedef enum logic [2:0] {
    KIND_ENC_FINAL = 3'd0,
    KIND_ENC_MIDDLE = 3'd1,
    KIND_DEC_FINAL = 3'd2,
    KIND_DEC_MIDDLE = 3'd3,
    KIND_ZERO = 3'd4,
    KIND_KEY_128 = 3'd5,
    KIND_KEY_256 = 3'd6
  } kind_e;

  // Multiply by x in GF(2^8)
  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic logic [7:0] gf_multiply(input logic [7:0] value, input logic [3:0] factor);
    logic [7:0] x2;
    logic [7:0] x4;
    logic [7:0] x8;
    x2 = xtime(value);
    x4 = xtime(x2);
    x8 = xtime(x4);
    return (factor[0] ? value : 8'h00) ^ (factor[1] ? x2 : 8'h00) ^ (factor[2] ? x4 : 8'h00) ^
        (factor[3] ? x8 : 8'h00);
  endfunction

  function automatic logic [7:0] state_byte(input group_t state, input int unsigned column,
                                            input int unsigned row);
    return state[32*column+8*row+:8];
  endfunction

  function automatic group_t shift_rows_forward(input group_t state);
    group_t result;
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        result[32*column+8*row+:8] = state_byte(state, (column + row) % 4, row);
      end
    end
    return result;
  endfunction

  function automatic group_t shift_rows_inverse(input group_t state);
    group_t result;
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        result[32*column+8*row+:8] = state_byte(state, (column + 4 - row) % 4, row);
      end
    end
    return result;
  endfunction

  function automatic group_t mix_columns_forward(input group_t state);
    group_t result;
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        result[32*column+8*row+:8] = xtime(state_byte(state, column, row)) ^
            gf_multiply(state_byte(state, column, (row + 1) % 4), 4'h3) ^
            state_byte(state, column, (row + 2) % 4) ^ state_byte(state, column, (row + 3) % 4);
      end
    end
    return result;
  endfunction

  function automatic group_t mix_columns_inverse(input group_t state);
    group_t result;
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        result[32*column+8*row+:8] = gf_multiply(state_byte(state, column, row), 4'he) ^
            gf_multiply(state_byte(state, column, (row + 1) % 4), 4'hb) ^
            gf_multiply(state_byte(state, column, (row + 2) % 4), 4'hd) ^
            gf_multiply(state_byte(state, column, (row + 3) % 4), 4'h9);
      end
    end
    return result;
  endfunction

  // Round constant of round index r, zero past the tenth
  function automatic logic [7:0] round_constant(input logic [3:0] index);
    unique case (index)
      4'd0: return 8'h01;
      4'd1: return 8'h02;
      4'd2: return 8'h04;
      4'd3: return 8'h08;
      4'd4: return 8'h10;
      4'd5: return 8'h20;
      4'd6: return 8'h40;
      4'd7: return 8'h80;
      4'd8: return 8'h1b;
      4'd9: return 8'h36;
      default: return 8'h00;
    endcase
  endfunction

  // Decode the operation
  kind_e kind;
  logic  scalar_key;

  always_comb begin
    scalar_key = 1'b0;
    unique case (req_i.op)
      XLN_AESEF_VV: kind = KIND_ENC_FINAL;
      XLN_AESEF_VS: begin
        kind = KIND_ENC_FINAL;
        scalar_key = 1'b1;
      end
      XLN_AESEM_VV: kind = KIND_ENC_MIDDLE;
      XLN_AESEM_VS: begin
        kind = KIND_ENC_MIDDLE;
        scalar_key = 1'b1;
      end
      XLN_AESDF_VV: kind = KIND_DEC_FINAL;
      XLN_AESDF_VS: begin
        kind = KIND_DEC_FINAL;
        scalar_key = 1'b1;
      end
      XLN_AESDM_VV: kind = KIND_DEC_MIDDLE;
      XLN_AESDM_VS: begin
        kind = KIND_DEC_MIDDLE;
        scalar_key = 1'b1;
      end
      XLN_AESZ_VS: begin
        kind = KIND_ZERO;
        scalar_key = 1'b1;
      end
      XLN_AESKF1: kind = KIND_KEY_128;
      default: kind = KIND_KEY_256;
    endcase
  end

  // Map the round number into range and pick the round constant. Both key
  // schedule forms ignore uimm[4] and invert uimm[3] out of range.
  logic [3:0] round;
  logic [3:0] round_index;
  logic [7:0] rcon;
  logic odd_round;

  always_comb begin
    round = req_i.uimm[3:0];
    if (kind == KIND_KEY_128) begin
      if (round > 4'd10 || round == 4'd0) begin
        round[3] = !round[3];
      end
      round_index = round - 4'd1;
    end else begin
      if (round < 4'd2 || round > 4'd14) begin
        round[3] = !round[3];
      end
      round_index = {1'b0, round[3:1]} - 4'd1;
    end
    odd_round = (kind == KIND_KEY_256) && round[0];
    rcon = odd_round ? 8'h00 : round_constant(round_index);
  end

  // Register the operands
  logic [Stages-1:0] valid_q;
  kind_e [Stages-2:0] kind_q;
  logic odd_round_q;
  logic [Stages-2:0][7:0] rcon_q;
  group_t [Stages-2:0][NumGroups-1:0] state_q;
  group_t [Stages-2:0][NumGroups-1:0] key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    kind_q[0] <= kind;
    odd_round_q <= odd_round;
    rcon_q[0] <= rcon;
    state_q[0] <= req_i.vd;
    key_q[0][0] <= req_i.vs2[GroupW-1:0];
    key_q[0][1] <= scalar_key ? req_i.vs2[GroupW-1:0] : req_i.vs2[2*GroupW-1:GroupW];
    kind_q[1] <= kind_q[0];
    rcon_q[1] <= rcon_q[0];
    state_q[1] <= state_q[0];
    key_q[1] <= key_q[0];
  end

  // Substitute the bytes of both groups
  logic inverse;
  logic key_schedule;
  group_t [NumGroups-1:0] sbox_in;
  group_t [NumGroups-1:0] sbox_out;
  group_t [NumGroups-1:0] substituted_q;

  assign inverse = kind_q[0] inside {KIND_DEC_FINAL, KIND_DEC_MIDDLE};
  assign key_schedule = kind_q[0] inside {KIND_KEY_128, KIND_KEY_256};

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      logic [31:0] last_word;
      last_word = key_q[0][group][127:96];
      sbox_in[group] = state_q[0][group];
      if (key_schedule) begin
        sbox_in[group][31:0] = odd_round_q ? last_word : {last_word[7:0], last_word[31:8]};
      end
    end
  end

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    for (genvar index = 0; index < GroupBytes; index++) begin : g_byte
      spw_crypto_aes_sbox u_sbox (
          .inverse_i(inverse),
          .byte_i(sbox_in[group][8*index+:8]),
          .byte_o(sbox_out[group][8*index+:8])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    substituted_q <= sbox_out;
  end

  // Finish the round or the next round key
  group_t [NumGroups-1:0] result;
  group_t [NumGroups-1:0] result_q;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_t forward;
      group_t backward;
      group_t base;
      logic [3:0][31:0] words;
      forward = shift_rows_forward(substituted_q[group]);
      backward = shift_rows_inverse(substituted_q[group]);
      base = (kind_q[1] == KIND_KEY_128) ? key_q[1][group] : state_q[1][group];
      words[0] = substituted_q[group][31:0] ^ {24'd0, rcon_q[1]} ^ base[31:0];
      words[1] = words[0] ^ base[63:32];
      words[2] = words[1] ^ base[95:64];
      words[3] = words[2] ^ base[127:96];
      unique case (kind_q[1])
        KIND_ENC_FINAL: result[group] = forward ^ key_q[1][group];
        KIND_ENC_MIDDLE: result[group] = mix_columns_forward(forward) ^ key_q[1][group];
        KIND_DEC_FINAL: result[group] = backward ^ key_q[1][group];
        KIND_DEC_MIDDLE: result[group] = mix_columns_inverse(backward ^ key_q[1][group]);
        KIND_ZERO: result[group] = state_q[1][group] ^ key_q[1][group];
        default: result[group] = words;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result;
  end

  assign valid_o  = valid_q[Stages-1];
  assign result_o = result_q;

`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));
  aes_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      req_i.op inside {[XLN_AESEF_VV : XLN_AESKF2]});
  element_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> req_i.sew == EW32);
`endif

endmodule
