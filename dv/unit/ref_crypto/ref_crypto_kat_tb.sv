// Crypto known-answer programs

module ref_crypto_kat_tb;

  import spw_ref_pkg::*;
  import spw_ref_crypto_pkg::*;

  // Flat memory with identity translation
  class kat_memory extends ref_mem_cb;
    byte unsigned data[longint unsigned];

    virtual function int translate(longint unsigned vaddr, bit is_store,
                                   output longint unsigned paddr);
      paddr = vaddr;
      return 0;
    endfunction

    virtual function bit read_byte(longint unsigned paddr, output byte unsigned value);
      value = data.exists(paddr) ? data[paddr] : 8'h00;
      return 0;
    endfunction

    virtual function bit write_byte(longint unsigned paddr, byte unsigned value);
      data[paddr] = value;
      return 0;
    endfunction
  endclass

  typedef byte unsigned bytes_t[$];

  typedef struct {
    logic [31:0] insn;
    logic [63:0] rs1;
  } program_word_t;

  localparam logic [6:0] OPCODE_OP_V = 7'b1010111;
  localparam logic [6:0] OPCODE_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPCODE_STORE_FP = 7'b0100111;
  localparam logic [4:0] AVL_REG = 5'd10;
  localparam logic [4:0] ADDR_REG = 5'd11;

  localparam logic [5:0] F6_VADD = 6'b000000;
  localparam logic [5:0] F6_VXOR = 6'b001011;
  localparam logic [5:0] F6_VRGATHER = 6'b001100;
  localparam logic [5:0] F6_VSLIDEUP = 6'b001110;
  localparam logic [5:0] F6_VSLIDEDOWN = 6'b001111;
  localparam logic [5:0] F6_VMERGE = 6'b010111;
  localparam logic [2:0] OPIVV = 3'b000;
  localparam logic [2:0] OPIVI = 3'b011;

  localparam logic [5:0] F6_VSM3ME = 6'b100000;
  localparam logic [5:0] F6_VSM4K = 6'b100001;
  localparam logic [5:0] F6_VAESKF1 = 6'b100010;
  localparam logic [5:0] F6_VAES_VV = 6'b101000;
  localparam logic [5:0] F6_VAES_VS = 6'b101001;
  localparam logic [5:0] F6_VAESKF2 = 6'b101010;
  localparam logic [5:0] F6_VSM3C = 6'b101011;
  localparam logic [5:0] F6_VGHSH = 6'b101100;
  localparam logic [5:0] F6_VSHA2MS = 6'b101101;
  localparam logic [5:0] F6_VSHA2CH = 6'b101110;
  localparam logic [5:0] F6_VSHA2CL = 6'b101111;
  localparam int VS1_AESDM = 0;
  localparam int VS1_AESDF = 1;
  localparam int VS1_AESEM = 2;
  localparam int VS1_AESEF = 3;
  localparam int VS1_AESZ = 7;
  localparam int VS1_SM4R = 16;
  localparam int VS1_GMUL = 17;

  // Memory map of every program
  localparam longint unsigned KEY_ADDR = 64'h1000;
  localparam longint unsigned TABLE_ADDR = 64'h2000;
  localparam longint unsigned INDEX_ADDR = 64'h4000;
  localparam longint unsigned STATE_ADDR = 64'h8000;
  localparam longint unsigned INPUT_ADDR = 64'h10000;
  localparam longint unsigned TEXT_ADDR = 64'h20000;
  localparam longint unsigned OUTPUT_ADDR = 64'h30000;

  // SM4 system parameters FK, from the specification's vsm4k description
  localparam logic [31:0] SM4_FK[4] = '{32'ha3b1bac6, 32'h56aa3350, 32'h677d9197, 32'hb27022dc};

  int passed;
  int failed;
  bytes_t kat[string];
  program_word_t program_words[$];
  kat_memory memory;
  ref_model model;

  // Top-level reuse. A captured program keeps its words and starting memory, and a replayed one
  // takes the memory the block left instead of running.
  bit capture_mode = 0;
  bit replay_mode = 0;
  program_word_t captured_words[$];
  byte unsigned captured_memory[longint unsigned];
  byte unsigned captured_final[longint unsigned];
  byte unsigned replay_memory[longint unsigned];

  // Instruction words
  function automatic logic [2:0] width_code(input int eew);
    case (eew)
      8: return 3'b000;
      16: return 3'b101;
      32: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  function automatic logic [31:0] vsetvli(input int sew, input int lmul_log2);
    logic [10:0] vtypei;
    vtypei = '0;
    vtypei[5:3] = (sew == 8) ? 3'd0 : (sew == 16) ? 3'd1 : (sew == 32) ? 3'd2 : 3'd3;
    vtypei[2:0] = 3'(lmul_log2);
    return {1'b0, vtypei, AVL_REG, 3'b111, AVL_REG, OPCODE_OP_V};
  endfunction

  function automatic logic [31:0] vle(input int eew, input int vd);
    return {3'b000, 1'b0, 2'b00, 1'b1, 5'd0, ADDR_REG, width_code(eew), 5'(vd), OPCODE_LOAD_FP};
  endfunction

  function automatic logic [31:0] vse(input int eew, input int vs3);
    return {3'b000, 1'b0, 2'b00, 1'b1, 5'd0, ADDR_REG, width_code(eew), 5'(vs3), OPCODE_STORE_FP};
  endfunction

  function automatic logic [31:0] op_v(input logic [5:0] funct6, input bit vm, input int vs2,
                                       input int vs1, input logic [2:0] funct3, input int vd);
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPCODE_OP_V};
  endfunction

  function automatic logic [31:0] op_ve(input logic [5:0] funct6, input int vs2, input int vs1,
                                        input int vd);
    return {funct6, 1'b1, 5'(vs2), 5'(vs1), 3'b010, 5'(vd), OPCODE_OP_VE};
  endfunction

  // Program building
  function automatic void emit(input logic [31:0] insn, input longint unsigned rs1 = 0);
    program_word_t word;
    word.insn = insn;
    word.rs1  = rs1;
    program_words.push_back(word);
  endfunction

  function automatic int set_vl(input int avl, input int sew, input int lmul_log2);
    int vlmax;
    vlmax = (lmul_log2 >= 0) ? (512 / sew) << lmul_log2 : (512 / sew) >> -lmul_log2;
    emit(vsetvli(sew, lmul_log2), longint'(avl));
    return (avl < vlmax) ? avl : vlmax;
  endfunction

  function automatic void load(input int eew, input int vd, input longint unsigned address);
    emit(vle(eew, vd), address);
  endfunction

  function automatic void store(input int eew, input int vs3, input longint unsigned address);
    emit(vse(eew, vs3), address);
  endfunction

  function automatic void vv(input logic [5:0] funct6, input int vd, input int vs2,
                             input int vs1);
    emit(op_v(funct6, 1'b1, vs2, vs1, OPIVV, vd));
  endfunction

  function automatic void vi(input logic [5:0] funct6, input int vd, input int vs2,
                             input int imm);
    emit(op_v(funct6, 1'b1, vs2, imm, OPIVI, vd));
  endfunction

  function automatic void vmv_v_v(input int vd, input int vs1);
    emit(op_v(F6_VMERGE, 1'b1, 0, vs1, OPIVV, vd));
  endfunction

  function automatic void vmv_v_i(input int vd, input int imm);
    emit(op_v(F6_VMERGE, 1'b1, 0, imm, OPIVI, vd));
  endfunction

  function automatic void vmerge_vvm(input int vd, input int vs2, input int vs1);
    emit(op_v(F6_VMERGE, 1'b0, vs2, vs1, OPIVV, vd));
  endfunction

  function automatic void crypto(input logic [5:0] funct6, input int vd, input int vs2,
                                 input int vs1);
    emit(op_ve(funct6, vs2, vs1, vd));
  endfunction

  // Data setup and readback
  function automatic void poke(input longint unsigned address, input bytes_t value);
    foreach (value[index]) memory.data[address+longint'(index)] = value[index];
  endfunction

  function automatic bytes_t peek(input longint unsigned address, input int length);
    bytes_t value;
    for (int index = 0; index < length; index++) begin
      value.push_back(memory.data.exists(address + longint'(index)) ?
                      memory.data[address+longint'(index)] : 8'h00);
    end
    return value;
  endfunction

  function automatic bytes_t words_le(input logic [63:0] words[$], input int bytes_per_word);
    bytes_t value;
    foreach (words[index]) begin
      for (int k = 0; k < bytes_per_word; k++) value.push_back(words[index][8*k+:8]);
    end
    return value;
  endfunction

  // Read big-endian words of a known-answer field as integers
  function automatic void words_be(input bytes_t value, input int bytes_per_word,
                                   output logic [63:0] words[$]);
    logic [63:0] word;
    words.delete();
    for (int index = 0; index + bytes_per_word <= value.size(); index += bytes_per_word) begin
      word = '0;
      for (int k = 0; k < bytes_per_word; k++) word = (word << 8) | 64'(value[index+k]);
      words.push_back(word);
    end
  endfunction

  function automatic bytes_t zeros(input int length);
    bytes_t value;
    for (int index = 0; index < length; index++) value.push_back(8'h00);
    return value;
  endfunction

  function automatic bytes_t slice(input bytes_t value, input int first, input int length);
    bytes_t result;
    for (int index = first; index < first + length; index++) result.push_back(value[index]);
    return result;
  endfunction

  // Known-answer files
  function automatic bit load_kat(input string path);
    int fd;
    string line;
    string name;
    string hex;
    bytes_t value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      failed++;
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s %s", name, hex) != 2) begin
        $display("FAIL %s: unparsed line '%s'", path, line);
        failed++;
        $fclose(fd);
        return 0;
      end
      value.delete();
      for (int index = 0; index + 1 < hex.len(); index += 2) begin
        value.push_back(8'(hex.substr(index, index + 1).atohex()));
      end
      kat[name] = value;
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic bit have(input string name);
    if (kat.exists(name)) return 1;
    $display("FAIL known answer %s is missing", name);
    failed++;
    return 0;
  endfunction

  function automatic void compare(input string name, input bytes_t actual,
                                  input bytes_t expected);
    if (expected.size() == 0 || actual.size() != expected.size()) begin
      $display("FAIL %s: %0d bytes, expected %0d", name, actual.size(), expected.size());
      failed++;
      return;
    end
    foreach (expected[index]) begin
      if (index >= actual.size() || actual[index] != expected[index]) begin
        $display("FAIL %s: byte %0d is %02h, expected %02h", name, index,
                 (index < actual.size()) ? actual[index] : 8'h00, expected[index]);
        failed++;
        return;
      end
    end
    passed++;
  endfunction

  // Program execution. OP-VE words go to the crypto package and every other word to the model.
  function automatic void start_program();
    memory = new();
    model = new(memory);
    program_words.delete();
  endfunction

  function automatic bit run_program(input string name);
    ref_report_t report;
    int crypto_words;
    crypto_words = 0;
    if (replay_mode) begin
      memory.data = replay_memory;
      return 1;
    end
    if (capture_mode) begin
      captured_words = program_words;
      captured_memory = memory.data;
    end
    foreach (program_words[index]) begin
      if (crypto_is_op_ve(program_words[index].insn)) begin
        if (!crypto_step(program_words[index].insn, model.vtype, model.vl, model.vstart,
                         model.vreg)) begin
          $display("FAIL %s: word %0d (%08h) is illegal", name, index,
                   program_words[index].insn);
          failed++;
          return 0;
        end
        crypto_words++;
      end else begin
        report = model.step(program_words[index].insn, program_words[index].rs1, 64'd0, 64'd0,
                            8'd0);
        if (report.status != STATUS_DONE) begin
          $display("FAIL %s: word %0d (%08h) ended with status %0d cause %0d", name, index,
                   program_words[index].insn, report.status, report.cause);
          failed++;
          return 0;
        end
      end
    end
    if (capture_mode) captured_final = memory.data;
    $display("ref_crypto: %s ran %0d words, %0d of them element-group crypto", name,
             program_words.size(), crypto_words);
    return 1;
  endfunction

  // AES key schedules. Round key r is left in v(r+1) at vl = 4 * copies.
  function automatic void aes_key_schedule(input int bits, input int copies);
    int rounds;
    rounds = bits / 32 + 6;
    void'(set_vl(4 * copies, 32, 0));
    case (bits)
      128: begin
        load(32, 1, KEY_ADDR);
        for (int round = 1; round <= 10; round++) crypto(F6_VAESKF1, round + 1, round, round);
      end
      256: begin
        load(32, 1, KEY_ADDR);
        load(32, 2, KEY_ADDR + 16 * copies);
        for (int round = 2; round <= 14; round++) begin
          vmv_v_v(round + 1, round - 1);
          crypto(F6_VAESKF2, round + 1, round, round);
        end
      end
      default: begin
        for (int round = 0; round <= rounds; round++) begin
          load(32, round + 1, KEY_ADDR + 16 * copies * round);
        end
      end
    endcase
  endfunction

  // Place the key, or for AES-192 the round keys, each repeated copies times. The instructions
  // expand only AES-128 and AES-256 keys, so the AES-192 schedule is computed here as scalar
  // software would do it.
  function automatic void aes_key_setup(input int bits, input bytes_t key, input int copies);
    logic [31:0] words[52];
    logic [31:0] temp;
    bytes_t value;
    int offset;
    if (bits != 192) begin
      for (int half = 0; half < bits / 128; half++) begin
        for (int copy = 0; copy < copies; copy++) begin
          poke(KEY_ADDR + 16 * copies * half + 16 * copy, slice(key, 16 * half, 16));
        end
      end
      return;
    end

    // Expand AES-192 by FIPS 197 section 5.2
    for (int index = 0; index < 6; index++) begin
      words[index] = {key[4*index+3], key[4*index+2], key[4*index+1], key[4*index]};
    end
    for (int index = 6; index < 52; index++) begin
      temp = words[index-1];
      if (index % 6 == 0) begin
        temp = aes_subword_fwd(aes_rotword(temp)) ^ aes_decode_rcon(4'(index / 6 - 1));
      end
      words[index] = words[index-6] ^ temp;
    end
    for (int round = 0; round <= 12; round++) begin
      value.delete();
      for (int index = 0; index < 4; index++) begin
        for (int k = 0; k < 4; k++) value.push_back(words[4*round+index][8*k+:8]);
      end
      for (int copy = 0; copy < copies; copy++) begin
        offset = 16 * (copies * round + copy);
        poke(KEY_ADDR + longint'(offset), value);
      end
    end
  endfunction

  function automatic void aes_encrypt_rounds(input int rounds, input int state, input bit scalar);
    if (scalar) crypto(F6_VAES_VS, state, 1, VS1_AESZ);
    else vv(F6_VXOR, state, state, 1);
    for (int round = 1; round < rounds; round++) begin
      crypto(scalar ? F6_VAES_VS : F6_VAES_VV, state, round + 1, VS1_AESEM);
    end
    crypto(scalar ? F6_VAES_VS : F6_VAES_VV, state, rounds + 1, VS1_AESEF);
  endfunction

  function automatic void aes_decrypt_rounds(input int rounds, input int state, input bit scalar);
    if (scalar) crypto(F6_VAES_VS, state, rounds + 1, VS1_AESZ);
    else vv(F6_VXOR, state, state, rounds + 1);
    for (int round = rounds - 1; round >= 1; round--) begin
      crypto(scalar ? F6_VAES_VS : F6_VAES_VV, state, round + 1, VS1_AESDM);
    end
    crypto(scalar ? F6_VAES_VS : F6_VAES_VV, state, 1, VS1_AESDF);
  endfunction

  // AES block mode: 16 blocks at LMUL 4 with .vs round keys, or four blocks per instruction at
  // LMUL 1 with .vv round keys expanded in every element group
  task automatic aes_ecb(input int bits, input bit decrypt, input bit scalar);
    string name;
    string prefix;
    bytes_t source;
    int rounds;
    int copies;
    prefix = $sformatf("aes%0d", bits);
    name = $sformatf("AES-%0d %s %s", bits, decrypt ? "decryption" : "encryption",
                     scalar ? ".vs" : ".vv");
    if (!have({prefix, "_key"}) || !have({prefix, "_ecb_pt"}) || !have({prefix, "_ecb_ct"}))
      return;
    source = kat[{prefix, decrypt ? "_ecb_ct" : "_ecb_pt"}];
    rounds = bits / 32 + 6;
    copies = scalar ? 1 : 4;

    start_program();
    aes_key_setup(bits, kat[{prefix, "_key"}], copies);
    poke(INPUT_ADDR, source);
    aes_key_schedule(bits, copies);
    if (scalar) begin
      void'(set_vl(source.size() / 4, 32, 2));
      load(32, 16, INPUT_ADDR);
      if (decrypt) aes_decrypt_rounds(rounds, 16, 1);
      else aes_encrypt_rounds(rounds, 16, 1);
      store(32, 16, OUTPUT_ADDR);
    end else begin
      for (int offset = 0; offset < source.size(); offset += 64) begin
        load(32, 16, INPUT_ADDR + longint'(offset));
        if (decrypt) aes_decrypt_rounds(rounds, 16, 0);
        else aes_encrypt_rounds(rounds, 16, 0);
        store(32, 16, OUTPUT_ADDR + longint'(offset));
      end
    end
    if (!run_program(name)) return;
    compare(name, peek(OUTPUT_ADDR, source.size()),
            kat[{prefix, decrypt ? "_ecb_pt" : "_ecb_ct"}]);
  endtask

  // AES counter mode with as many blocks per instruction as the register group holds
  task automatic aes_ctr(input int bits, input int lmul_log2);
    string name;
    string prefix;
    bytes_t counter;
    bytes_t text;
    int rounds;
    int blocks;
    int vl;
    prefix = $sformatf("aes%0d", bits);
    name = $sformatf("AES-%0d counter mode at LMUL %0d", bits, 1 << lmul_log2);
    if (!have({prefix, "_key"}) || !have({prefix, "_ctr_iv"}) || !have({prefix, "_ctr_pt"}) ||
        !have({prefix, "_ctr_ct"}))
      return;
    text = kat[{prefix, "_ctr_pt"}];
    blocks = text.size() / 16;
    rounds = bits / 32 + 6;

    // Write the counter blocks, counting in all 128 bits
    start_program();
    aes_key_setup(bits, kat[{prefix, "_key"}], 1);
    counter = kat[{prefix, "_ctr_iv"}];
    for (int block = 0; block < blocks; block++) begin
      poke(INPUT_ADDR + 16 * block, counter);
      for (int index = 15; index >= 0; index--) begin
        counter[index]++;
        if (counter[index] != 8'h00) break;
      end
    end
    poke(TEXT_ADDR, text);

    aes_key_schedule(bits, 1);
    for (int block = 0; block < blocks; block += vl / 4) begin
      vl = set_vl(4 * (blocks - block), 32, lmul_log2);
      load(32, 16, INPUT_ADDR + 16 * block);
      aes_encrypt_rounds(rounds, 16, 1);
      load(32, 24, TEXT_ADDR + 16 * block);
      vv(F6_VXOR, 16, 16, 24);
      store(32, 16, OUTPUT_ADDR + 16 * block);
    end
    if (!run_program(name)) return;
    compare(name, peek(OUTPUT_ADDR, text.size()), kat[{prefix, "_ctr_ct"}]);
  endtask

  // Load a byte-reversal index table into an EEW-8 register group
  function automatic void byte_index(input int vd, input int length, input int span,
                                     input int lmul_log2);
    bytes_t table_bytes;
    for (int index = 0; index < length; index++) begin
      table_bytes.push_back(8'(span * (index / span) + span - 1 - index % span));
    end
    poke(INDEX_ADDR + 64'(vd) * 256, table_bytes);
    void'(set_vl(length, 8, lmul_log2));
    load(8, vd, INDEX_ADDR + 64'(vd) * 256);
  endfunction

  function automatic void word_index(input int vd, input int sew, input int values[$]);
    logic [63:0] words[$];
    foreach (values[index]) words.push_back(64'(values[index]));
    poke(INDEX_ADDR + 64'(vd) * 256, words_le(words, sew / 8));
    void'(set_vl(values.size(), sew, 0));
    load(sew, vd, INDEX_ADDR + 64'(vd) * 256);
  endfunction

  // SHA-256 (sew 32) or SHA-512 (sew 64) of one padded message. The state lives as {a, b, e, f}
  // in v22 and {c, d, g, h} in v24, and the message schedule rotates through v10 to v13.
  task automatic sha2_message(input int sew, input int message);
    string name;
    string prefix;
    bytes_t padded;
    logic [63:0] words[$];
    logic [63:0] state[$];
    bytes_t state_bytes;
    bytes_t digest;
    int block_bytes;
    int quads;
    int lmul_log2;
    int schedule[4];
    prefix = (sew == 32) ? "sha256" : "sha512";
    name = $sformatf("%s message %0d", (sew == 32) ? "SHA-256" : "SHA-512", message);
    if (!have($sformatf("%s_msg%0d", prefix, message)) ||
        !have($sformatf("%s_digest%0d", prefix, message)) || !have({prefix, "_k"}) ||
        !have({prefix, "_iv"}))
      return;
    padded = kat[$sformatf("%s_msg%0d", prefix, message)];
    block_bytes = 16 * sew / 8;
    quads = (sew == 32) ? 16 : 20;
    lmul_log2 = (sew == 32) ? 0 : 1;
    schedule = '{10, 11, 12, 13};

    // Place the constants as integers and the message as bytes
    start_program();
    words_be(kat[{prefix, "_k"}], sew / 8, words);
    poke(TABLE_ADDR, words_le(words, sew / 8));
    words_be(kat[{prefix, "_iv"}], sew / 8, state);
    poke(STATE_ADDR, words_le(state, sew / 8));
    poke(INPUT_ADDR, padded);

    // Gather the state into {a, b, e, f} and {c, d, g, h}
    byte_index(4, block_bytes, sew / 8, lmul_log2);
    word_index(2, sew, '{5, 4, 1, 0});
    word_index(3, sew, '{7, 6, 3, 2});
    word_index(6, sew, '{3, 2, 7, 6, 1, 0, 5, 4});
    void'(set_vl(8, sew, 0));
    load(sew, 1, STATE_ADDR);
    void'(set_vl(4, sew, 0));
    vv(F6_VRGATHER, 22, 1, 2);
    vv(F6_VRGATHER, 24, 1, 3);
    vmv_v_i(0, 1);

    for (int offset = 0; offset < padded.size(); offset += block_bytes) begin
      // Swap the message words to integers and split them into four element groups
      void'(set_vl(block_bytes, 8, lmul_log2));
      load(8, 14, INPUT_ADDR + longint'(offset));
      vv(F6_VRGATHER, 16, 14, 4);
      void'(set_vl(4, sew, 0));
      if (sew == 32) begin
        vmv_v_v(10, 16);
        vi(F6_VSLIDEDOWN, 11, 16, 4);
        vi(F6_VSLIDEDOWN, 12, 16, 8);
        vi(F6_VSLIDEDOWN, 13, 16, 12);
      end else begin
        vmv_v_v(10, 16);
        vi(F6_VSLIDEDOWN, 11, 16, 4);
        vmv_v_v(12, 17);
        vi(F6_VSLIDEDOWN, 13, 17, 4);
      end
      vmv_v_v(26, 22);
      vmv_v_v(28, 24);

      // Run four rounds per step, expanding the schedule while it is needed
      for (int quad = 0; quad < quads; quad++) begin
        load(sew, 30, TABLE_ADDR + longint'(quad * 4 * sew / 8));
        vv(F6_VADD, 30, 30, schedule[quad%4]);
        crypto(F6_VSHA2CL, 24, 22, 30);
        crypto(F6_VSHA2CH, 22, 24, 30);
        if (quad < quads - 4) begin
          vmerge_vvm(31, schedule[(quad+2)%4], schedule[(quad+1)%4]);
          crypto(F6_VSHA2MS, schedule[quad%4], 31, schedule[(quad+3)%4]);
        end
      end
      vv(F6_VADD, 22, 22, 26);
      vv(F6_VADD, 24, 24, 28);
    end

    // Put the state back in order a to h
    vmv_v_v(8, 22);
    void'(set_vl(8, sew, 0));
    vi(F6_VSLIDEUP, 8, 24, 4);
    vv(F6_VRGATHER, 9, 8, 6);
    store(sew, 9, STATE_ADDR);
    if (!run_program(name)) return;

    // Compare the state words, written big-endian, with the digest
    state_bytes = peek(STATE_ADDR, sew);
    digest.delete();
    for (int index = 0; index < 8; index++) begin
      for (int k = sew / 8 - 1; k >= 0; k--) digest.push_back(state_bytes[index*sew/8+k]);
    end
    compare(name, digest, kat[$sformatf("%s_digest%0d", prefix, message)]);
  endtask

  // SM3 of one padded message, with the state in v8 and message words in v1 and v2
  task automatic sm3_message(input int message);
    string name;
    bytes_t padded;
    int current;
    int next;
    name = $sformatf("SM3 message %0d", message);
    if (!have($sformatf("sm3_msg%0d", message)) || !have($sformatf("sm3_digest%0d", message)) ||
        !have("sm3_iv"))
      return;
    padded = kat[$sformatf("sm3_msg%0d", message)];

    start_program();
    poke(STATE_ADDR, kat["sm3_iv"]);
    poke(INPUT_ADDR, padded);
    void'(set_vl(8, 32, 0));
    load(32, 8, STATE_ADDR);
    for (int offset = 0; offset < padded.size(); offset += 64) begin
      vmv_v_v(9, 8);
      load(32, 1, INPUT_ADDR + longint'(offset));
      load(32, 2, INPUT_ADDR + longint'(offset) + 32);

      // Feed words 2 to 7, then 4 to 11 and 6 to 13 of each eight through slides
      for (int step = 0; step < 8; step++) begin
        current = (step % 2 == 0) ? 1 : 2;
        next = (step % 2 == 0) ? 2 : 1;
        crypto(F6_VSM3C, 8, current, 4 * step);
        vi(F6_VSLIDEDOWN, 3, current, 2);
        crypto(F6_VSM3C, 8, 3, 4 * step + 1);
        vi(F6_VSLIDEDOWN, 3, 3, 2);
        vi(F6_VSLIDEUP, 3, next, 4);
        crypto(F6_VSM3C, 8, 3, 4 * step + 2);
        vi(F6_VSLIDEDOWN, 3, 3, 2);
        crypto(F6_VSM3C, 8, 3, 4 * step + 3);
        if (step < 7) crypto(F6_VSM3ME, current, next, current);
      end
      vv(F6_VXOR, 8, 8, 9);
    end
    store(32, 8, STATE_ADDR);
    if (!run_program(name)) return;
    compare(name, peek(STATE_ADDR, 32), kat[$sformatf("sm3_digest%0d", message)]);
  endtask

  // SM4 round keys rk[4r..4r+3] in v(4+r), from the key swapped to integers and FK
  function automatic void sm4_key_schedule();
    logic [63:0] fk[$];
    foreach (SM4_FK[index]) fk.push_back(64'(SM4_FK[index]));
    poke(KEY_ADDR, kat["sm4_key"]);
    poke(TABLE_ADDR, words_le(fk, 4));
    byte_index(29, 64, 4, 0);
    void'(set_vl(16, 8, 0));
    load(8, 1, KEY_ADDR);
    vv(F6_VRGATHER, 2, 1, 29);
    void'(set_vl(4, 32, 0));
    load(32, 3, TABLE_ADDR);
    vv(F6_VXOR, 2, 2, 3);
    crypto(F6_VSM4K, 4, 2, 0);
    for (int round = 1; round < 8; round++) crypto(F6_VSM4K, 4 + round, 3 + round, round);
  endfunction

  // SM4 encryption of all blocks at LMUL 4 with .vs keys
  task automatic sm4_encrypt();
    string name;
    bytes_t text;
    name = "SM4 encryption .vs";
    if (!have("sm4_key") || !have("sm4_pt") || !have("sm4_ct")) return;
    text = kat["sm4_pt"];

    start_program();
    poke(INPUT_ADDR, text);
    sm4_key_schedule();
    byte_index(28, text.size(), 4, 2);
    byte_index(20, text.size(), 16, 2);
    void'(set_vl(text.size(), 8, 2));
    load(8, 16, INPUT_ADDR);
    vv(F6_VRGATHER, 24, 16, 28);
    void'(set_vl(text.size() / 4, 32, 2));
    for (int round = 0; round < 8; round++) crypto(F6_VAES_VS, 24, 4 + round, VS1_SM4R);

    // Reverse the four words of each block and swap them back to bytes
    void'(set_vl(text.size(), 8, 2));
    vv(F6_VRGATHER, 16, 24, 20);
    store(8, 16, OUTPUT_ADDR);
    if (!run_program(name)) return;
    compare(name, peek(OUTPUT_ADDR, text.size()), kat["sm4_ct"]);
  endtask

  // SM4 decryption four blocks at a time with .vv keys in reverse order in every element group
  task automatic sm4_decrypt();
    string name;
    bytes_t text;
    name = "SM4 decryption .vv";
    if (!have("sm4_key") || !have("sm4_pt") || !have("sm4_ct")) return;
    text = kat["sm4_ct"];

    start_program();
    poke(INPUT_ADDR, text);
    sm4_key_schedule();
    word_index(28, 32, '{3, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 0});
    byte_index(30, 64, 16, 0);
    void'(set_vl(16, 32, 0));
    for (int round = 0; round < 8; round++) vv(F6_VRGATHER, 12 + round, 11 - round, 28);

    for (int offset = 0; offset < text.size(); offset += 64) begin
      void'(set_vl(64, 8, 0));
      load(8, 1, INPUT_ADDR + longint'(offset));
      vv(F6_VRGATHER, 2, 1, 29);
      void'(set_vl(16, 32, 0));
      for (int round = 0; round < 8; round++) crypto(F6_VAES_VV, 2, 12 + round, VS1_SM4R);
      void'(set_vl(64, 8, 0));
      vv(F6_VRGATHER, 3, 2, 30);
      store(8, 3, OUTPUT_ADDR + longint'(offset));
    end
    if (!run_program(name)) return;
    compare(name, peek(OUTPUT_ADDR, text.size()), kat["sm4_pt"]);
  endtask

  // AES-128-GCM with a 96-bit IV. The counter blocks J0 to J0+n are encrypted together, and
  // GHASH runs once four blocks at a time with powers of H and once block by block.
  task automatic aes_gcm();
    string name;
    bytes_t iv;
    bytes_t aad;
    bytes_t text;
    bytes_t counter;
    bytes_t length_block;
    int text_blocks;
    int aad_blocks;
    int hash_blocks;
    int lead;
    int text_offset;
    int length_offset;
    longint unsigned hash_addr;
    name = "AES-128-GCM";
    if (!have("gcm_key") || !have("gcm_iv") || !have("gcm_aad") || !have("gcm_pt") ||
        !have("gcm_ct") || !have("gcm_tag"))
      return;
    iv = kat["gcm_iv"];
    aad = kat["gcm_aad"];
    text = kat["gcm_pt"];
    text_blocks = (text.size() + 15) / 16;
    aad_blocks = (aad.size() + 15) / 16;
    hash_blocks = aad_blocks + text_blocks + 1;
    lead = (4 - hash_blocks % 4) % 4;
    hash_addr = TEXT_ADDR + 64'h1000;
    text_offset = 16 * (lead + aad_blocks);
    length_offset = text_offset + 16 * text_blocks;

    // Write J0 and its increments, the text after one zero block, and the GHASH input
    start_program();
    aes_key_setup(128, kat["gcm_key"], 1);
    for (int block = 0; block <= text_blocks; block++) begin
      counter = iv;
      for (int k = 0; k < 4; k++) counter.push_back(8'((block + 1) >> (8 * (3 - k))));
      poke(INPUT_ADDR + 16 * block, counter);
    end
    poke(TEXT_ADDR, zeros(16));
    poke(TEXT_ADDR + 16, text);
    poke(hash_addr, zeros(16 * (lead + aad_blocks)));
    poke(hash_addr + 16 * lead, aad);
    length_block = zeros(16);
    for (int k = 0; k < 8; k++) begin
      length_block[7-k] = 8'((64'(aad.size()) * 8) >> (8 * k));
      length_block[15-k] = 8'((64'(text.size()) * 8) >> (8 * k));
    end
    poke(hash_addr + longint'(length_offset), length_block);

    // Find H and the key stream, then the ciphertext
    aes_key_schedule(128, 1);
    vmv_v_i(12, 0);
    aes_encrypt_rounds(10, 12, 1);
    void'(set_vl(4 * (text_blocks + 1), 32, 2));
    load(32, 16, INPUT_ADDR);
    aes_encrypt_rounds(10, 16, 1);
    load(32, 20, TEXT_ADDR);
    vv(F6_VXOR, 20, 20, 16);
    vi(F6_VSLIDEDOWN, 24, 20, 4);
    void'(set_vl(4 * text_blocks, 32, 2));
    store(32, 24, OUTPUT_ADDR);
    store(32, 24, hash_addr + longint'(text_offset));

    // Raise H to the powers 2 to 4 and lay out {H^4 x4} and {H^4, H^3, H^2, H}
    void'(set_vl(4, 32, 0));
    for (int power = 2; power <= 4; power++) begin
      vmv_v_v(11 + power, 10 + power);
      crypto(F6_VAES_VV, 11 + power, 12, VS1_GMUL);
    end
    word_index(0, 32, '{0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3});
    vv(F6_VRGATHER, 28, 15, 0);
    void'(set_vl(4, 32, 0));
    vmv_v_v(29, 15);
    for (int group = 1; group < 4; group++) begin
      void'(set_vl(4 * (group + 1), 32, 0));
      vi(F6_VSLIDEUP, 29, 15 - group, 4 * group);
    end

    // Hash four streams, then fold them and add E(K, J0)
    vmv_v_i(30, 0);
    for (int chunk = 0; chunk < (lead + hash_blocks) / 4; chunk++) begin
      load(32, 31, hash_addr + 64 * chunk);
      crypto(F6_VGHSH, 30, (chunk == (lead + hash_blocks) / 4 - 1) ? 29 : 28, 31);
    end
    vi(F6_VSLIDEDOWN, 2, 30, 8);
    vv(F6_VXOR, 30, 30, 2);
    vi(F6_VSLIDEDOWN, 2, 30, 4);
    vv(F6_VXOR, 30, 30, 2);
    void'(set_vl(4, 32, 0));
    vv(F6_VXOR, 30, 30, 20);
    store(32, 30, OUTPUT_ADDR + 64'h1000);

    // Hash block by block, the length block with vxor and vgmul
    vmv_v_i(30, 0);
    for (int block = 0; block < hash_blocks; block++) begin
      load(32, 31, hash_addr + longint'(16 * lead) + longint'(16 * block));
      if (block < hash_blocks - 1) begin
        crypto(F6_VGHSH, 30, 12, 31);
      end else begin
        vv(F6_VXOR, 30, 30, 31);
        crypto(F6_VAES_VV, 30, 12, VS1_GMUL);
      end
    end
    vv(F6_VXOR, 30, 30, 20);
    store(32, 30, OUTPUT_ADDR + 64'h1010);
    if (!run_program(name)) return;
    compare({name, " ciphertext"}, peek(OUTPUT_ADDR, text.size()), kat["gcm_ct"]);
    compare({name, " tag, four streams"}, peek(OUTPUT_ADDR + 64'h1000, 16), kat["gcm_tag"]);
    compare({name, " tag, block by block"}, peek(OUTPUT_ADDR + 64'h1010, 16), kat["gcm_tag"]);
  endtask

  task automatic run(input string kat_dir);
    string files[6];
    string hashes[3];
    int key_bits[3];
    int count;
    passed = 0;
    failed = 0;
    files = '{"aes", "sha256", "sha512", "sm3", "sm4", "gcm"};
    hashes = '{"sha256", "sha512", "sm3"};
    key_bits = '{128, 192, 256};
    $display("ref_crypto: known-answer programs from %s", kat_dir);
    foreach (files[index]) void'(load_kat({kat_dir, "/", files[index], ".txt"}));

    foreach (key_bits[index]) begin
      aes_ecb(key_bits[index], 0, 1);
      aes_ecb(key_bits[index], 1, 1);
      aes_ecb(key_bits[index], 0, 0);
      aes_ecb(key_bits[index], 1, 0);
      for (int lmul_log2 = 0; lmul_log2 <= 3; lmul_log2++) aes_ctr(key_bits[index], lmul_log2);
    end

    foreach (hashes[index]) begin
      if (!have({hashes[index], "_count"})) continue;
      count = int'(kat[{hashes[index], "_count"}][0]);
      for (int message = 0; message < count; message++) begin
        case (hashes[index])
          "sha256": sha2_message(32, message);
          "sha512": sha2_message(64, message);
          default: sm3_message(message);
        endcase
      end
    end

    sm4_encrypt();
    sm4_decrypt();
    aes_gcm();
    $display("ref_crypto: known-answer programs %0d passed, %0d failed", passed, failed);
  endtask

endmodule
