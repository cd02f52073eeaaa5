// Encoding sweep against the reference model

  // Expected verdict of one encoding
  // The BF16 encodings are reserved unless SEW is 16 and otherwise take every rule of their FP16
  // counterpart, so the model is asked about the counterpart.
  function automatic bit expected_legal(input logic [31:0] word, input logic [63:0] vtype,
                                        input int unsigned vl, input int unsigned vstart,
                                        input logic [2:0] frm);
    if (is_bf16(word)) begin
      return !vtype[63] && vtype[5:3] == 3'b001
             && spw_ref_pkg::legal(fp16_counterpart(word), vtype, vl, vstart, frm);
    end
    return spw_ref_pkg::legal(word, vtype, vl, vstart, frm);
  endfunction

  // Pick a register number, often aligned so that more encodings pass the group checks
  function automatic logic [4:0] pick_reg();
    case ($urandom_range(3))
      0: return 5'(8 * $urandom_range(3));
      1: return 5'(4 * $urandom_range(7));
      2: return 5'(2 * $urandom_range(15));
      default: return 5'($urandom_range(31));
    endcase
  endfunction

  // Build a random vtype value, mostly supported ones
  function automatic xlen_t pick_vtype();
    xlen_t value;
    case ($urandom_range(9))
      0: value = {$urandom(), $urandom()};
      1: value = xlen_t'($urandom_range(255)) | (xlen_t'($urandom_range(1)) << 63);
      2: value = xlen_t'($urandom_range(255)) | (xlen_t'(1) << (8 + $urandom_range(54)));
      default: begin
        value = xlen_t'($urandom_range(255));
        value[5] = 1'b0;
        if (value[2:0] == 3'b100) begin
          value[2:0] = 3'b000;
        end
      end
    endcase
    return value;
  endfunction

  // Build a random instruction of one of the vector major opcodes
  function automatic logic [31:0] pick_insn();
    logic [31:0] word;
    logic [2:0] widths[4] = '{3'b000, 3'b101, 3'b110, 3'b111};
    logic [4:0] umops[5] = '{5'b00000, 5'b01000, 5'b01011, 5'b10000, 5'b00000};
    word = {$urandom()};
    case ($urandom_range(9))
      0, 1, 2, 3, 4, 5: begin
        word[6:0] = OP_V;
        word[14:12] = 3'($urandom_range(6));
        word[11:7] = pick_reg();
        word[24:20] = ($urandom_range(3) == 0) ? 5'd0 : pick_reg();
        if ($urandom_range(1) == 0) begin
          word[19:15] = pick_reg();
        end
      end
      default: begin
        word[6:0] = ($urandom_range(1) == 0) ? LOAD_FP : STORE_FP;
        word[11:7] = pick_reg();
        word[28] = ($urandom_range(15) == 0);
        word[14:12] = ($urandom_range(7) == 0) ? 3'($urandom_range(7)) : widths[$urandom_range(3)];
        if ($urandom_range(1) == 0) begin
          word[31:29] = 3'd0;
        end
        if (word[27:26] == 2'b00) begin
          word[24:20] = ($urandom_range(7) == 0) ? 5'($urandom_range(31)) :
                        umops[$urandom_range(4)];
        end else begin
          word[24:20] = pick_reg();
        end
      end
    endcase
    return word;
  endfunction

  task automatic run_sweep();
`ifdef SPW_HAVE_REF
    report_t result;
    xlen_t vtype_value;
    xlen_t avl;
    logic [63:0] ref_vtype;
    int unsigned ref_vl;
    logic [63:0] old_vtype;
    int unsigned old_vl;
    logic [31:0] vset_word;
    logic [2:0] frm_value;
    int unsigned vstart_value;
    logic [31:0] word;
    bit ref_legal;
    int vset_mismatch;
    int verdict_mismatch;
    int probe_mismatch;
    int compared;
    int skipped;
    int probed;
    int zvb_count;
    int zvb_legal;

    vset_mismatch = 0;
    verdict_mismatch = 0;
    probe_mismatch = 0;
    compared = 0;
    skipped = 0;
    probed = 0;
    zvb_count = 0;
    zvb_legal = 0;
    frm_value = 3'd0;
    csr_write(CSR_FRM, 0);
    run1(vsetvl(5'd1, 5'd2, 5'd3), result, 64'd0, 64'h8000_0000_0000_0000);
    ref_vtype = 64'h8000_0000_0000_0000;
    ref_vl = 0;
    for (int i = 0; i < SweepCount; i++) begin
      // Set vtype and vl with one of the three forms
      vtype_value = pick_vtype();
      avl = ($urandom_range(7) == 0) ? {$urandom(), $urandom()} : xlen_t'($urandom_range(600));
      case ($urandom_range(3))
        0: vset_word = vsetvli(5'($urandom_range(1)), 5'($urandom_range(1) * 2),
                               vtype_value[10:0]);
        1: vset_word = vsetivli(5'($urandom_range(1)), 5'($urandom_range(31)), vtype_value[9:0]);
        default: vset_word = vsetvl(5'($urandom_range(1)), 5'($urandom_range(1) * 2), 5'd3);
      endcase
      old_vtype = ref_vtype;
      old_vl = ref_vl;
      run1(vset_word, result, avl, vtype_value);
      spw_ref_pkg::vsetvl_exec(vset_word, avl, vtype_value, old_vtype, old_vl, ref_vtype, ref_vl);
      if (result.status != RPT_DONE || result.result != xlen_t'(ref_vl)) begin
        vset_mismatch++;
        if (vset_mismatch <= 10) begin
          $display("sweep: %08h avl %h vtype %h gives vl %0d, reference %0d", vset_word, avl,
                   vtype_value, result.result, ref_vl);
        end
      end

      // Change frm now and then, sometimes to a reserved value
      if ($urandom_range(7) == 0) begin
        frm_value = 3'($urandom_range(7));
        csr_write(CSR_FRM, xlen_t'(frm_value));
      end

      // Set vstart, zero half of the time
      vstart_value = ($urandom_range(1) == 0) ? 0 : $urandom_range(1, 511);
      if (vstart_value != 0) begin
        csr_write(CSR_VSTART, xlen_t'(vstart_value));
      end

      // Compare the verdict
      word = pick_insn();
      run1(word, result, {$urandom(), $urandom()}, {$urandom(), $urandom()},
           {$urandom(), $urandom()});
      ref_legal = expected_legal(word, ref_vtype, ref_vl, vstart_value, frm_value);
      probed++;
      if (is_zvb(word)) begin
        zvb_count++;
        zvb_legal += int'(ref_legal);
      end
      if (probe_insn != word || probe_legal != ref_legal) begin
        probe_mismatch++;
        if (probe_mismatch <= 20) begin
          $display("sweep: %08h at vtype %h vl %0d vstart %0d frm %0d: check says %0d, reference %0d",
                   word, ref_vtype, ref_vl, vstart_value, frm_value, probe_legal, ref_legal);
        end
      end
      if (!ref_legal || executed(word)) begin
        compared++;
        if ((result.status == RPT_ILLEGAL) != !ref_legal) begin
          verdict_mismatch++;
          if (verdict_mismatch <= 20) begin
            $display("sweep: %08h at vtype %h vl %0d vstart %0d frm %0d: report %0d, reference legal %0d",
                     word, ref_vtype, ref_vl, vstart_value, frm_value, result.status, ref_legal);
          end
        end
      end else begin
        skipped++;
        if (result.status != RPT_ILLEGAL) begin
          verdict_mismatch++;
          $display("sweep: %08h of a class not executed yet was not reported illegal", word);
        end
      end
      if (vstart_value != 0 && result.status == RPT_ILLEGAL) begin
        csr_write(CSR_VSTART, 0);
      end
      if (i % 20000 == 19999) begin
        $display("sweep: %0d of %0d encodings", i + 1, SweepCount);
      end
    end
    $display("sweep: %0d report verdicts compared, %0d skipped as not yet executed", compared,
             skipped);
    $display("sweep: %0d check verdicts probed, %0d vsetvl results compared", probed, SweepCount);
    $display("sweep: %0d Zvbb and Zvbc encodings among them, %0d legal by the reference",
             zvb_count, zvb_legal);
    check(vset_mismatch == 0, $sformatf("sweep: %0d vsetvl mismatches", vset_mismatch));
    check(verdict_mismatch == 0, $sformatf("sweep: %0d report verdict mismatches",
                                           verdict_mismatch));
    check(probe_mismatch == 0, $sformatf("sweep: %0d check verdict mismatches", probe_mismatch));
    drain("after the sweep");
`else
    check(0, "sweep: reference model dv/ref/spw_ref_pkg.sv not found");
`endif
  endtask
