// Vector crypto top-level tests, included in tb_top

  localparam logic [6:0] OpcodeVe = 7'b1110111;
  localparam longint unsigned CryptoPage = DataBase + 5 * 4096;
  localparam longint unsigned CryptoFaultPage = DataBase + 16 * 4096;
  localparam longint unsigned CryptoStorePage = DataBase + 24 * 4096;

  // Known-answer programs of the crypto model test, replayed through the core
  ref_crypto_kat_tb u_kat ();

  // Instruction builders
  function automatic logic [31:0] enc_opve(logic [5:0] funct6, logic vm, int unsigned vs2,
                                           int unsigned field1, int unsigned vd,
                                           logic [2:0] funct3 = OpMvv);
    return {funct6, vm, 5'(vs2), 5'(field1), funct3, 5'(vd), OpcodeVe};
  endfunction

  // Element-group form such as "vaesem.vs", "vsha2ch.vv" or "vaeskf1.vi". The third operand is
  // vs1 for the .vv forms with two vector sources and the round number for the .vi forms.
  function automatic tb_insn_t vcrypto(string mnemonic, int unsigned vd, int unsigned vs2,
                                       int unsigned field1 = 0, bit masked = 1'b0);
    logic [5:0] funct6;
    int unsigned code;
    string text;
    code = field1;
    case (mnemonic)
      "vaesdm.vv": {funct6, code} = {6'b101000, 32'd0};
      "vaesdf.vv": {funct6, code} = {6'b101000, 32'd1};
      "vaesem.vv": {funct6, code} = {6'b101000, 32'd2};
      "vaesef.vv": {funct6, code} = {6'b101000, 32'd3};
      "vsm4r.vv": {funct6, code} = {6'b101000, 32'd16};
      "vgmul.vv": {funct6, code} = {6'b101000, 32'd17};
      "vaesdm.vs": {funct6, code} = {6'b101001, 32'd0};
      "vaesdf.vs": {funct6, code} = {6'b101001, 32'd1};
      "vaesem.vs": {funct6, code} = {6'b101001, 32'd2};
      "vaesef.vs": {funct6, code} = {6'b101001, 32'd3};
      "vaesz.vs": {funct6, code} = {6'b101001, 32'd7};
      "vsm4r.vs": {funct6, code} = {6'b101001, 32'd16};
      "vsm3me.vv": funct6 = 6'b100000;
      "vsm4k.vi": funct6 = 6'b100001;
      "vaeskf1.vi": funct6 = 6'b100010;
      "vaeskf2.vi": funct6 = 6'b101010;
      "vsm3c.vi": funct6 = 6'b101011;
      "vghsh.vv": funct6 = 6'b101100;
      "vsha2ms.vv": funct6 = 6'b101101;
      "vsha2ch.vv": funct6 = 6'b101110;
      "vsha2cl.vv": funct6 = 6'b101111;
      default: $fatal(1, "vcrypto: unknown mnemonic %s", mnemonic);
    endcase
    if (mnemonic.substr(mnemonic.len() - 2, mnemonic.len() - 1) == "vi") begin
      text = $sformatf("%s v%0d, v%0d, %0d", mnemonic, vd, vs2, field1);
    end else if (funct6 inside {6'b101000, 6'b101001}) begin
      text = $sformatf("%s v%0d, v%0d", mnemonic, vd, vs2);
    end else begin
      text = $sformatf("%s v%0d, v%0d, v%0d", mnemonic, vd, vs2, field1);
    end
    if (masked) text = {text, ", v0.t"};
    return make(enc_opve(funct6, !masked, vs2, code, vd), 0, 0, 0, text);
  endfunction

  // Every legal form with its operand count, for loops over the set
  string crypto_all_forms[21] = '{
    "vaesdm.vv", "vaesdf.vv", "vaesem.vv", "vaesef.vv", "vsm4r.vv", "vgmul.vv", "vaesdm.vs",
    "vaesdf.vs", "vaesem.vs", "vaesef.vs", "vaesz.vs", "vsm4r.vs", "vsm3me.vv", "vsm4k.vi",
    "vaeskf1.vi", "vaeskf2.vi", "vsm3c.vi", "vghsh.vv", "vsha2ms.vv", "vsha2ch.vv", "vsha2cl.vv"
  };

  string crypto_vv_forms[6] = '{"vaesdm.vv", "vaesdf.vv", "vaesem.vv", "vaesef.vv", "vsm4r.vv",
                                "vgmul.vv"};
  string crypto_vs_forms[6] = '{"vaesdm.vs", "vaesdf.vs", "vaesem.vs", "vaesef.vs", "vaesz.vs",
                                "vsm4r.vs"};
  string crypto_sha2_forms[3] = '{"vsha2ms.vv", "vsha2ch.vv", "vsha2cl.vv"};

  function automatic bit crypto_is_sha2(string mnemonic);
    return mnemonic.substr(0, 4) == "vsha2";
  endfunction

  function automatic bit crypto_is_sm3(string mnemonic);
    return mnemonic.substr(0, 4) == "vsm3m" || mnemonic.substr(0, 4) == "vsm3c";
  endfunction

  // Pick operands for a form at a register-group size that keep it legal: vd, vs2 and vs1 in
  // three separate groups, and the scalar key of a .vs form below vd
  function automatic tb_insn_t crypto_legal_form(string mnemonic, int unsigned regs,
                                                 int unsigned round = 1);
    int unsigned vd;
    int unsigned vs2;
    int unsigned vs1;
    vd  = 8;
    vs2 = 16;
    vs1 = 24;
    if (regs == 8) begin
      vd  = 0;
      vs2 = 8;
      vs1 = 16;
    end
    if (mnemonic.substr(mnemonic.len() - 2, mnemonic.len() - 1) == "vs") vs2 = (regs == 8) ? 24 : 1;
    if (mnemonic.substr(mnemonic.len() - 2, mnemonic.len() - 1) == "vi") vs1 = round;
    return vcrypto(mnemonic, vd, vs2, vs1);
  endfunction

  // Fill a page with random words in both memories
  function automatic void preload_crypto_page(longint unsigned base, int unsigned pages = 1);
    for (int i = 0; i < 4096 * pages; i++) preload(base + i, 8'(gen.rnd(256)));
  endfunction

  // Load every register at e32 from the crypto page, so every source carries the EEW-32 tag
  function automatic void load_crypto_registers(ref tb_program_t stream);
    stream.push_back(gen.set_vtype(128, 32, 3));
    for (int group = 0; group < 4; group++) stream.push_back(vle(32, group * 8, CryptoPage + group * 512));
  endfunction

  // Push a reserved word after checking that the model finds it illegal at this shape
  function automatic void push_reserved(ref tb_program_t stream, input tb_insn_t entry,
                                        input int unsigned sew, input int lmul_log2,
                                        input int unsigned vl, input int unsigned vstart = 0);
    logic [63:0] vtype;
    vtype = 64'(vtypei(sew, lmul_log2));
    if (spw_ref_crypto_pkg::crypto_legal(entry.insn, vtype, vl, vstart)) begin
      mismatch($sformatf("test stream: '%s' at e%0d, LMUL 2^%0d, vl %0d, vstart %0d is legal",
                         entry.text, sew, lmul_log2, vl, vstart));
    end
    if (vstart != 0) stream.push_back(csr_op("csrrwi", CsrVstart, vstart));
    stream.push_back(entry);
    if (vstart != 0) stream.push_back(csr_op("csrrwi", CsrVstart, 0));
  endfunction

  // Known-answer programs
  bit kat_loaded = 1'b0;

  function automatic void load_known_answers();
    string kat_dir;
    string files[6] = '{"aes", "sha256", "sha512", "sm3", "sm4", "gcm"};
    if (kat_loaded) return;
    kat_loaded = 1'b1;
    u_kat.passed = 0;
    u_kat.failed = 0;
    if (!$value$plusargs("kat_dir=%s", kat_dir)) begin
      mismatch("+kat_dir is not given, so the generator's known answers cannot be compared");
      return;
    end
    foreach (files[i]) void'(u_kat.load_kat({kat_dir, "/", files[i], ".txt"}));
    if (u_kat.failed != 0) mismatch($sformatf("known-answer files missing or unreadable in %s", kat_dir));
  endfunction

  // Run one known-answer program of the model test through the core. The model test runs it
  // first on its own model and compares with the generator's files, then this task issues the
  // same words to the block against tb_top's model, and last the model test compares the
  // block's memory with the generator's files.
  typedef enum int {
    KatAesEcb,
    KatAesCtr,
    KatSha256,
    KatSha512,
    KatSm3,
    KatSm4Encrypt,
    KatSm4Decrypt,
    KatGcm
  } kat_kind_e;

  task automatic run_kat_program(kat_kind_e kind, int first = 0, int second = 0, int third = 0);
    tb_program_t stream;
    byte unsigned start_memory[longint unsigned];
    byte unsigned final_memory[longint unsigned];
    byte unsigned block_memory[longint unsigned];
    int passed_before;
    int failed_before;
    load_known_answers();

    // Capture the program from the model test
    passed_before = u_kat.passed;
    failed_before = u_kat.failed;
    u_kat.captured_words.delete();
    u_kat.capture_mode = 1'b1;
    run_kat_task(kind, first, second, third);
    u_kat.capture_mode = 1'b0;
    if (u_kat.failed != failed_before || u_kat.passed == passed_before
        || u_kat.captured_words.size() == 0) begin
      mismatch($sformatf("known-answer program %s %0d %0d %0d did not pass on the model", kind.name(),
                         first, second, third));
      return;
    end

    // Issue it through the core from its own starting memory
    start_memory = u_kat.captured_memory;
    final_memory = u_kat.captured_final;
    foreach (start_memory[address]) preload(address, start_memory[address]);
    add_prologue(stream);
    foreach (u_kat.captured_words[i]) begin
      stream.push_back(raw(u_kat.captured_words[i].insn, u_kat.captured_words[i].rs1));
    end
    add_dump(stream);
    $display("  %s %0d %0d %0d: %0d words", kind.name(), first, second, third, stream.size());
    run_program(stream);

    // Compare the block's memory with the generator's files
    foreach (final_memory[address]) block_memory[address] = dut_byte_at(address);
    passed_before = u_kat.passed;
    failed_before = u_kat.failed;
    u_kat.replay_memory = block_memory;
    u_kat.replay_mode = 1'b1;
    run_kat_task(kind, first, second, third);
    u_kat.replay_mode = 1'b0;
    if (u_kat.failed != failed_before || u_kat.passed == passed_before) begin
      mismatch($sformatf("known-answer program %s %0d %0d %0d: the block's output differs from the generator's",
                         kind.name(), first, second, third));
    end
  endtask

  task automatic run_kat_task(kat_kind_e kind, int first, int second, int third);
    case (kind)
      KatAesEcb: u_kat.aes_ecb(first, second[0], third[0]);
      KatAesCtr: u_kat.aes_ctr(first, second);
      KatSha256: u_kat.sha2_message(32, first);
      KatSha512: u_kat.sha2_message(64, first);
      KatSm3: u_kat.sm3_message(first);
      KatSm4Encrypt: u_kat.sm4_encrypt();
      KatSm4Decrypt: u_kat.sm4_decrypt();
      default: u_kat.aes_gcm();
    endcase
  endtask

  // Count the messages of one hash in its known-answer file
  function automatic int kat_count(string name);
    if (!u_kat.kat.exists({name, "_count"})) begin
      mismatch($sformatf("known answer %s_count is missing", name));
      return 0;
    end
    return int'(u_kat.kat[{name, "_count"}][0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Known-answer tests
  // ---------------------------------------------------------------------------

  // Known-answer programs wait in a queue and run from one call, because every call of
  // run_kat_program is inlined with both model runs and made the test group's C++ very large
  typedef struct {
    kat_kind_e kind;
    int first;
    int second;
    int third;
  } kat_job_t;

  kat_job_t kat_jobs[$];

  function automatic void add_kat_job(kat_kind_e kind, int first = 0, int second = 0,
                                      int third = 0);
    kat_job_t job;
    job.kind = kind;
    job.first = first;
    job.second = second;
    job.third = third;
    kat_jobs.push_back(job);
  endfunction

  task automatic run_kat_jobs();
    foreach (kat_jobs[i]) begin
      run_kat_program(kat_jobs[i].kind, kat_jobs[i].first, kat_jobs[i].second, kat_jobs[i].third);
    end
    kat_jobs.delete();
  endtask

  function automatic void test_crypto_kat_aes();
    int key_bits[3] = '{128, 192, 256};
    $display("  AES-128/192/256 encryption and decryption in .vv and .vs, counter mode at LMUL 1 to 8");
    foreach (key_bits[k]) begin
      for (int decrypt = 0; decrypt < 2; decrypt++) begin
        for (int scalar = 0; scalar < 2; scalar++) add_kat_job(KatAesEcb, key_bits[k], decrypt, scalar);
      end
      for (int lmul = 0; lmul <= 3; lmul++) add_kat_job(KatAesCtr, key_bits[k], lmul);
    end
  endfunction

  function automatic void test_crypto_kat_hash(string name);
    int count;
    $display("  %s of every generated message", name);
    load_known_answers();
    count = kat_count(name);
    if (count == 0) mismatch($sformatf("no %s message to run", name));
    for (int message = 0; message < count; message++) begin
      case (name)
        "sha256": add_kat_job(KatSha256, message);
        "sha512": add_kat_job(KatSha512, message);
        default: add_kat_job(KatSm3, message);
      endcase
    end
  endfunction

  function automatic void test_crypto_kat_sm4();
    $display("  SM4 key expansion with vsm4k, encryption with vsm4r.vs and decryption with vsm4r.vv");
    add_kat_job(KatSm4Encrypt);
    add_kat_job(KatSm4Decrypt);
  endfunction

  task automatic test_crypto_kat_gcm();
    $display("  AES-128-GCM ciphertext and tag with vghsh and vgmul");
    setup_random_env();
    add_kat_job(KatGcm);
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------

  // A key loaded by vl1re8.v and used by vaesz.vs in the next issue cycle at e32 m4
  task automatic test_dr19_crypto_key_load();
    tb_program_t stream;
    $display("  vl1re8.v v2 then vaesz.vs v8, v2 in the next cycle at e32 m4, also with slow memory");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 32, 2));
    for (int i = 0; i < 4; i++) begin
      stream.push_back(vlre(1, 8, 2, CryptoPage + i * 64));
      stream.push_back(vcrypto("vaesz.vs", 8, 2));
      stream.push_back(vlre(1, 8, 3, CryptoPage + 4096 + i * 64));
      stream.push_back(vcrypto("vaesem.vs", 8, 3));
      stream.push_back(vcrypto("vsm4r.vs", 12, 2));
    end
    stream.push_back(vse(32, 8, CryptoStorePage));
    add_dump(stream);
    run_program(stream);

    // Same order with random latency, where the load may still be in flight
    stream.delete();
    setup_random_env();
    u_core.set_issue_gaps(0);
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(vlre(1, 8, 2, CryptoPage + 256));
    stream.push_back(vcrypto("vaesz.vs", 8, 2));
    stream.push_back(vse(32, 8, CryptoStorePage + 256));
    add_dump(stream);
    run_program(stream);
  endtask

  // Scalar keys in a register that is not aligned to LMUL
  task automatic test_dr20_crypto_key_unaligned();
    tb_program_t stream;
    $display("  vaesem.vs v16, v1 and other .vs forms with an unaligned key at LMUL 4 and 8");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    for (int lmul = 2; lmul <= 3; lmul++) begin
      stream.push_back(gen.set_vtype(gen.vlmax_of(32, lmul), 32, lmul));
      stream.push_back(vcrypto("vaesem.vs", 16, 1));
      stream.push_back(vcrypto("vaesdm.vs", 16, 3));
      stream.push_back(vcrypto("vaesz.vs", 16, 5));
      stream.push_back(vcrypto("vaesef.vs", 16, 7));
      stream.push_back(vcrypto("vsm4r.vs", 16, 9));
      stream.push_back(vcrypto("vaesdf.vs", 16, 31));
      stream.push_back(vse(32, 16, CryptoStorePage + lmul * 2048));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // Every element-group form at LMUL 8
  task automatic test_crypto_lmul8();
    tb_program_t stream;
    $display("  every element-group form at LMUL 8, SHA-2 also at e64");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    foreach (crypto_all_forms[i]) begin
      int unsigned avl;
      avl = crypto_is_sm3(crypto_all_forms[i]) ? 128 : 124;
      stream.push_back(gen.set_vtype(avl, 32, 3));
      stream.push_back(crypto_legal_form(crypto_all_forms[i], 8, 2 + i % 7));
      if (crypto_is_sha2(crypto_all_forms[i])) begin
        stream.push_back(gen.set_vtype(64, 64, 3));
        stream.push_back(crypto_legal_form(crypto_all_forms[i], 8));
      end
    end
    stream.push_back(vse(32, 0, CryptoStorePage));
    add_dump(stream);
    run_program(stream);
  endtask

  // Fractional LMUL at e32, where a register group holds two AES groups or one SM3 group
  task automatic test_crypto_fractional();
    tb_program_t stream;
    $display("  every element-group form at e32 mf2");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    foreach (crypto_all_forms[i]) begin
      stream.push_back(gen.set_vtype(8, 32, -1));
      stream.push_back(crypto_legal_form(crypto_all_forms[i], 1, 1 + i % 9));
      stream.push_back(gen.set_vtype(crypto_is_sm3(crypto_all_forms[i]) ? 8 : 4, 32, -1));
      stream.push_back(vcrypto(crypto_all_forms[i], 4, crypto_is_sm3(crypto_all_forms[i]) ? 5 : 6,
                               crypto_is_sha2(crypto_all_forms[i]) ? 7 : 3));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // vd equal to a source in each .vv form that allows it
  task automatic test_crypto_vd_source();
    tb_program_t stream;
    $display("  vd equal to vs2 or vs1 in every .vv and .vi form that allows it, at LMUL 1 and 2");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    for (int lmul = 0; lmul <= 1; lmul++) begin
      stream.push_back(gen.set_vtype(gen.vlmax_of(32, lmul), 32, lmul));
      foreach (crypto_vv_forms[i]) stream.push_back(vcrypto(crypto_vv_forms[i], 8, 8));
      stream.push_back(vcrypto("vghsh.vv", 10, 10, 12));
      stream.push_back(vcrypto("vghsh.vv", 14, 16, 14));
      stream.push_back(vcrypto("vghsh.vv", 18, 18, 18));
      stream.push_back(vcrypto("vaeskf1.vi", 20, 20, 3));
      stream.push_back(vcrypto("vaeskf2.vi", 22, 22, 4));
      stream.push_back(vcrypto("vsm4k.vi", 24, 24, 5));
      stream.push_back(gen.set_vtype(gen.vlmax_of(32, lmul), 32, lmul));
      stream.push_back(vcrypto("vsm3me.vv", 26, 28, 26));
      stream.push_back(vse(32, 8, CryptoStorePage + lmul * 1024));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // A .vs key last written at EEW 8, and keys written by other widths
  task automatic test_crypto_key_vle8();
    tb_program_t stream;
    $display("  .vs keys last written by vle8.v, vle16.v and vle64.v");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(vle(8, 1, CryptoPage + 1024));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(vle(16, 2, CryptoPage + 1088));
    stream.push_back(gen.set_vtype(8, 64, 0));
    stream.push_back(vle(64, 3, CryptoPage + 1152));
    stream.push_back(gen.set_vtype(32, 32, 1));
    stream.push_back(vcrypto("vaesem.vs", 16, 1));
    stream.push_back(vcrypto("vaesz.vs", 16, 2));
    stream.push_back(vcrypto("vsm4r.vs", 16, 3));
    stream.push_back(gen.set_vtype(16, 8, 0));
    stream.push_back(vle(8, 4, CryptoPage + 1216));
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vcrypto("vaesdf.vs", 8, 4));
    stream.push_back(vse(32, 16, CryptoStorePage));
    add_dump(stream);
    run_program(stream);
  endtask

  // Round numbers outside the defined range, which the specification maps and does not reserve
  task automatic test_crypto_round_range();
    tb_program_t stream;
    int unsigned rounds[8] = '{0, 1, 10, 11, 14, 15, 16, 31};
    $display("  vaeskf1, vaeskf2, vsm3c and vsm4k at round numbers 0, 1, 10, 11, 14, 15, 16, 31");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    stream.push_back(gen.set_vtype(32, 32, 1));
    foreach (rounds[i]) begin
      stream.push_back(vcrypto("vaeskf1.vi", 2 * (i % 4), 16, rounds[i]));
      stream.push_back(vcrypto("vaeskf2.vi", 8, 18, rounds[i]));
      stream.push_back(vcrypto("vsm4k.vi", 10, 20, rounds[i]));
      stream.push_back(vcrypto("vsm3c.vi", 12, 22, rounds[i]));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // SHA-512 at e64 beside SHA-256 at e32 on neighbouring registers
  task automatic test_crypto_sha_mixed();
    tb_program_t stream;
    $display("  vsha2ms, vsha2ch and vsha2cl alternating between e64 and e32");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    for (int i = 0; i < 6; i++) begin
      stream.push_back(gen.set_vtype(8, 64, 1));
      stream.push_back(vcrypto("vsha2ms.vv", 2, 4, 6));
      stream.push_back(vcrypto("vsha2ch.vv", 8, 10, 2));
      stream.push_back(vcrypto("vsha2cl.vv", 10, 8, 2));
      stream.push_back(gen.set_vtype(16, 32, 0));
      stream.push_back(vcrypto("vsha2ms.vv", 3, 5, 7));
      stream.push_back(vcrypto("vsha2ch.vv", 12, 13, 3));
      stream.push_back(vcrypto("vsha2cl.vv", 13, 12, 3));
    end
    stream.push_back(gen.set_vtype(32, 64, 2));
    stream.push_back(vse(64, 8, CryptoStorePage));
    add_dump(stream);
    run_program(stream);
  endtask

  // vl = 0 writes nothing, at every form
  task automatic test_crypto_vl0();
    tb_program_t stream;
    $display("  every element-group form at vl = 0, also with vstart at 4");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    stream.push_back(gen.set_vtype(0, 32, 0));
    foreach (crypto_all_forms[i]) stream.push_back(crypto_legal_form(crypto_all_forms[i], 1));
    stream.push_back(csr_op("csrrwi", CsrVstart, 4));
    stream.push_back(vcrypto("vaesem.vs", 8, 1));
    stream.push_back(csr_read(CsrVstart));
    stream.push_back(gen.set_vtype(0, 64, 0));
    stream.push_back(vcrypto("vsha2ch.vv", 8, 16, 24));
    add_dump(stream);
    run_program(stream);
  endtask

  // Nonzero vstart at a multiple of EGS, after a trap on a neighbouring load and set directly
  task automatic test_crypto_vstart();
    tb_program_t stream;
    $display("  crypto instructions behind a trapping vle32, and resumed at vstart 4 to 120");
    setup_random_env();
    preload_crypto_page(CryptoPage, 2);
    preload_crypto_page(CryptoFaultPage - 4096, 3);
    add_prologue(stream);
    load_crypto_registers(stream);

    // Trap at element 16 of a load between a producer and its consumers
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(vcrypto("vaesem.vs", 8, 1));
    stream.push_back(vle(32, 16, CryptoFaultPage - 64));
    stream.push_back(vcrypto("vaesef.vv", 16, 8));
    stream.push_back(vcrypto("vghsh.vv", 24, 16, 8));

    // Start each instruction part way
    foreach (crypto_all_forms[i]) begin
      int unsigned egs;
      egs = crypto_is_sm3(crypto_all_forms[i]) ? 8 : 4;
      stream.push_back(gen.set_vtype(128, 32, 3));
      stream.push_back(csr_op("csrrw", CsrVstart, egs * (1 + gen.rnd(120 / egs))));
      stream.push_back(crypto_legal_form(crypto_all_forms[i], 8, 1 + i % 7));
    end
    stream.push_back(gen.set_vtype(64, 64, 3));
    stream.push_back(csr_op("csrrwi", CsrVstart, 8));
    stream.push_back(vcrypto("vsha2cl.vv", 0, 8, 16));
    stream.push_back(csr_read(CsrVstart));
    add_dump(stream);
    u_tlb.set_fault(CryptoFaultPage >> PAGE_BITS, 1);
    run_program(stream);
  endtask

  // A trap with crypto instructions in the window behind it, which are discarded and issued again
  task automatic test_crypto_trap_window();
    tb_program_t stream;
    $display("  access faults with up to thirty crypto instructions in flight behind them");
    setup_random_env();
    u_core.set_issue_gaps(0);
    preload_crypto_page(CryptoPage, 2);
    preload_crypto_page(CryptoFaultPage, 5);
    add_prologue(stream);
    load_crypto_registers(stream);
    for (int burst = 0; burst < 4; burst++) begin
      stream.push_back(gen.set_vtype(32, 32, 1));
      stream.push_back(vle(32, 4, CryptoFaultPage + burst * 4096 + 4096 - 48));
      for (int i = 0; i < 8; i++) begin
        stream.push_back(vcrypto("vaesem.vs", 8, 4));
        stream.push_back(vcrypto("vghsh.vv", 10, 8, 4));
        stream.push_back(vcrypto("vsm3c.vi", 12, 8, i));
      end
      stream.push_back(vse(32, 10, CryptoStorePage + burst * 256));
    end
    add_dump(stream);
    for (int page = 1; page <= 4; page++) u_tlb.set_fault((CryptoFaultPage >> PAGE_BITS) + page, 2 - page % 2);
    run_program(stream);
  endtask

  // Reset while the crypto unit writes, then a clean stream from reset
  task automatic test_crypto_reset_mid();
    tb_program_t first;
    tb_program_t second;
    int unsigned waited;
    $display("  reset while a crypto instruction writes its destination, then a clean crypto stream");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(first);
    load_crypto_registers(first);
    first.push_back(gen.set_vtype(128, 32, 3));
    for (int i = 0; i < 20; i++) first.push_back(vcrypto(i % 2 ? "vaesem.vs" : "vghsh.vv", 8, 16, 24));
    u_core.load(first);
    repeat (gen.rnd(64)) @(negedge clk);
    waited = 0;
    while (!u_vpu.lane_xln_wr_valid && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!u_vpu.lane_xln_wr_valid) mismatch("no crypto write seen before the reset");
    repeat (gen.rnd(4)) @(negedge clk);
    $display("  reset at cycle %0d after %0d reports", cycle, u_core.report_count);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model.reset();
    model_mem.copy_from(u_mem.store);
    forget_registers();
    add_prologue(second);
    load_crypto_registers(second);
    second.push_back(gen.set_vtype(64, 32, 2));
    second.push_back(vcrypto("vaesem.vs", 8, 16));
    second.push_back(vcrypto("vsm4r.vv", 8, 16));
    second.push_back(vcrypto("vghsh.vv", 12, 16, 24));
    add_dump(second);
    second = shaped(second);
    u_core.load(second);
    u_core.set_issue_in_reset(1'b1);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    u_core.set_issue_in_reset(1'b0);
    wait_program(second.size());
    drain();
    compare_registers();
    compare_memory();
    check_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // Reserved cases, one test each
  // ---------------------------------------------------------------------------

  task automatic test_crypto_illegal(string which);
    tb_program_t stream;
    int unsigned widths[3] = '{8, 16, 64};
    $display("  reserved case %s raises illegal instruction, legal crypto work around it", which);
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vcrypto("vaesem.vs", 8, 1));
    case (which)
      "vm0": begin
        foreach (crypto_all_forms[i]) begin
          push_reserved(stream, vcrypto(crypto_all_forms[i], 8, crypto_is_sha2(crypto_all_forms[i]) ? 16 : 1,
                                        crypto_is_sha2(crypto_all_forms[i]) ? 24 : 2, 1'b1), 32, 0, 16);
        end
      end
      "sew": begin
        foreach (crypto_all_forms[i]) begin
          if (crypto_is_sha2(crypto_all_forms[i])) continue;
          foreach (widths[w]) begin
            stream.push_back(gen.set_vtype(512 / widths[w], widths[w], 0));
            push_reserved(stream, crypto_legal_form(crypto_all_forms[i], 1, 2), widths[w], 0,
                          512 / widths[w]);
          end
        end
      end
      "sha_sew": begin
        foreach (crypto_sha2_forms[i]) begin
          string form;
          form = crypto_sha2_forms[i];
          stream.push_back(gen.set_vtype(64, 8, 0));
          push_reserved(stream, vcrypto(form, 8, 16, 24), 8, 0, 64);
          stream.push_back(gen.set_vtype(32, 16, 0));
          push_reserved(stream, vcrypto(form, 8, 16, 24), 16, 0, 32);
        end
      end
      "vl_egs": begin
        foreach (crypto_all_forms[i]) begin
          int unsigned vl;
          vl = crypto_is_sm3(crypto_all_forms[i]) ? 12 : 6 + 4 * (i % 2);
          stream.push_back(gen.set_vtype(vl, 32, 0));
          push_reserved(stream, crypto_legal_form(crypto_all_forms[i], 1, 2), 32, 0, vl);
        end
        stream.push_back(gen.set_vtype(7, 64, 0));
        push_reserved(stream, vcrypto("vsha2ch.vv", 8, 16, 24), 64, 0, 7);
      end
      "vstart_egs": begin
        foreach (crypto_all_forms[i]) begin
          int unsigned vstart;
          vstart = crypto_is_sm3(crypto_all_forms[i]) ? 4 : 1 + i % 3;
          push_reserved(stream, crypto_legal_form(crypto_all_forms[i], 1, 2), 32, 0, 16, vstart);
        end
      end
      "vs_overlap": begin
        foreach (crypto_vs_forms[i]) begin
          stream.push_back(gen.set_vtype(16, 32, 0));
          push_reserved(stream, vcrypto(crypto_vs_forms[i], 8, 8), 32, 0, 16);
          stream.push_back(gen.set_vtype(64, 32, 2));
          push_reserved(stream, vcrypto(crypto_vs_forms[i], 8, 8 + 1 + i % 3), 32, 2, 64);
          stream.push_back(gen.set_vtype(128, 32, 3));
          push_reserved(stream, vcrypto(crypto_vs_forms[i], 16, 23), 32, 3, 128);
        end
      end
      "sha2_overlap": begin
        foreach (crypto_sha2_forms[i]) begin
          string form;
          form = crypto_sha2_forms[i];
          stream.push_back(gen.set_vtype(16, 32, 0));
          push_reserved(stream, vcrypto(form, 8, 8, 16), 32, 0, 16);
          push_reserved(stream, vcrypto(form, 8, 16, 8), 32, 0, 16);
          stream.push_back(gen.set_vtype(16, 64, 1));
          push_reserved(stream, vcrypto(form, 8, 8, 16), 64, 1, 16);
          push_reserved(stream, vcrypto(form, 8, 16, 8), 64, 1, 16);
          stream.push_back(gen.set_vtype(64, 32, 2));
          push_reserved(stream, vcrypto(form, 8, 16, 8), 32, 2, 64);
        end
      end
      "sm3_overlap": begin
        stream.push_back(gen.set_vtype(16, 32, 0));
        push_reserved(stream, vcrypto("vsm3me.vv", 8, 8, 16), 32, 0, 16);
        push_reserved(stream, vcrypto("vsm3c.vi", 8, 8, 3), 32, 0, 16);
        stream.push_back(gen.set_vtype(64, 32, 2));
        push_reserved(stream, vcrypto("vsm3me.vv", 8, 8, 16), 32, 2, 64);
        push_reserved(stream, vcrypto("vsm3c.vi", 16, 16, 3), 32, 2, 64);
      end
      default: begin
        int unsigned unused_funct6[6] = '{6'b100011, 6'b100100, 6'b100111, 6'b110000, 6'b111000,
                                          6'b111111};
        int unsigned unused_vs1[7] = '{4, 5, 6, 8, 15, 18, 31};
        foreach (unused_funct6[i]) push_reserved(stream, raw(enc_opve(6'(unused_funct6[i]), 1, 16, 24, 8)), 32, 0, 16);
        foreach (unused_vs1[i]) begin
          push_reserved(stream, raw(enc_opve(6'b101000, 1, 16, unused_vs1[i], 8)), 32, 0, 16);
          push_reserved(stream, raw(enc_opve(6'b101001, 1, 1, unused_vs1[i], 8)), 32, 0, 16);
        end
        push_reserved(stream, raw(enc_opve(6'b101000, 1, 16, 7, 8)), 32, 0, 16);
        push_reserved(stream, raw(enc_opve(6'b101001, 1, 1, 17, 8)), 32, 0, 16);
        for (int funct3 = 0; funct3 < 8; funct3++) begin
          if (funct3 == 2) continue;
          push_reserved(stream, raw(enc_opve(6'b101001, 1, 1, 2, 8, 3'(funct3))), 32, 0, 16);
        end
      end
    endcase
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vcrypto("vaesef.vs", 8, 1));
    stream.push_back(vse(32, 8, CryptoStorePage));
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Register group sweep, misaligned groups and Zvkt
  // ---------------------------------------------------------------------------

  localparam longint unsigned CryptoResultBase = 64'h0000_0000_6000_0000;
  localparam longint unsigned ZvktMaskPage = DataBase + 8 * 4096;
  localparam longint unsigned ZvktIndexPage = DataBase + 9 * 4096;
  localparam longint unsigned ZvktLoadPage = DataBase + 10 * 4096;

  // Element-group operations taken at the issue port as OP-VE words and reported done
  bit opve_done[int];
  logic [31:0] opve_issued[int];

  always @(posedge clk) begin
    if (rst_n && issue_valid && issue_ready) begin
      if (issue.insn[6:0] == OpcodeVe) opve_issued[int'(issue.tag)] = issue.insn;
      else opve_issued.delete(int'(issue.tag));
    end
    if (rst_n && report_valid && report_ready && opve_issued.exists(int'(report.tag))) begin
      spw_ref_crypto_pkg::crypto_dec_t decoded;
      decoded = spw_ref_crypto_pkg::crypto_decode(opve_issued[int'(report.tag)]);
      if (report.status == RPT_DONE && decoded.valid) opve_done[int'(decoded.op)] = 1'b1;
      opve_issued.delete(int'(report.tag));
    end
  end

  // Check that every form went through the issue port and was executed
  function automatic void check_opve_done();
    foreach (crypto_all_forms[i]) begin
      spw_ref_crypto_pkg::crypto_dec_t decoded;
      decoded = spw_ref_crypto_pkg::crypto_decode(crypto_legal_form(crypto_all_forms[i], 1).insn);
      if (!decoded.valid) begin
        mismatch($sformatf("%s does not decode as an element-group instruction",
                           crypto_all_forms[i]));
      end else if (!opve_done.exists(int'(decoded.op))) begin
        mismatch($sformatf("%s was never taken at the issue port as opcode %07b and reported done",
                           crypto_all_forms[i], OpcodeVe));
      end
    end
  endfunction

  // Push one form at one shape, then store its whole destination group
  function automatic void add_sweep_case(ref tb_program_t stream, input string form,
                                         input int unsigned sew, input int lmul_log2,
                                         input int unsigned vl, input int unsigned round,
                                         ref longint unsigned result);
    tb_insn_t entry;
    int unsigned regs;
    regs = (lmul_log2 > 0) ? 1 << lmul_log2 : 1;
    entry = crypto_legal_form(form, regs, round);
    if (!spw_ref_crypto_pkg::crypto_legal(entry.insn, 64'(vtypei(sew, lmul_log2)), vl, 0)) begin
      mismatch($sformatf("test stream: '%s' at e%0d, LMUL 2^%0d, vl %0d is not legal", entry.text,
                         sew, lmul_log2, vl));
    end
    stream.push_back(gen.set_vtype(vl, sew, lmul_log2));
    stream.push_back(entry);
    stream.push_back(vsr(regs, int'(entry.insn[11:7]), result));
    result += regs * VLENB;
  endfunction

  // Every form at VLMAX and at a shorter vl drawn in whole element groups
  function automatic void add_sweep_form(ref tb_program_t stream, input string form,
                                         input int unsigned sew, input int lmul_log2,
                                         input int unsigned round, ref longint unsigned result);
    int unsigned vlmax;
    int unsigned egs;
    vlmax = gen.vlmax_of(sew, lmul_log2);
    egs = crypto_is_sm3(form) ? 8 : 4;
    add_sweep_case(stream, form, sew, lmul_log2, vlmax, round, result);
    if (vlmax > egs) begin
      add_sweep_case(stream, form, sew, lmul_log2, egs * (1 + gen.rnd(vlmax / egs - 1)), round,
                     result);
    end
  endfunction

  task automatic test_crypto_lmul_sweep();
    tb_program_t stream;
    int lmuls[5] = '{-1, 0, 1, 2, 3};
    longint unsigned result;
    $display("  every element-group form at e32 LMUL 1/2 to 8, SHA-2 also at e64 LMUL 1 to 8,");
    $display("  each at VLMAX and at a shorter vl");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    opve_done.delete();
    result = CryptoResultBase;
    foreach (crypto_all_forms[i]) begin
      foreach (lmuls[l]) begin
        add_sweep_form(stream, crypto_all_forms[i], 32, lmuls[l], 1 + gen.rnd(10), result);
        if (crypto_is_sha2(crypto_all_forms[i]) && lmuls[l] >= 0) begin
          add_sweep_form(stream, crypto_all_forms[i], 64, lmuls[l], 0, result);
        end
      end
    end
    add_dump(stream);
    $display("  %0d instructions, %0d result bytes stored", stream.size(),
             result - CryptoResultBase);
    run_program(stream);
    check_opve_done();
  endtask

  // Bank writes and AXI requests while only reserved instructions run
  bit silent_probe = 1'b0;
  longint unsigned silent_bank_writes = 0;
  longint unsigned silent_axi_requests = 0;

  always @(posedge clk) begin
    if (rst_n && silent_probe) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (u_order.bank_write[lane][bank]) silent_bank_writes++;
        end
      end
      if (axi_req.ar_valid && axi_resp.ar_ready) silent_axi_requests++;
      if (axi_req.aw_valid && axi_resp.aw_ready) silent_axi_requests++;
    end
  end

  // Misaligned vd, vs2 and vs1 of one form at one shape
  function automatic int unsigned add_crypto_misaligned(ref tb_program_t stream,
                                                        input string form, input int unsigned sew,
                                                        input int lmul_log2);
    spw_ref_crypto_pkg::crypto_dec_t decoded;
    tb_insn_t base;
    int unsigned regs;
    int unsigned vl;
    int unsigned vd;
    int unsigned vs2;
    int unsigned vs1;
    int unsigned count;
    regs = 1 << lmul_log2;
    vl = gen.vlmax_of(sew, lmul_log2);
    base = crypto_legal_form(form, regs, 1);
    decoded = spw_ref_crypto_pkg::crypto_decode(base.insn);
    vd = int'(decoded.vd);
    vs2 = int'(decoded.vs2);
    vs1 = int'(base.insn[19:15]);
    count = 0;
    stream.push_back(gen.set_vtype(vl, sew, lmul_log2));

    // Misalign vd
    push_reserved(stream, vcrypto(form, vd + 1 + gen.rnd(regs - 1), vs2, vs1), sew, lmul_log2, vl);
    count++;

    // Misalign vs2 where it is a register group
    if (!decoded.scalar) begin
      push_reserved(stream, vcrypto(form, vd, vs2 + 1 + gen.rnd(regs - 1), vs1), sew, lmul_log2,
                    vl);
      count++;
    end

    // Misalign vs1 where it names a register group
    if (decoded.vs1_reg) begin
      push_reserved(stream, vcrypto(form, vd, vs2, vs1 + 1 + gen.rnd(regs - 1)), sew, lmul_log2,
                    vl);
      count++;
    end
    return count;
  endfunction

  // Run reserved words alone and check that they trapped and wrote nothing
  task automatic run_silent(tb_program_t stream, int unsigned expected_traps);
    longint unsigned traps_before;
    traps_before = u_core.trap_count;
    silent_bank_writes = 0;
    silent_axi_requests = 0;
    silent_probe = 1'b1;
    run_program(stream, 1'b0);
    repeat (50) @(negedge clk);
    silent_probe = 1'b0;
    $display("  %0d illegal reports, %0d bank writes, %0d AXI requests",
             u_core.trap_count - traps_before, silent_bank_writes, silent_axi_requests);
    if (u_core.trap_count - traps_before != expected_traps) begin
      mismatch($sformatf("%0d traps for %0d misaligned words", u_core.trap_count - traps_before,
                         expected_traps));
    end
    if (silent_bank_writes != 0) begin
      mismatch($sformatf("%0d bank writes after misaligned words", silent_bank_writes));
    end
    if (silent_axi_requests != 0) begin
      mismatch($sformatf("%0d AXI requests after misaligned words", silent_axi_requests));
    end
  endtask

  task automatic test_crypto_not_aligned();
    tb_program_t stream;
    int unsigned count;
    longint unsigned first_dump;
    longint unsigned last_dump;
    int unsigned changed;
    $display("  vd, vs2 and vs1 groups off their LMUL alignment in every form at LMUL 2, 4 and 8");
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    add_dump(stream);
    run_program(stream);
    repeat (100) @(negedge clk);
    first_dump = DumpBase + (dump_count - 1) * DumpBytes;

    // Try every form at e32, with every register tagged EEW 32
    stream.delete();
    count = 0;
    for (int lmul = 1; lmul <= 3; lmul++) begin
      foreach (crypto_all_forms[i]) begin
        count += add_crypto_misaligned(stream, crypto_all_forms[i], 32, lmul);
      end
    end
    run_silent(stream, count);

    // Try SHA-2 at e64 after loading the same bytes again at EEW 64
    stream.delete();
    stream.push_back(gen.set_vtype(64, 64, 3));
    for (int group = 0; group < 4; group++) begin
      stream.push_back(vle(64, group * 8, CryptoPage + group * 512));
    end
    run_program(stream, 1'b0);
    repeat (100) @(negedge clk);
    stream.delete();
    count = 0;
    for (int lmul = 1; lmul <= 3; lmul++) begin
      foreach (crypto_sha2_forms[i]) begin
        count += add_crypto_misaligned(stream, crypto_sha2_forms[i], 64, lmul);
      end
    end
    run_silent(stream, count);

    // Compare the registers with the dump taken before the misaligned words
    stream.delete();
    add_dump(stream);
    run_program(stream);
    last_dump = DumpBase + (dump_count - 1) * DumpBytes;
    changed = 0;
    for (int i = 0; i < 32 * VLENB; i++) begin
      if (dut_byte_at(first_dump + i) != dut_byte_at(last_dump + i)) changed++;
    end
    if (changed != 0) begin
      mismatch($sformatf("%0d register bytes changed across the misaligned words", changed));
    end

    // Run legal work afterwards
    stream.delete();
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(vcrypto("vaesem.vs", 8, 1));
    stream.push_back(vcrypto("vghsh.vv", 12, 16, 20));
    stream.push_back(vse(32, 8, CryptoStorePage));
    add_dump(stream);
    run_program(stream);
  endtask

  // Cycle record of one Zvkt run, relative to the stream's first issue
  bit zvkt_probe = 1'b0;
  longint unsigned zvkt_origin = 0;
  tag_t zvkt_first_tag = '0;
  string zvkt_events[$];

  always @(posedge clk) begin
    if (rst_n && zvkt_probe) begin
      longint unsigned at;
      if (issue_valid && issue_ready && zvkt_events.size() == 0) begin
        zvkt_origin = cycle;
        zvkt_first_tag = issue.tag;
      end
      at = cycle - zvkt_origin;
      if (issue_valid && issue_ready) begin
        zvkt_events.push_back($sformatf("%0d issue %08h", at, issue.insn));
      end
      if (zvkt_events.size() != 0) begin
        if (report_valid && report_ready) begin
          zvkt_events.push_back($sformatf("%0d report tag +%0d status %0d cause %0d vstart %0d",
                                          at, tag_t'(report.tag - zvkt_first_tag), report.status,
                                          report.cause, report.vstart));
          zvkt_events.push_back($sformatf("%0d result %0d", at, report.result_valid));
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            if (u_order.bank_write[lane][bank]) begin
              zvkt_events.push_back($sformatf("%0d write lane %0d bank %0d row %0d", at, lane, bank,
                                              u_order.bank_row[lane][bank]));
            end
          end
        end
        if (axi_req.ar_valid && axi_resp.ar_ready) begin
          zvkt_events.push_back($sformatf("%0d AR %h id %0d len %0d", at, axi_req.ar.addr,
                                          axi_req.ar.id, axi_req.ar.len));
        end
        if (axi_req.aw_valid && axi_resp.aw_ready) begin
          zvkt_events.push_back($sformatf("%0d AW %h id %0d len %0d", at, axi_req.aw.addr,
                                          axi_req.aw.id, axi_req.aw.len));
        end
        if (axi_req.w_valid && axi_resp.w_ready) zvkt_events.push_back($sformatf("%0d W", at));
      end
    end
  end

  // Stream of every listed instruction at fixed vtype, vl, mask, immediates and addresses. Only
  // the scalars of data operands change between runs. vl stays below VLMAX, so the tails also
  // hold data that differs.
  function automatic void add_zvkt_stream(ref tb_program_t stream, input logic [63:0] scalar[16]);
    string unary[6] = '{"vbrev", "vbrev8", "vrev8", "vclz", "vctz", "vcpop.v"};
    string binary[8] = '{"vadd", "vsub", "vand", "vor", "vxor", "vsll", "vsrl", "vsra"};

    // Element-group forms at e32 m2 and SHA-2 at e64
    stream.push_back(gen.set_vtype(24, 32, 1));
    foreach (crypto_vv_forms[i]) stream.push_back(vcrypto(crypto_vv_forms[i], 4, 6));
    foreach (crypto_vs_forms[i]) stream.push_back(vcrypto(crypto_vs_forms[i], 8, 2));
    stream.push_back(vcrypto("vaeskf1.vi", 10, 12, 3));
    stream.push_back(vcrypto("vaeskf2.vi", 10, 12, 7));
    stream.push_back(vcrypto("vsm4k.vi", 14, 12, 2));
    stream.push_back(vcrypto("vsm3me.vv", 16, 18, 20));
    stream.push_back(vcrypto("vsm3c.vi", 16, 18, 5));
    stream.push_back(vcrypto("vghsh.vv", 4, 6, 8));
    foreach (crypto_sha2_forms[i]) stream.push_back(vcrypto(crypto_sha2_forms[i], 16, 18, 20));
    stream.push_back(gen.set_vtype(12, 64, 1));
    foreach (crypto_sha2_forms[i]) stream.push_back(vcrypto(crypto_sha2_forms[i], 20, 22, 24));

    // Zvbc at e64
    stream.push_back(zvb_op("vclmul", "vv", 22, 4, 6));
    stream.push_back(zvb_op("vclmul", "vx", 22, 8, scalar[0]));
    stream.push_back(zvb_op("vclmulh", "vv", 24, 4, 6, 1'b1));
    stream.push_back(zvb_op("vclmulh", "vx", 24, 8, scalar[1]));

    // Zvbb at e32, two of them masked
    stream.push_back(gen.set_vtype(24, 32, 1));
    foreach (unary[i]) stream.push_back(zvb_unary_op(unary[i], 22, 4 + 2 * (i % 3), i == 1));
    stream.push_back(zvb_op("vandn", "vv", 10, 4, 6));
    stream.push_back(zvb_op("vandn", "vx", 10, 8, scalar[2], 1'b1));
    stream.push_back(zvb_op("vrol", "vv", 12, 4, 6));
    stream.push_back(zvb_op("vrol", "vx", 12, 8, scalar[3]));
    stream.push_back(zvb_op("vror", "vv", 14, 4, 6));
    stream.push_back(zvb_op("vror", "vx", 14, 8, scalar[4]));
    stream.push_back(zvb_op("vror", "vi", 14, 10, 13));
    stream.push_back(zvb_op("vwsll", "vv", 24, 4, 6));
    stream.push_back(zvb_op("vwsll", "vx", 24, 8, scalar[5]));
    stream.push_back(zvb_op("vwsll", "vi", 24, 10, 9));

    // Base add, logic, shift and multiply
    foreach (binary[i]) begin
      stream.push_back(v_op({binary[i], ".vv"}, 10, 4, 6));
      stream.push_back(v_op({binary[i], ".vx"}, 12, 8, longint'(scalar[6 + i % 4])));
    end
    stream.push_back(v_op("vadd.vi", 12, 10, -5));
    stream.push_back(v_op("vxor.vi", 14, 12, 9));
    stream.push_back(v_op("vsra.vi", 14, 4, 7));
    stream.push_back(v_op("vadd.vv", 16, 4, 6, 1'b1));
    stream.push_back(v_op("vadc.vvm", 16, 6, 8));
    stream.push_back(v_op("vmul.vv", 18, 4, 6));
    stream.push_back(v_op("vmulh.vx", 18, 8, longint'(scalar[10])));
    stream.push_back(v_op("vmulhu.vv", 20, 10, 12));
    stream.push_back(v_op("vmacc.vv", 20, 4, 6));
    stream.push_back(v_op("vwmulu.vv", 24, 4, 6));
    stream.push_back(v_op("vwaddu.vv", 24, 8, 10));
    stream.push_back(v_op("vnsrl.wi", 16, 24, 3));
    stream.push_back(vext("vsext.vf2", 18, 5));

    // Compares and mask moves
    stream.push_back(v_op("vmseq.vv", 26, 4, 6));
    stream.push_back(v_op("vmsltu.vx", 27, 8, longint'(scalar[11])));
    stream.push_back(v_op("vmadc.vv", 28, 4, 6));
    stream.push_back(v_op("vmand.mm", 29, 26, 27));
    stream.push_back(v_op("vmxor.mm", 26, 28, 29));

    // Moves, merge, gathers and slides with fixed indices and amounts
    stream.push_back(v_op("vmerge.vvm", 10, 4, 6));
    stream.push_back(v_mv("vmv.v.v", 12, 8));
    stream.push_back(v_mv("vmv.v.x", 14, longint'(scalar[12])));
    stream.push_back(vmv_s_x(16, scalar[13]));
    stream.push_back(vmv_x_s(18));
    stream.push_back(vmv_nr(2, 20, 4));
    stream.push_back(v_op("vrgather.vv", 10, 4, 30));
    stream.push_back(v_op("vrgather.vi", 12, 6, 5));
    stream.push_back(v_op("vrgather.vx", 14, 8, 17));
    stream.push_back(v_op("vslideup.vi", 16, 4, 3));
    stream.push_back(v_op("vslidedown.vx", 18, 6, 9));
    stream.push_back(v_op("vslide1down.vx", 20, 8, longint'(scalar[14])));
    stream.push_back(v_op("vslide1up.vx", 22, 10, longint'(scalar[15])));

    // Add one load and one store for the AXI record
    stream.push_back(vle(32, 4, ZvktLoadPage));
    stream.push_back(vse(32, 10, CryptoStorePage));
  endfunction

  // Count the recorded events by kind
  function automatic void print_zvkt_counts(string events[$]);
    string kinds[6] = '{"issue", "report", "write", "AR", "AW", "W"};
    int unsigned counts[6] = '{default: 0};
    foreach (events[i]) begin
      string word;
      int space;
      space = 0;
      while (space < events[i].len() && events[i][space] != " ") space++;
      word = events[i].substr(space + 1, events[i].len() - 1);
      foreach (kinds[k]) begin
        if (word.len() >= kinds[k].len() && word.substr(0, kinds[k].len() - 1) == kinds[k]
            && (word.len() == kinds[k].len() || word[kinds[k].len()] == " ")) begin
          counts[k]++;
        end
      end
    end
    $display("  %0d issues, %0d reports, %0d bank writes, %0d AR, %0d AW, %0d W", counts[0],
             counts[1], counts[2], counts[3], counts[4], counts[5]);
  endfunction

  // One run from reset: its own data, then the stream under the probe
  task automatic run_zvkt_pass(int unsigned pass, ref string events[$]);
    tb_program_t stream;
    logic [63:0] scalar[16];
    longint unsigned traps_before;
    $display("  run %0d", pass);

    // Start both runs from the same state
    apply_reset();
    repeat (2) @(negedge clk);
    model.reset();
    forget_registers();
    u_mem.set_seed(seed * 7 + 1);
    u_tlb.set_seed(seed * 13 + 3);
    u_core.set_seed(seed * 17 + 5);
    setup_perf_env();

    // Load this run's data, the fixed mask and the gather indices
    preload_crypto_page(CryptoPage, 2);
    preload_crypto_page(ZvktLoadPage);
    for (int i = 0; i < 4096; i++) begin
      preload(ZvktMaskPage + i, 8'(i * 37 + 11));
      preload(ZvktIndexPage + i, (i % 4 == 0) ? 8'((i * 7) % 40) : 8'h00);
    end
    foreach (scalar[i]) scalar[i] = gen.rnd64();
    add_prologue(stream);
    load_crypto_registers(stream);
    stream.push_back(gen.set_vtype(512, 8, 3));
    stream.push_back(vlm(0, ZvktMaskPage));
    stream.push_back(gen.set_vtype(32, 32, 1));
    stream.push_back(vle(32, 30, ZvktIndexPage));
    run_program(stream, 1'b0);
    repeat (200) @(negedge clk);

    // Record the stream
    stream.delete();
    add_zvkt_stream(stream, scalar);
    zvkt_events.delete();
    traps_before = u_core.trap_count;
    zvkt_probe = 1'b1;
    run_program(stream, 1'b0);
    repeat (300) @(negedge clk);
    zvkt_probe = 1'b0;
    events = zvkt_events;
    if (u_core.trap_count != traps_before) mismatch($sformatf("run %0d: the stream trapped", pass));
    $display("  run %0d: %0d instructions, %0d events over %0d cycles", pass, stream.size(),
             events.size(), cycle - zvkt_origin);
    print_zvkt_counts(events);

    // Check the results of this run
    stream.delete();
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_crypto_zvkt();
    string first[$];
    string second[$];
    int unsigned differ;
    int unsigned changed;
    longint unsigned first_dump;
    longint unsigned last_dump;
    $display("  the same stream twice from reset with other data, compared cycle by cycle");
    run_zvkt_pass(0, first);
    first_dump = DumpBase + (dump_count - 1) * DumpBytes;
    run_zvkt_pass(1, second);

    // Check that the runs had other data
    last_dump = DumpBase + (dump_count - 1) * DumpBytes;
    changed = 0;
    for (int i = 0; i < 32 * VLENB; i++) begin
      if (dut_byte_at(first_dump + i) != dut_byte_at(last_dump + i)) changed++;
    end
    $display("  %0d of %0d register bytes differ between the runs at the end", changed, 32 * VLENB);
    if (changed < 16 * VLENB) mismatch("the two runs did not end with different register contents");
    if (first.size() == 0) mismatch("no event was recorded");
    if (first.size() != second.size()) begin
      mismatch($sformatf("%0d events in the first run, %0d in the second", first.size(),
                         second.size()));
    end
    differ = 0;
    for (int i = 0; i < first.size() && i < second.size(); i++) begin
      if (first[i] == second[i]) continue;
      differ++;
      if (differ <= 5) mismatch($sformatf("event %0d: '%s' in the first run, '%s' in the second", i,
                                          first[i], second[i]));
    end
    if (differ > 5) mismatch($sformatf("%0d events differ in all", differ));
    if (differ == 0 && first.size() == second.size()) begin
      $display("  %0d events identical in both runs", first.size());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Performance
  // ---------------------------------------------------------------------------

  // Raw write port of the lanes, taken by the cross-lane units
  bit crypto_probe = 1'b0;
  longint unsigned crypto_write_cycles = 0;
  longint unsigned crypto_write_first = 0;
  longint unsigned crypto_write_last = 0;

  always @(posedge clk) begin
    if (rst_n && crypto_probe && u_vpu.lane_xln_wr_valid) begin
      crypto_write_cycles++;
      if (crypto_write_first == 0) crypto_write_first = cycle;
      crypto_write_last = cycle;
    end
  end

  function automatic void clear_crypto_probe();
    crypto_write_cycles = 0;
    crypto_write_first = 0;
    crypto_write_last = 0;
  endfunction

  // vaesem.vs at LMUL 8 writes its 16 destination EGs at one per cycle
  task automatic test_perf_crypto_aesem();
    tb_program_t stream;
    longint unsigned span;
    setup_perf_env();
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    stream.push_back(gen.set_vtype(4, 32, 0));
    stream.push_back(vle(32, 1, CryptoPage + 2048));
    stream.push_back(gen.set_vtype(128, 32, 3));
    run_program(stream, 1'b0);

    // Measure one instruction alone
    stream.delete();
    clear_crypto_probe();
    crypto_probe = 1'b1;
    stream.push_back(vcrypto("vaesem.vs", 16, 1));
    run_program(stream, 1'b0);

    // Wait for the writes, because a cross-lane instruction reports before it writes
    for (int waited = 0; waited < 2000 && crypto_write_cycles < 16; waited++) @(posedge clk);
    repeat (8) @(posedge clk);
    crypto_probe = 1'b0;
    stream.delete();
    add_dump(stream);
    run_program(stream);
    span = (crypto_write_cycles > 0) ? crypto_write_last - crypto_write_first + 1 : 0;
    $display("  %0d raw write cycles from cycle %0d to %0d for 16 EGs", crypto_write_cycles,
             crypto_write_first, crypto_write_last);
    if (crypto_write_cycles != 16) mismatch($sformatf("%0d raw write cycles, expected 16", crypto_write_cycles));
    report_perf("crypto_vaesem_vs_lmul8_eg_per_cycle", span > 0 ? 100.0 * 16.0 / real'(span) : 0.0,
                90.0, "% of cycles");
  endtask

  // Whole-stream cycles of a measured program, from the first issue to the last report
  task automatic run_measured(tb_program_t stream, output longint unsigned cycles);
    longint unsigned start;
    start = u_core.cycle;
    run_program(stream, 1'b0);
    cycles = u_core.last_report_cycle - start;
  endtask

  // AES-128 counter mode at LMUL 8, 32 blocks per pass
  task automatic test_perf_crypto_aes_ctr();
    tb_program_t stream;
    longint unsigned cycles;
    setup_perf_env();
    preload_crypto_page(CryptoPage, 4);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(4, 32, 0));
    for (int round = 0; round <= 10; round++) stream.push_back(vle(32, round + 1, CryptoPage + 16 * round));
    run_program(stream, 1'b0);
    stream.delete();
    for (int pass = 0; pass < 8; pass++) begin
      stream.push_back(gen.set_vtype(128, 32, 3));
      stream.push_back(vle(32, 16, CryptoPage + 4096 + (pass % 4) * 512));
      stream.push_back(vcrypto("vaesz.vs", 16, 1));
      for (int round = 1; round < 10; round++) stream.push_back(vcrypto("vaesem.vs", 16, round + 1));
      stream.push_back(vcrypto("vaesef.vs", 16, 11));
      stream.push_back(vle(32, 24, CryptoPage + 2 * 4096 + (pass % 4) * 512));
      stream.push_back(v_op("vxor.vv", 16, 16, 24));
      stream.push_back(vse(32, 16, CryptoStorePage + pass * 512));
    end
    run_measured(stream, cycles);
    stream.delete();
    add_dump(stream);
    run_program(stream);
    $display("  %0d cycles for 256 blocks", cycles);
    report_perf("crypto_aes128_ctr_lmul8", real'(cycles) / 256.0, -1.0, "cycles per block");
  endtask

  // SHA-256 compression with the message schedule, one 64-byte block per pass at vl 4
  task automatic test_perf_crypto_sha256();
    tb_program_t stream;
    longint unsigned cycles;
    setup_perf_env();
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(4, 32, 0));
    stream.push_back(vle(32, 22, CryptoPage));
    stream.push_back(vle(32, 24, CryptoPage + 16));
    stream.push_back(vmv_s_x(0, 64'h1));
    run_program(stream, 1'b0);
    stream.delete();
    for (int block = 0; block < 8; block++) begin
      stream.push_back(gen.set_vtype(4, 32, 0));
      for (int quad = 0; quad < 4; quad++) stream.push_back(vle(32, 10 + quad, CryptoPage + 1024 + 64 * block + 16 * quad));
      for (int quad = 0; quad < 16; quad++) begin
        stream.push_back(vle(32, 14, CryptoPage + 2048 + 16 * quad));
        stream.push_back(v_op("vadd.vv", 14, 14, 10 + quad % 4));
        stream.push_back(vcrypto("vsha2cl.vv", 24, 22, 14));
        stream.push_back(vcrypto("vsha2ch.vv", 22, 24, 14));
        if (quad < 12) begin
          stream.push_back(v_op("vmerge.vvm", 15, 10 + (quad + 2) % 4, 10 + (quad + 1) % 4));
          stream.push_back(vcrypto("vsha2ms.vv", 10 + quad % 4, 15, 10 + (quad + 3) % 4));
        end
      end
    end
    run_measured(stream, cycles);
    stream.delete();
    add_dump(stream);
    run_program(stream);
    $display("  %0d cycles for 8 blocks", cycles);
    report_perf("crypto_sha256", real'(cycles) / 8.0, -1.0, "cycles per 64-byte block");
  endtask

  // GHASH of a serial chain, one vghsh.vv per 16-byte block
  task automatic test_perf_crypto_ghash();
    tb_program_t stream;
    longint unsigned cycles;
    setup_perf_env();
    preload_crypto_page(CryptoPage, 2);
    add_prologue(stream);
    load_crypto_registers(stream);
    stream.push_back(gen.set_vtype(4, 32, 0));
    run_program(stream, 1'b0);
    stream.delete();
    for (int block = 0; block < 64; block++) stream.push_back(vcrypto("vghsh.vv", 2, 4, 8 + block % 24));
    stream.push_back(vse(32, 2, CryptoStorePage));
    run_measured(stream, cycles);
    stream.delete();
    add_dump(stream);
    run_program(stream);
    $display("  %0d cycles for 64 blocks", cycles);
    report_perf("crypto_ghash", real'(cycles) / 64.0, -1.0, "cycles per block");
  endtask

  task automatic run_crypto_test(string name, output bit found);
    found = 1'b1;
    gen = new(seed, DataBase, DataPages);
    case (name)
      "crypto_kat_aes": test_crypto_kat_aes();
      "crypto_kat_sha256": test_crypto_kat_hash("sha256");
      "crypto_kat_sha512": test_crypto_kat_hash("sha512");
      "crypto_kat_sm3": test_crypto_kat_hash("sm3");
      "crypto_kat_sm4": test_crypto_kat_sm4();
      "crypto_kat_gcm": test_crypto_kat_gcm();
      "dr19_crypto_key_load": test_dr19_crypto_key_load();
      "dr20_crypto_key_unaligned": test_dr20_crypto_key_unaligned();
      "crypto_lmul8": test_crypto_lmul8();
      "crypto_fractional": test_crypto_fractional();
      "crypto_vd_source": test_crypto_vd_source();
      "crypto_key_vle8": test_crypto_key_vle8();
      "crypto_round_range": test_crypto_round_range();
      "crypto_sha_mixed": test_crypto_sha_mixed();
      "crypto_vl0": test_crypto_vl0();
      "crypto_vstart": test_crypto_vstart();
      "crypto_trap_window": test_crypto_trap_window();
      "crypto_reset_mid": test_crypto_reset_mid();
      "crypto_illegal_vm0": test_crypto_illegal("vm0");
      "crypto_illegal_sew": test_crypto_illegal("sew");
      "crypto_illegal_sha_sew": test_crypto_illegal("sha_sew");
      "crypto_illegal_vl_egs": test_crypto_illegal("vl_egs");
      "crypto_illegal_vstart_egs": test_crypto_illegal("vstart_egs");
      "crypto_illegal_vs_overlap": test_crypto_illegal("vs_overlap");
      "crypto_illegal_sha2_overlap": test_crypto_illegal("sha2_overlap");
      "crypto_illegal_sm3_overlap": test_crypto_illegal("sm3_overlap");
      "crypto_illegal_unused": test_crypto_illegal("unused");
      "crypto_lmul_sweep": test_crypto_lmul_sweep();
      "crypto_not_aligned": test_crypto_not_aligned();
      "crypto_zvkt": test_crypto_zvkt();
      "perf_crypto_aesem": test_perf_crypto_aesem();
      "perf_crypto_aes_ctr": test_perf_crypto_aes_ctr();
      "perf_crypto_sha256": test_perf_crypto_sha256();
      "perf_crypto_ghash": test_perf_crypto_ghash();
      default: found = 1'b0;
    endcase
    run_kat_jobs();
  endtask
