// Element-group crypto reference model

package spw_ref_crypto_pkg;

  import spw_if_pkg::*;

  typedef logic [255:0] crypto_eg_t;
  typedef byte unsigned crypto_vrf_t[32][64];

  localparam int unsigned CRYPTO_VLEN = 512;
  localparam logic [6:0] OPCODE_OP_VE = 7'b1110111;
  localparam logic [2:0] FUNCT3_OPMVV = 3'b010;

  // S-boxes and SM4 round constants
  localparam logic [7:0] AES_SBOX_FWD[256] = '{
    8'h63, 8'h7c, 8'h77, 8'h7b, 8'hf2, 8'h6b, 8'h6f, 8'hc5, 8'h30, 8'h01, 8'h67, 8'h2b, 8'hfe, 8'hd7, 8'hab, 8'h76,
    8'hca, 8'h82, 8'hc9, 8'h7d, 8'hfa, 8'h59, 8'h47, 8'hf0, 8'had, 8'hd4, 8'ha2, 8'haf, 8'h9c, 8'ha4, 8'h72, 8'hc0,
    8'hb7, 8'hfd, 8'h93, 8'h26, 8'h36, 8'h3f, 8'hf7, 8'hcc, 8'h34, 8'ha5, 8'he5, 8'hf1, 8'h71, 8'hd8, 8'h31, 8'h15,
    8'h04, 8'hc7, 8'h23, 8'hc3, 8'h18, 8'h96, 8'h05, 8'h9a, 8'h07, 8'h12, 8'h80, 8'he2, 8'heb, 8'h27, 8'hb2, 8'h75,
    8'h09, 8'h83, 8'h2c, 8'h1a, 8'h1b, 8'h6e, 8'h5a, 8'ha0, 8'h52, 8'h3b, 8'hd6, 8'hb3, 8'h29, 8'he3, 8'h2f, 8'h84,
    8'h53, 8'hd1, 8'h00, 8'hed, 8'h20, 8'hfc, 8'hb1, 8'h5b, 8'h6a, 8'hcb, 8'hbe, 8'h39, 8'h4a, 8'h4c, 8'h58, 8'hcf,
    8'hd0, 8'hef, 8'haa, 8'hfb, 8'h43, 8'h4d, 8'h33, 8'h85, 8'h45, 8'hf9, 8'h02, 8'h7f, 8'h50, 8'h3c, 8'h9f, 8'ha8,
    8'h51, 8'ha3, 8'h40, 8'h8f, 8'h92, 8'h9d, 8'h38, 8'hf5, 8'hbc, 8'hb6, 8'hda, 8'h21, 8'h10, 8'hff, 8'hf3, 8'hd2,
    8'hcd, 8'h0c, 8'h13, 8'hec, 8'h5f, 8'h97, 8'h44, 8'h17, 8'hc4, 8'ha7, 8'h7e, 8'h3d, 8'h64, 8'h5d, 8'h19, 8'h73,
    8'h60, 8'h81, 8'h4f, 8'hdc, 8'h22, 8'h2a, 8'h90, 8'h88, 8'h46, 8'hee, 8'hb8, 8'h14, 8'hde, 8'h5e, 8'h0b, 8'hdb,
    8'he0, 8'h32, 8'h3a, 8'h0a, 8'h49, 8'h06, 8'h24, 8'h5c, 8'hc2, 8'hd3, 8'hac, 8'h62, 8'h91, 8'h95, 8'he4, 8'h79,
    8'he7, 8'hc8, 8'h37, 8'h6d, 8'h8d, 8'hd5, 8'h4e, 8'ha9, 8'h6c, 8'h56, 8'hf4, 8'hea, 8'h65, 8'h7a, 8'hae, 8'h08,
    8'hba, 8'h78, 8'h25, 8'h2e, 8'h1c, 8'ha6, 8'hb4, 8'hc6, 8'he8, 8'hdd, 8'h74, 8'h1f, 8'h4b, 8'hbd, 8'h8b, 8'h8a,
    8'h70, 8'h3e, 8'hb5, 8'h66, 8'h48, 8'h03, 8'hf6, 8'h0e, 8'h61, 8'h35, 8'h57, 8'hb9, 8'h86, 8'hc1, 8'h1d, 8'h9e,
    8'he1, 8'hf8, 8'h98, 8'h11, 8'h69, 8'hd9, 8'h8e, 8'h94, 8'h9b, 8'h1e, 8'h87, 8'he9, 8'hce, 8'h55, 8'h28, 8'hdf,
    8'h8c, 8'ha1, 8'h89, 8'h0d, 8'hbf, 8'he6, 8'h42, 8'h68, 8'h41, 8'h99, 8'h2d, 8'h0f, 8'hb0, 8'h54, 8'hbb, 8'h16
  };

  localparam logic [7:0] AES_SBOX_INV[256] = '{
    8'h52, 8'h09, 8'h6a, 8'hd5, 8'h30, 8'h36, 8'ha5, 8'h38, 8'hbf, 8'h40, 8'ha3, 8'h9e, 8'h81, 8'hf3, 8'hd7, 8'hfb,
    8'h7c, 8'he3, 8'h39, 8'h82, 8'h9b, 8'h2f, 8'hff, 8'h87, 8'h34, 8'h8e, 8'h43, 8'h44, 8'hc4, 8'hde, 8'he9, 8'hcb,
    8'h54, 8'h7b, 8'h94, 8'h32, 8'ha6, 8'hc2, 8'h23, 8'h3d, 8'hee, 8'h4c, 8'h95, 8'h0b, 8'h42, 8'hfa, 8'hc3, 8'h4e,
    8'h08, 8'h2e, 8'ha1, 8'h66, 8'h28, 8'hd9, 8'h24, 8'hb2, 8'h76, 8'h5b, 8'ha2, 8'h49, 8'h6d, 8'h8b, 8'hd1, 8'h25,
    8'h72, 8'hf8, 8'hf6, 8'h64, 8'h86, 8'h68, 8'h98, 8'h16, 8'hd4, 8'ha4, 8'h5c, 8'hcc, 8'h5d, 8'h65, 8'hb6, 8'h92,
    8'h6c, 8'h70, 8'h48, 8'h50, 8'hfd, 8'hed, 8'hb9, 8'hda, 8'h5e, 8'h15, 8'h46, 8'h57, 8'ha7, 8'h8d, 8'h9d, 8'h84,
    8'h90, 8'hd8, 8'hab, 8'h00, 8'h8c, 8'hbc, 8'hd3, 8'h0a, 8'hf7, 8'he4, 8'h58, 8'h05, 8'hb8, 8'hb3, 8'h45, 8'h06,
    8'hd0, 8'h2c, 8'h1e, 8'h8f, 8'hca, 8'h3f, 8'h0f, 8'h02, 8'hc1, 8'haf, 8'hbd, 8'h03, 8'h01, 8'h13, 8'h8a, 8'h6b,
    8'h3a, 8'h91, 8'h11, 8'h41, 8'h4f, 8'h67, 8'hdc, 8'hea, 8'h97, 8'hf2, 8'hcf, 8'hce, 8'hf0, 8'hb4, 8'he6, 8'h73,
    8'h96, 8'hac, 8'h74, 8'h22, 8'he7, 8'had, 8'h35, 8'h85, 8'he2, 8'hf9, 8'h37, 8'he8, 8'h1c, 8'h75, 8'hdf, 8'h6e,
    8'h47, 8'hf1, 8'h1a, 8'h71, 8'h1d, 8'h29, 8'hc5, 8'h89, 8'h6f, 8'hb7, 8'h62, 8'h0e, 8'haa, 8'h18, 8'hbe, 8'h1b,
    8'hfc, 8'h56, 8'h3e, 8'h4b, 8'hc6, 8'hd2, 8'h79, 8'h20, 8'h9a, 8'hdb, 8'hc0, 8'hfe, 8'h78, 8'hcd, 8'h5a, 8'hf4,
    8'h1f, 8'hdd, 8'ha8, 8'h33, 8'h88, 8'h07, 8'hc7, 8'h31, 8'hb1, 8'h12, 8'h10, 8'h59, 8'h27, 8'h80, 8'hec, 8'h5f,
    8'h60, 8'h51, 8'h7f, 8'ha9, 8'h19, 8'hb5, 8'h4a, 8'h0d, 8'h2d, 8'he5, 8'h7a, 8'h9f, 8'h93, 8'hc9, 8'h9c, 8'hef,
    8'ha0, 8'he0, 8'h3b, 8'h4d, 8'hae, 8'h2a, 8'hf5, 8'hb0, 8'hc8, 8'heb, 8'hbb, 8'h3c, 8'h83, 8'h53, 8'h99, 8'h61,
    8'h17, 8'h2b, 8'h04, 8'h7e, 8'hba, 8'h77, 8'hd6, 8'h26, 8'he1, 8'h69, 8'h14, 8'h63, 8'h55, 8'h21, 8'h0c, 8'h7d
  };

  localparam logic [7:0] SM4_SBOX[256] = '{
    8'hd6, 8'h90, 8'he9, 8'hfe, 8'hcc, 8'he1, 8'h3d, 8'hb7, 8'h16, 8'hb6, 8'h14, 8'hc2, 8'h28, 8'hfb, 8'h2c, 8'h05,
    8'h2b, 8'h67, 8'h9a, 8'h76, 8'h2a, 8'hbe, 8'h04, 8'hc3, 8'haa, 8'h44, 8'h13, 8'h26, 8'h49, 8'h86, 8'h06, 8'h99,
    8'h9c, 8'h42, 8'h50, 8'hf4, 8'h91, 8'hef, 8'h98, 8'h7a, 8'h33, 8'h54, 8'h0b, 8'h43, 8'hed, 8'hcf, 8'hac, 8'h62,
    8'he4, 8'hb3, 8'h1c, 8'ha9, 8'hc9, 8'h08, 8'he8, 8'h95, 8'h80, 8'hdf, 8'h94, 8'hfa, 8'h75, 8'h8f, 8'h3f, 8'ha6,
    8'h47, 8'h07, 8'ha7, 8'hfc, 8'hf3, 8'h73, 8'h17, 8'hba, 8'h83, 8'h59, 8'h3c, 8'h19, 8'he6, 8'h85, 8'h4f, 8'ha8,
    8'h68, 8'h6b, 8'h81, 8'hb2, 8'h71, 8'h64, 8'hda, 8'h8b, 8'hf8, 8'heb, 8'h0f, 8'h4b, 8'h70, 8'h56, 8'h9d, 8'h35,
    8'h1e, 8'h24, 8'h0e, 8'h5e, 8'h63, 8'h58, 8'hd1, 8'ha2, 8'h25, 8'h22, 8'h7c, 8'h3b, 8'h01, 8'h21, 8'h78, 8'h87,
    8'hd4, 8'h00, 8'h46, 8'h57, 8'h9f, 8'hd3, 8'h27, 8'h52, 8'h4c, 8'h36, 8'h02, 8'he7, 8'ha0, 8'hc4, 8'hc8, 8'h9e,
    8'hea, 8'hbf, 8'h8a, 8'hd2, 8'h40, 8'hc7, 8'h38, 8'hb5, 8'ha3, 8'hf7, 8'hf2, 8'hce, 8'hf9, 8'h61, 8'h15, 8'ha1,
    8'he0, 8'hae, 8'h5d, 8'ha4, 8'h9b, 8'h34, 8'h1a, 8'h55, 8'had, 8'h93, 8'h32, 8'h30, 8'hf5, 8'h8c, 8'hb1, 8'he3,
    8'h1d, 8'hf6, 8'he2, 8'h2e, 8'h82, 8'h66, 8'hca, 8'h60, 8'hc0, 8'h29, 8'h23, 8'hab, 8'h0d, 8'h53, 8'h4e, 8'h6f,
    8'hd5, 8'hdb, 8'h37, 8'h45, 8'hde, 8'hfd, 8'h8e, 8'h2f, 8'h03, 8'hff, 8'h6a, 8'h72, 8'h6d, 8'h6c, 8'h5b, 8'h51,
    8'h8d, 8'h1b, 8'haf, 8'h92, 8'hbb, 8'hdd, 8'hbc, 8'h7f, 8'h11, 8'hd9, 8'h5c, 8'h41, 8'h1f, 8'h10, 8'h5a, 8'hd8,
    8'h0a, 8'hc1, 8'h31, 8'h88, 8'ha5, 8'hcd, 8'h7b, 8'hbd, 8'h2d, 8'h74, 8'hd0, 8'h12, 8'hb8, 8'he5, 8'hb4, 8'hb0,
    8'h89, 8'h69, 8'h97, 8'h4a, 8'h0c, 8'h96, 8'h77, 8'h7e, 8'h65, 8'hb9, 8'hf1, 8'h09, 8'hc5, 8'h6e, 8'hc6, 8'h84,
    8'h18, 8'hf0, 8'h7d, 8'hec, 8'h3a, 8'hdc, 8'h4d, 8'h20, 8'h79, 8'hee, 8'h5f, 8'h3e, 8'hd7, 8'hcb, 8'h39, 8'h48
  };

  localparam logic [31:0] SM4_CK[32] = '{
    32'h00070e15, 32'h1c232a31, 32'h383f464d, 32'h545b6269,
    32'h70777e85, 32'h8c939aa1, 32'ha8afb6bd, 32'hc4cbd2d9,
    32'he0e7eef5, 32'hfc030a11, 32'h181f262d, 32'h343b4249,
    32'h50575e65, 32'h6c737a81, 32'h888f969d, 32'ha4abb2b9,
    32'hc0c7ced5, 32'hdce3eaf1, 32'hf8ff060d, 32'h141b2229,
    32'h30373e45, 32'h4c535a61, 32'h686f767d, 32'h848b9299,
    32'ha0a7aeb5, 32'hbcc3cad1, 32'hd8dfe6ed, 32'hf4fb0209,
    32'h10171e25, 32'h2c333a41, 32'h484f565d, 32'h646b7279
  };

  // AES byte and word steps
  function automatic logic [7:0] xtime(input logic [7:0] x);
    return {x[6:0], 1'b0} ^ (x[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic logic [7:0] gf_mul4(input logic [7:0] x, input logic [3:0] y);
    logic [7:0] result;
    logic [7:0] power;
    result = '0;
    power  = x;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      if (y[bit_index]) result ^= power;
      power = xtime(power);
    end
    return result;
  endfunction

  function automatic logic [31:0] aes_subword_fwd(input logic [31:0] x);
    return {AES_SBOX_FWD[x[31:24]], AES_SBOX_FWD[x[23:16]], AES_SBOX_FWD[x[15:8]],
            AES_SBOX_FWD[x[7:0]]};
  endfunction

  function automatic logic [31:0] aes_subword_inv(input logic [31:0] x);
    return {AES_SBOX_INV[x[31:24]], AES_SBOX_INV[x[23:16]], AES_SBOX_INV[x[15:8]],
            AES_SBOX_INV[x[7:0]]};
  endfunction

  function automatic logic [31:0] aes_rotword(input logic [31:0] x);
    return {x[7:0], x[31:8]};
  endfunction

  function automatic logic [31:0] aes_decode_rcon(input logic [3:0] r);
    case (r)
      4'h0: return 32'h01;
      4'h1: return 32'h02;
      4'h2: return 32'h04;
      4'h3: return 32'h08;
      4'h4: return 32'h10;
      4'h5: return 32'h20;
      4'h6: return 32'h40;
      4'h7: return 32'h80;
      4'h8: return 32'h1b;
      4'h9: return 32'h36;
      default: return 32'h00;
    endcase
  endfunction

  function automatic logic [31:0] aes_mixcolumn_fwd(input logic [31:0] x);
    logic [7:0] s0, s1, s2, s3;
    {s3, s2, s1, s0} = x;
    return {gf_mul4(s0, 3) ^ s1 ^ s2 ^ gf_mul4(s3, 2),
            s0 ^ s1 ^ gf_mul4(s2, 2) ^ gf_mul4(s3, 3),
            s0 ^ gf_mul4(s1, 2) ^ gf_mul4(s2, 3) ^ s3,
            gf_mul4(s0, 2) ^ gf_mul4(s1, 3) ^ s2 ^ s3};
  endfunction

  function automatic logic [31:0] aes_mixcolumn_inv(input logic [31:0] x);
    logic [7:0] s0, s1, s2, s3;
    {s3, s2, s1, s0} = x;
    return {gf_mul4(s0, 4'hb) ^ gf_mul4(s1, 4'hd) ^ gf_mul4(s2, 4'h9) ^ gf_mul4(s3, 4'he),
            gf_mul4(s0, 4'hd) ^ gf_mul4(s1, 4'h9) ^ gf_mul4(s2, 4'he) ^ gf_mul4(s3, 4'hb),
            gf_mul4(s0, 4'h9) ^ gf_mul4(s1, 4'he) ^ gf_mul4(s2, 4'hb) ^ gf_mul4(s3, 4'hd),
            gf_mul4(s0, 4'he) ^ gf_mul4(s1, 4'hb) ^ gf_mul4(s2, 4'hd) ^ gf_mul4(s3, 4'h9)};
  endfunction

  // AES state steps, byte 0 being row 0 of column 0
  function automatic logic [127:0] aes_shift_rows_fwd(input logic [127:0] x);
    logic [127:0] result;
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        result[32*column+8*row+:8] = x[32*((column+row)%4)+8*row+:8];
      end
    end
    return result;
  endfunction

  function automatic logic [127:0] aes_shift_rows_inv(input logic [127:0] x);
    logic [127:0] result;
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        result[32*((column+row)%4)+8*row+:8] = x[32*column+8*row+:8];
      end
    end
    return result;
  endfunction

  function automatic logic [127:0] aes_subbytes_fwd(input logic [127:0] x);
    logic [127:0] result;
    for (int column = 0; column < 4; column++) begin
      result[32*column+:32] = aes_subword_fwd(x[32*column+:32]);
    end
    return result;
  endfunction

  function automatic logic [127:0] aes_subbytes_inv(input logic [127:0] x);
    logic [127:0] result;
    for (int column = 0; column < 4; column++) begin
      result[32*column+:32] = aes_subword_inv(x[32*column+:32]);
    end
    return result;
  endfunction

  function automatic logic [127:0] aes_mixcolumns_fwd(input logic [127:0] x);
    logic [127:0] result;
    for (int column = 0; column < 4; column++) begin
      result[32*column+:32] = aes_mixcolumn_fwd(x[32*column+:32]);
    end
    return result;
  endfunction

  function automatic logic [127:0] aes_mixcolumns_inv(input logic [127:0] x);
    logic [127:0] result;
    for (int column = 0; column < 4; column++) begin
      result[32*column+:32] = aes_mixcolumn_inv(x[32*column+:32]);
    end
    return result;
  endfunction

  // AES key schedule rounds
  function automatic logic [127:0] aes_kf1(input logic [127:0] current, input logic [4:0] uimm);
    logic [3:0] round;
    logic [31:0] word[4];
    round = uimm[3:0];
    if (round > 4'd10 || round == 4'd0) round[3] = ~round[3];
    word[0] = aes_subword_fwd(aes_rotword(current[127:96])) ^ aes_decode_rcon(round - 4'd1) ^
        current[31:0];
    for (int index = 1; index < 4; index++) word[index] = word[index-1] ^ current[32*index+:32];
    return {word[3], word[2], word[1], word[0]};
  endfunction

  function automatic logic [127:0] aes_kf2(input logic [127:0] previous,
                                           input logic [127:0] current, input logic [4:0] uimm);
    logic [3:0] round;
    logic [31:0] word[4];
    round = uimm[3:0];
    if (round < 4'd2 || round > 4'd14) round[3] = ~round[3];
    if (round[0]) word[0] = aes_subword_fwd(current[127:96]) ^ previous[31:0];
    else
      word[0] = aes_subword_fwd(aes_rotword(current[127:96])) ^
          aes_decode_rcon((round >> 1) - 4'd1) ^ previous[31:0];
    for (int index = 1; index < 4; index++) word[index] = word[index-1] ^ previous[32*index+:32];
    return {word[3], word[2], word[1], word[0]};
  endfunction

  // GHASH multiply
  function automatic logic [127:0] brev8(input logic [127:0] x);
    logic [127:0] result;
    for (int index = 0; index < 128; index++) result[index] = x[(index & ~7) + 7 - (index & 7)];
    return result;
  endfunction

  function automatic logic [127:0] ghash_mul(input logic [127:0] multiplier,
                                             input logic [127:0] multiplicand);
    logic [127:0] s;
    logic [127:0] h;
    logic [127:0] z;
    logic reduce;
    s = brev8(multiplier);
    h = brev8(multiplicand);
    z = '0;
    for (int index = 0; index < 128; index++) begin
      if (s[index]) z ^= h;
      reduce = h[127];
      h = h << 1;
      if (reduce) h ^= 128'h87;
    end
    return brev8(z);
  endfunction

  // SHA-2 functions at SEW 32 or 64
  function automatic logic [63:0] rotr(input logic [63:0] x, input int n, input int unsigned sew);
    if (sew == 32) return 64'({x[31:0], x[31:0]} >> n) & 64'hffff_ffff;
    return (x >> n) | (x << (64 - n));
  endfunction

  function automatic logic [63:0] sew_mask(input int unsigned sew);
    return (sew == 32) ? 64'hffff_ffff : '1;
  endfunction

  function automatic logic [63:0] sha_sum0(input logic [63:0] x, input int unsigned sew);
    if (sew == 32) return rotr(x, 2, sew) ^ rotr(x, 13, sew) ^ rotr(x, 22, sew);
    return rotr(x, 28, sew) ^ rotr(x, 34, sew) ^ rotr(x, 39, sew);
  endfunction

  function automatic logic [63:0] sha_sum1(input logic [63:0] x, input int unsigned sew);
    if (sew == 32) return rotr(x, 6, sew) ^ rotr(x, 11, sew) ^ rotr(x, 25, sew);
    return rotr(x, 14, sew) ^ rotr(x, 18, sew) ^ rotr(x, 41, sew);
  endfunction

  function automatic logic [63:0] sha_sig0(input logic [63:0] x, input int unsigned sew);
    if (sew == 32) return rotr(x, 7, sew) ^ rotr(x, 18, sew) ^ (x >> 3);
    return rotr(x, 1, sew) ^ rotr(x, 8, sew) ^ (x >> 7);
  endfunction

  function automatic logic [63:0] sha_sig1(input logic [63:0] x, input int unsigned sew);
    if (sew == 32) return rotr(x, 17, sew) ^ rotr(x, 19, sew) ^ (x >> 10);
    return rotr(x, 19, sew) ^ rotr(x, 61, sew) ^ (x >> 6);
  endfunction

  function automatic logic [63:0] eg_word(input crypto_eg_t eg, input int index,
                                          input int unsigned sew);
    return (sew == 32) ? 64'(eg[32*index+:32]) : eg[64*index+:64];
  endfunction

  function automatic void set_eg_word(inout crypto_eg_t eg, input int index,
                                      input int unsigned sew, input logic [63:0] value);
    if (sew == 32) eg[32*index+:32] = value[31:0];
    else eg[64*index+:64] = value;
  endfunction

  function automatic crypto_eg_t sha2_ms(input int unsigned sew, input crypto_eg_t vd,
                                         input crypto_eg_t vs2, input crypto_eg_t vs1);
    logic [63:0] w[20];
    crypto_eg_t result;
    for (int index = 0; index < 4; index++) w[index] = eg_word(vd, index, sew);
    w[4]  = eg_word(vs2, 0, sew);
    w[9]  = eg_word(vs2, 1, sew);
    w[10] = eg_word(vs2, 2, sew);
    w[11] = eg_word(vs2, 3, sew);
    for (int index = 0; index < 4; index++) w[12+index] = eg_word(vs1, index, sew);

    w[16] = (sha_sig1(w[14], sew) + w[9] + sha_sig0(w[1], sew) + w[0]) & sew_mask(sew);
    w[17] = (sha_sig1(w[15], sew) + w[10] + sha_sig0(w[2], sew) + w[1]) & sew_mask(sew);
    w[18] = (sha_sig1(w[16], sew) + w[11] + sha_sig0(w[3], sew) + w[2]) & sew_mask(sew);
    w[19] = (sha_sig1(w[17], sew) + w[12] + sha_sig0(w[4], sew) + w[3]) & sew_mask(sew);

    result = '0;
    for (int index = 0; index < 4; index++) set_eg_word(result, index, sew, w[16+index]);
    return result;
  endfunction

  function automatic crypto_eg_t sha2_c(input int unsigned sew, input bit high,
                                        input crypto_eg_t vd, input crypto_eg_t vs2,
                                        input crypto_eg_t vs1);
    logic [63:0] a, b, c, d, e, f, g, h;
    logic [63:0] t1, t2;
    logic [63:0] w[2];
    logic [63:0] mask;
    crypto_eg_t result;
    mask = sew_mask(sew);
    a = eg_word(vs2, 3, sew);
    b = eg_word(vs2, 2, sew);
    e = eg_word(vs2, 1, sew);
    f = eg_word(vs2, 0, sew);
    c = eg_word(vd, 3, sew);
    d = eg_word(vd, 2, sew);
    g = eg_word(vd, 1, sew);
    h = eg_word(vd, 0, sew);
    w[0] = eg_word(vs1, high ? 2 : 0, sew);
    w[1] = eg_word(vs1, high ? 3 : 1, sew);

    // Run two rounds
    for (int round = 0; round < 2; round++) begin
      t1 = (h + sha_sum1(e, sew) + ((e & f) ^ (~e & g)) + w[round]) & mask;
      t2 = (sha_sum0(a, sew) + ((a & b) ^ (a & c) ^ (b & c))) & mask;
      h = g;
      g = f;
      f = e;
      e = (d + t1) & mask;
      d = c;
      c = b;
      b = a;
      a = (t1 + t2) & mask;
    end

    result = '0;
    set_eg_word(result, 3, sew, a);
    set_eg_word(result, 2, sew, b);
    set_eg_word(result, 1, sew, e);
    set_eg_word(result, 0, sew, f);
    return result;
  endfunction

  // SM3 functions
  function automatic logic [31:0] rol32(input logic [31:0] x, input int n);
    return 32'({x, x} >> (32 - (n % 32)));
  endfunction

  function automatic logic [31:0] rev8(input logic [31:0] x);
    return {x[7:0], x[15:8], x[23:16], x[31:24]};
  endfunction

  function automatic logic [31:0] sm3_p0(input logic [31:0] x);
    return x ^ rol32(x, 9) ^ rol32(x, 17);
  endfunction

  function automatic logic [31:0] sm3_p1(input logic [31:0] x);
    return x ^ rol32(x, 15) ^ rol32(x, 23);
  endfunction

  function automatic logic [31:0] sm3_ff(input logic [31:0] x, input logic [31:0] y,
                                         input logic [31:0] z, input int j);
    if (j <= 15) return x ^ y ^ z;
    return (x & y) | (x & z) | (y & z);
  endfunction

  function automatic logic [31:0] sm3_gg(input logic [31:0] x, input logic [31:0] y,
                                         input logic [31:0] z, input int j);
    if (j <= 15) return x ^ y ^ z;
    return (x & y) | (~x & z);
  endfunction

  function automatic logic [31:0] sm3_tj(input int j);
    return (j <= 15) ? 32'h79cc4519 : 32'h7a879d8a;
  endfunction

  function automatic logic [31:0] sm3_expand(input logic [31:0] m16, input logic [31:0] m9,
                                             input logic [31:0] m3, input logic [31:0] m13,
                                             input logic [31:0] m6);
    return sm3_p1(m16 ^ m9 ^ rol32(m3, 15)) ^ rol32(m13, 7) ^ m6;
  endfunction

  function automatic crypto_eg_t sm3_me(input crypto_eg_t vs2, input crypto_eg_t vs1);
    logic [31:0] w[24];
    crypto_eg_t result;
    for (int index = 0; index < 8; index++) begin
      w[index]   = rev8(vs1[32*index+:32]);
      w[8+index] = rev8(vs2[32*index+:32]);
    end
    for (int index = 16; index < 24; index++) begin
      w[index] = sm3_expand(w[index-16], w[index-9], w[index-3], w[index-13], w[index-6]);
    end
    for (int index = 0; index < 8; index++) result[32*index+:32] = rev8(w[16+index]);
    return result;
  endfunction

  function automatic crypto_eg_t sm3_c(input crypto_eg_t vd, input crypto_eg_t vs2,
                                       input logic [4:0] uimm);
    logic [31:0] a, b, c, d, e, f, g, h;
    logic [31:0] w[6];
    logic [31:0] ss1, ss2, tt1, tt2;
    int j;
    {h, g, f, e, d, c, b, a} = {rev8(vd[255:224]), rev8(vd[223:192]), rev8(vd[191:160]),
                                rev8(vd[159:128]), rev8(vd[127:96]), rev8(vd[95:64]),
                                rev8(vd[63:32]), rev8(vd[31:0])};
    for (int index = 0; index < 6; index++) w[index] = rev8(vs2[32*index+:32]);

    // Run rounds 2*uimm and 2*uimm+1
    for (int round = 0; round < 2; round++) begin
      j   = 2 * int'(uimm) + round;
      ss1 = rol32(rol32(a, 12) + e + rol32(sm3_tj(j), j % 32), 7);
      ss2 = ss1 ^ rol32(a, 12);
      tt1 = sm3_ff(a, b, c, j) + d + ss2 + (w[round] ^ w[round+4]);
      tt2 = sm3_gg(e, f, g, j) + h + ss1 + w[round];
      d = c;
      c = rol32(b, 9);
      b = a;
      a = tt1;
      h = g;
      g = rol32(f, 19);
      f = e;
      e = sm3_p0(tt2);
    end

    return {rev8(h), rev8(g), rev8(f), rev8(e), rev8(d), rev8(c), rev8(b), rev8(a)};
  endfunction

  // SM4 rounds and key schedule
  function automatic logic [31:0] sm4_subword(input logic [31:0] x);
    return {SM4_SBOX[x[31:24]], SM4_SBOX[x[23:16]], SM4_SBOX[x[15:8]], SM4_SBOX[x[7:0]]};
  endfunction

  function automatic logic [31:0] sm4_round(input logic [31:0] x, input logic [31:0] s);
    return x ^ s ^ rol32(s, 2) ^ rol32(s, 10) ^ rol32(s, 18) ^ rol32(s, 24);
  endfunction

  function automatic logic [31:0] sm4_round_key(input logic [31:0] x, input logic [31:0] s);
    return x ^ s ^ rol32(s, 13) ^ rol32(s, 23);
  endfunction

  function automatic logic [127:0] sm4_k(input logic [127:0] current, input logic [4:0] uimm);
    logic [31:0] rk[8];
    logic [2:0] round;
    round = uimm[2:0];
    for (int index = 0; index < 4; index++) rk[index] = current[32*index+:32];
    for (int index = 0; index < 4; index++) begin
      rk[4+index] = sm4_round_key(rk[index], sm4_subword(rk[index+1] ^ rk[index+2] ^
          rk[index+3] ^ SM4_CK[4*round+index]));
    end
    return {rk[7], rk[6], rk[5], rk[4]};
  endfunction

  function automatic logic [127:0] sm4_r(input logic [127:0] state, input logic [127:0] keys);
    logic [31:0] x[8];
    for (int index = 0; index < 4; index++) x[index] = state[32*index+:32];
    for (int index = 0; index < 4; index++) begin
      x[4+index] = sm4_round(x[index], sm4_subword(x[index+1] ^ x[index+2] ^ x[index+3] ^
          keys[32*index+:32]));
    end
    return {x[7], x[6], x[5], x[4]};
  endfunction

  // One element group of one instruction. A 128-bit group uses bits 127:0 of every operand, and
  // the result leaves bits 255:128 zero. An operation code outside the crypto set returns vd.
  function automatic crypto_eg_t crypto_eg(input xlane_op_e op, input int unsigned sew,
                                           input crypto_eg_t vd, input crypto_eg_t vs2,
                                           input crypto_eg_t vs1, input logic [4:0] uimm);
    crypto_eg_t result;
    result = '0;
    case (op)
      XLN_AESEF_VV, XLN_AESEF_VS:
        result[127:0] = aes_shift_rows_fwd(aes_subbytes_fwd(vd[127:0])) ^ vs2[127:0];
      XLN_AESEM_VV, XLN_AESEM_VS:
        result[127:0] = aes_mixcolumns_fwd(aes_shift_rows_fwd(aes_subbytes_fwd(vd[127:0]))) ^
            vs2[127:0];
      XLN_AESDF_VV, XLN_AESDF_VS:
        result[127:0] = aes_subbytes_inv(aes_shift_rows_inv(vd[127:0])) ^ vs2[127:0];
      XLN_AESDM_VV, XLN_AESDM_VS:
        result[127:0] = aes_mixcolumns_inv(aes_subbytes_inv(aes_shift_rows_inv(vd[127:0])) ^
            vs2[127:0]);
      XLN_AESZ_VS: result[127:0] = vd[127:0] ^ vs2[127:0];
      XLN_AESKF1: result[127:0] = aes_kf1(vs2[127:0], uimm);
      XLN_AESKF2: result[127:0] = aes_kf2(vd[127:0], vs2[127:0], uimm);
      XLN_SHA2MS: result = sha2_ms(sew, vd, vs2, vs1);
      XLN_SHA2CH: result = sha2_c(sew, 1'b1, vd, vs2, vs1);
      XLN_SHA2CL: result = sha2_c(sew, 1'b0, vd, vs2, vs1);
      XLN_GHSH: result[127:0] = ghash_mul(vd[127:0] ^ vs1[127:0], vs2[127:0]);
      XLN_GMUL: result[127:0] = ghash_mul(vd[127:0], vs2[127:0]);
      XLN_SM4K: result[127:0] = sm4_k(vs2[127:0], uimm);
      XLN_SM4R_VV, XLN_SM4R_VS: result[127:0] = sm4_r(vd[127:0], vs2[127:0]);
      XLN_SM3ME: result = sm3_me(vs2, vs1);
      XLN_SM3C: result = sm3_c(vd, vs2, uimm);
      default: result = vd;
    endcase
    return result;
  endfunction

  // Instruction decode
  typedef struct packed {
    logic valid;
    xlane_op_e op;
    logic [4:0] vd;
    logic [4:0] vs2;
    logic [4:0] vs1;
    logic [4:0] uimm;
    logic scalar;
    logic vs1_reg;
  } crypto_dec_t;

  function automatic bit crypto_is_op_ve(input logic [31:0] insn);
    return insn[6:0] == OPCODE_OP_VE;
  endfunction

  // Decode an OP-VE word. Every encoding that is not an element-group instruction of the
  // specification gives valid = 0.
  function automatic crypto_dec_t crypto_decode(input logic [31:0] insn);
    crypto_dec_t d;
    logic [5:0] funct6;
    funct6 = insn[31:26];
    d = '0;
    d.op = XLN_AESEF_VV;
    d.vd = insn[11:7];
    d.vs1 = insn[19:15];
    d.uimm = insn[19:15];
    d.vs2 = insn[24:20];
    if (insn[6:0] != OPCODE_OP_VE || insn[14:12] != FUNCT3_OPMVV || !insn[25]) return d;

    d.valid = 1'b1;
    case (funct6)
      6'b100000: begin
        d.op = XLN_SM3ME;
        d.vs1_reg = 1'b1;
      end
      6'b100001: d.op = XLN_SM4K;
      6'b100010: d.op = XLN_AESKF1;
      6'b101000, 6'b101001: begin
        d.scalar = funct6[0];
        case (insn[19:15])
          5'b00000: d.op = d.scalar ? XLN_AESDM_VS : XLN_AESDM_VV;
          5'b00001: d.op = d.scalar ? XLN_AESDF_VS : XLN_AESDF_VV;
          5'b00010: d.op = d.scalar ? XLN_AESEM_VS : XLN_AESEM_VV;
          5'b00011: d.op = d.scalar ? XLN_AESEF_VS : XLN_AESEF_VV;
          5'b00111: begin
            d.op = XLN_AESZ_VS;
            d.valid = d.scalar;
          end
          5'b10000: d.op = d.scalar ? XLN_SM4R_VS : XLN_SM4R_VV;
          5'b10001: begin
            d.op = XLN_GMUL;
            d.valid = !d.scalar;
          end
          default: d.valid = 1'b0;
        endcase
      end
      6'b101010: d.op = XLN_AESKF2;
      6'b101011: d.op = XLN_SM3C;
      6'b101100: begin
        d.op = XLN_GHSH;
        d.vs1_reg = 1'b1;
      end
      6'b101101: begin
        d.op = XLN_SHA2MS;
        d.vs1_reg = 1'b1;
      end
      6'b101110: begin
        d.op = XLN_SHA2CH;
        d.vs1_reg = 1'b1;
      end
      6'b101111: begin
        d.op = XLN_SHA2CL;
        d.vs1_reg = 1'b1;
      end
      default: d.valid = 1'b0;
    endcase
    return d;
  endfunction

  function automatic bit is_sha2(input xlane_op_e op);
    return op inside {XLN_SHA2MS, XLN_SHA2CH, XLN_SHA2CL};
  endfunction

  function automatic bit is_sm3(input xlane_op_e op);
    return op inside {XLN_SM3ME, XLN_SM3C};
  endfunction

  function automatic int unsigned crypto_egs(input xlane_op_e op);
    return is_sm3(op) ? 8 : 4;
  endfunction

  function automatic bit groups_overlap(input int first, input int first_regs, input int second,
                                        input int second_regs);
    return first < second + second_regs && second < first + first_regs;
  endfunction

  // Legality of one element-group instruction against vtype, vl and vstart. The scalar element
  // group of a .vs form is one register (EMUL 1) for alignment and overlap at any LMUL.
  function automatic bit crypto_legal(input logic [31:0] insn, input logic [63:0] vtype,
                                      input int unsigned vl, input int unsigned vstart);
    crypto_dec_t d;
    int unsigned sew;
    int lmul_log2;
    int unsigned group_bits;
    int regs;
    int unsigned egs;
    d = crypto_decode(insn);
    if (!d.valid || vtype[63]) return 0;

    // SEW, and LMUL times VLEN against EGW
    sew = 8 << vtype[5:3];
    if (is_sha2(d.op) ? !(sew inside {32, 64}) : sew != 32) return 0;
    egs = crypto_egs(d.op);
    lmul_log2 = int'($signed(vtype[2:0]));
    group_bits = (lmul_log2 >= 0) ? CRYPTO_VLEN << lmul_log2 : CRYPTO_VLEN >> -lmul_log2;
    if (group_bits < egs * sew) return 0;

    // Whole element groups only
    if (vl % egs != 0 || vstart % egs != 0) return 0;

    // Group alignment
    regs = (lmul_log2 > 0) ? 1 << lmul_log2 : 1;
    if (int'(d.vd) % regs != 0) return 0;
    if (!d.scalar && int'(d.vs2) % regs != 0) return 0;
    if (d.vs1_reg && int'(d.vs1) % regs != 0) return 0;

    // Forbidden overlaps
    if (d.scalar && groups_overlap(int'(d.vd), regs, int'(d.vs2), 1)) return 0;
    if (is_sha2(d.op) && (groups_overlap(int'(d.vd), regs, int'(d.vs1), regs) ||
                          groups_overlap(int'(d.vd), regs, int'(d.vs2), regs)))
      return 0;
    if (is_sm3(d.op) && groups_overlap(int'(d.vd), regs, int'(d.vs2), regs)) return 0;
    return 1;
  endfunction

  // Element group access on a register group, in the memory byte order of the registers
  function automatic crypto_eg_t read_eg(const ref crypto_vrf_t vreg, input int base,
                                         input int unsigned index, input int unsigned bytes);
    crypto_eg_t value;
    int unsigned offset;
    value  = '0;
    offset = index * bytes;
    for (int unsigned k = 0; k < bytes; k++) begin
      value[8*k+:8] = vreg[(base+int'((offset+k)/64))%32][(offset+k)%64];
    end
    return value;
  endfunction

  function automatic void write_eg(ref crypto_vrf_t vreg, input int base, input int unsigned index,
                                   input int unsigned bytes, input crypto_eg_t value);
    int unsigned offset;
    offset = index * bytes;
    for (int unsigned k = 0; k < bytes; k++) begin
      vreg[(base+int'((offset+k)/64))%32][(offset+k)%64] = value[8*k+:8];
    end
  endfunction

  // Execute one legal instruction on the register file. Element groups from vstart/EGS to
  // vl/EGS - 1 are written, and every other byte is left as it was.
  function automatic void crypto_exec(input logic [31:0] insn, input logic [63:0] vtype,
                                      input int unsigned vl, input int unsigned vstart,
                                      ref crypto_vrf_t vreg);
    crypto_dec_t d;
    crypto_vrf_t source;
    int unsigned sew;
    int unsigned egs;
    int unsigned bytes;
    crypto_eg_t vd_eg, vs2_eg, vs1_eg;
    d = crypto_decode(insn);
    sew = 8 << vtype[5:3];
    egs = crypto_egs(d.op);
    bytes = egs * sew / 8;
    source = vreg;
    for (int unsigned group = vstart / egs; group < vl / egs; group++) begin
      vd_eg  = read_eg(source, int'(d.vd), group, bytes);
      vs2_eg = read_eg(source, int'(d.vs2), d.scalar ? 0 : group, bytes);
      vs1_eg = d.vs1_reg ? read_eg(source, int'(d.vs1), group, bytes) : '0;
      write_eg(vreg, int'(d.vd), group, bytes, crypto_eg(d.op, sew, vd_eg, vs2_eg, vs1_eg, d.uimm));
    end
  endfunction

  // Check and execute one instruction as the model's step would. An illegal instruction changes
  // nothing and returns 0. A legal one leaves vstart at 0.
  function automatic bit crypto_step(input logic [31:0] insn, input logic [63:0] vtype,
                                     input int unsigned vl, ref int unsigned vstart,
                                     ref crypto_vrf_t vreg);
    if (!crypto_legal(insn, vtype, vl, vstart)) return 0;
    crypto_exec(insn, vtype, vl, vstart, vreg);
    vstart = 0;
    return 1;
  endfunction

endpackage
