// Lane testbench

module tb_spw_lane;

  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_lane_tb_pkg::*;

  localparam int unsigned Credits = LANE_QUEUE_DEPTH;
  localparam int unsigned WindowLimit = 48;
  localparam int unsigned StallLimit = 5000;

  // One micro-op or raw request in program order
  class tb_uop;
    int unsigned seq;
    int unsigned insn;
    lane_port_e port;
    uop_t uop;
    raw_rd_t rd;
    raw_wr_t wr[NUM_LANES];
    int reads[$];
    int write_word;
    bit mask_dst;
    bit unknown;
    bit issued;
    bit read_done;
    bit write_done;
  endclass

  // ---------------------------------------------------------------------------
  // Lanes under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  logic fma_valid;
  uop_t fma_uop;
  logic fpu_valid;
  uop_t fpu_uop;
  logic int_valid;
  uop_t int_uop;
  logic lsu_rd_valid;
  raw_rd_t lsu_rd;
  logic xln_rd_valid;
  raw_rd_t xln_rd;
  logic lsu_wr_valid;
  raw_wr_t [NUM_LANES-1:0] lsu_wr;
  logic xln_wr_valid;
  raw_wr_t [NUM_LANES-1:0] xln_wr;

  logic [NUM_LANES-1:0] lsu_rd_data_valid;
  lane_word_t [NUM_LANES-1:0] lsu_rd_data;
  logic [NUM_LANES-1:0] xln_rd_data_valid;
  lane_word_t [NUM_LANES-1:0] xln_rd_data;
  lane_report_t [NUM_LANES-1:0] report;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    spw_lane #(
        .LaneId(lane)
    ) u_lane (
        .clk_i(clk),
        .rst_ni(rst_n),
        .fma_uop_valid_i(fma_valid),
        .fma_uop_i(fma_uop),
        .fpu_uop_valid_i(fpu_valid),
        .fpu_uop_i(fpu_uop),
        .int_uop_valid_i(int_valid),
        .int_uop_i(int_uop),
        .lsu_rd_valid_i(lsu_rd_valid),
        .lsu_rd_i(lsu_rd),
        .lsu_rd_data_valid_o(lsu_rd_data_valid[lane]),
        .lsu_rd_data_o(lsu_rd_data[lane]),
        .lsu_wr_valid_i(lsu_wr_valid),
        .lsu_wr_i(lsu_wr[lane]),
        .xln_rd_valid_i(xln_rd_valid),
        .xln_rd_i(xln_rd),
        .xln_rd_data_valid_o(xln_rd_data_valid[lane]),
        .xln_rd_data_o(xln_rd_data[lane]),
        .xln_wr_valid_i(xln_wr_valid),
        .xln_wr_i(xln_wr[lane]),
        .report_o(report[lane])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Model state and bookkeeping
  // ---------------------------------------------------------------------------

  word_t model[NUM_LANES][NUM_WORDS];
  word_t known[NUM_LANES][NUM_WORDS];
  bit gen_known[NUM_WORDS];
  word_t mask_acc[NUM_LANES];
  uop_t pending_uops[$];
  lane_port_e pending_ports[$];
  string last_writer[NUM_WORDS];
  tb_uop window[$];
  tb_uop todo[NUM_PORTS][$];
  tb_uop await_read[NUM_PORTS][$];
  tb_uop await_write[NUM_PORTS][$];
  word_t expect_data[NUM_PORTS][NUM_LANES][$];
  word_t expect_known[NUM_PORTS][NUM_LANES][$];
  logic [4:0] expect_fflags[NUM_LANES][$];
  bit expect_fflags_check[NUM_LANES][$];
  bit expect_vxsat_allowed[NUM_LANES][$];
  logic [4:0] expect_fma_fflags[NUM_LANES][$];
  string expect_note[NUM_PORTS][$];
  int unsigned issued[NUM_PORTS];
  int unsigned read_count[NUM_PORTS][NUM_LANES];
  int unsigned write_count[NUM_PORTS][NUM_LANES];
  int unsigned issue_percent[NUM_PORTS];
  int unsigned next_seq;
  int unsigned next_insn;
  int unsigned passed;
  int unsigned failed;
  int unsigned stall_cycles;
  int unsigned cycle;
  int unsigned op_hits[int_op_e];
  int unsigned fpu_hits[fpu_op_e];
  int unsigned narrow_flag_hits;
  int unsigned fma_hits;
  int unsigned sew_hits[4];
  int unsigned masked_hits;
  int unsigned conflict_hits;

  function automatic void error(input string message);
    failed++;
    if (failed <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int unsigned min_count(input int unsigned counts[NUM_LANES]);
    int unsigned result;
    result = counts[0];
    for (int unsigned lane = 1; lane < NUM_LANES; lane++) begin
      if (counts[lane] < result) begin
        result = counts[lane];
      end
    end
    return result;
  endfunction

  function automatic bit is_raw_write(input lane_port_e port);
    return (port == PORT_LSU_WR) || (port == PORT_XLN_WR);
  endfunction

  function automatic bit is_raw_read(input lane_port_e port);
    return (port == PORT_LSU_RD) || (port == PORT_XLN_RD);
  endfunction

  // Queue a new entry in program order
  function automatic tb_uop new_entry(input lane_port_e port);
    tb_uop entry;
    entry = new();
    entry.seq = next_seq++;
    entry.insn = next_insn;
    entry.port = port;
    entry.uop = '0;
    entry.write_word = -1;
    window.push_back(entry);
    todo[port].push_back(entry);
    return entry;
  endfunction

  function automatic void add_raw_read(input int unsigned word);
    tb_uop entry;
    entry = new_entry(($urandom_range(1) != 0) ? PORT_LSU_RD : PORT_XLN_RD);
    entry.rd.iid = iid_t'(next_insn);
    entry.rd.word = word_idx_t'(word);
    entry.reads.push_back(word);
    next_insn++;
  endfunction

  function automatic void add_raw_write(input int unsigned word, input bit full);
    tb_uop entry;
    entry = new_entry(($urandom_range(1) != 0) ? PORT_LSU_WR : PORT_XLN_WR);
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      entry.wr[lane].iid  = iid_t'(next_insn);
      entry.wr[lane].word = word_idx_t'(word);
      entry.wr[lane].data = {$urandom(), $urandom()};
      entry.wr[lane].be   = full ? '1 : lane_be_t'($urandom());
    end
    entry.write_word = word;
    if (full) gen_known[word] = 1'b1;
    next_insn++;
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction generator, expanded into micro-ops as the sequencer would
  // ---------------------------------------------------------------------------

  function automatic bit overlap(input int unsigned base_a, input int unsigned size_a,
                                 input int unsigned base_b, input int unsigned size_b);
    return (base_a < base_b + size_b) && (base_b < base_a + size_a);
  endfunction

  function automatic int unsigned rand_group(input int unsigned size);
    return $urandom_range(NUM_PREGS / size - 1) * size;
  endfunction

  function automatic int unsigned rand_lmul(input int unsigned max_lmul);
    int unsigned lmul;
    do begin
      lmul = 1 << $urandom_range(3);
    end while (lmul > max_lmul);
    return lmul;
  endfunction

  function automatic vl_t rand_vl(input int unsigned vlmax);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 45) return vl_t'(vlmax);
    if (pick < 80) return vl_t'($urandom_range(vlmax));
    return vl_t'($urandom_range((vlmax < 12) ? vlmax : 12));
  endfunction

  function automatic vl_t rand_vstart(input vl_t vl);
    if ($urandom_range(99) < 75) return '0;
    return vl_t'($urandom_range(int'(vl) + 4));
  endfunction

  // Scalar or immediate operand
  function automatic xlen_t rand_scalar(input bit immediate);
    if (immediate) begin
      logic [4:0] imm;
      imm = 5'($urandom());
      return xlen_t'(signed'(imm));
    end
    return {$urandom(), $urandom()};
  endfunction

  function automatic void uop_reads(input uop_t uop, ref int reads[$]);
    if (uop.rd_vs1 && !uop.scalar_op) reads.push_back(int'(uop.vs1_word));
    if (uop.rd_vs2) reads.push_back(int'(uop.vs2_word));
    if (uop.rd_vs2 && uop.narrow) reads.push_back(int'(uop.vs2_word) + 1);
    if (uop.rd_vd) reads.push_back(int'(uop.vd_word));
    if (uop.masked) begin
      reads.push_back(0);
      reads.push_back(1);
    end
  endfunction

  // Collect the micro-ops of one instruction
  function automatic void push_uop(input lane_port_e port, input uop_t uop);
    pending_uops.push_back(uop);
    pending_ports.push_back(port);
  endfunction

  // Queue the collected micro-ops. An instruction whose result the model computes first gets
  // full raw writes of every word it reads that an unmodelled result left unknown. A masked
  // instruction whose result is not modelled gets them for v0 only, because the model still
  // predicts its enables from v0.
  function automatic void commit_insn(input bit unknown);
    int reads[$];
    foreach (pending_uops[i]) begin
      if (!unknown) begin
        uop_reads(pending_uops[i], reads);
      end else if (pending_uops[i].masked) begin
        reads.push_back(0);
        reads.push_back(1);
      end
    end
    foreach (reads[i]) begin
      if (!gen_known[reads[i]]) add_raw_write(reads[i], 1'b1);
    end
    foreach (pending_uops[i]) begin
      tb_uop entry;
      uop_t  uop;
      uop = pending_uops[i];
      entry = new_entry(pending_ports[i]);
      uop.iid = iid_t'(next_insn);
      entry.uop = uop;
      uop_reads(uop, entry.reads);
      entry.write_word = int'(uop.vd_word);
      entry.mask_dst = uop.mask_dst;
      entry.unknown = unknown;
      if (unknown) gen_known[uop.vd_word] = 1'b0;
    end
    pending_uops.delete();
    pending_ports.delete();
    next_insn++;
  endfunction

  int_op_e plain_ops[] = '{
      INT_ADD,
      INT_SUB,
      INT_RSUB,
      INT_ADC,
      INT_SBC,
      INT_AND,
      INT_OR,
      INT_XOR,
      INT_SLL,
      INT_SRL,
      INT_SRA,
      INT_MINU,
      INT_MIN,
      INT_MAXU,
      INT_MAX,
      INT_MERGE,
      INT_MV
  };
  int_op_e compare_ops[] = '{
      INT_MSEQ,
      INT_MSNE,
      INT_MSLTU,
      INT_MSLT,
      INT_MSLEU,
      INT_MSLE,
      INT_MSGTU,
      INT_MSGT,
      INT_MADC,
      INT_MSBC
  };
  int_op_e bit_ops[] = '{
      INT_ANDN,
      INT_BREV,
      INT_BREV8,
      INT_REV8,
      INT_CLZ,
      INT_CTZ,
      INT_CPOP,
      INT_ROL,
      INT_ROR
  };
  int_op_e widen_ops[] = '{INT_WADDU, INT_WADD, INT_WSUBU, INT_WSUB, INT_WSLL};
  int_op_e logic_ops[] = '{
      INT_MAND,
      INT_MNAND,
      INT_MANDN,
      INT_MXOR,
      INT_MOR,
      INT_MNOR,
      INT_MORN,
      INT_MXNOR
  };
  int_op_e other_ops[] = '{INT_NSRL, INT_NSRA, INT_ZEXT, INT_SEXT, INT_VID};
  fpu_op_e fpu_ops[] = '{
      FPU_MERGE,
      FPU_MV,
      FPU_SGNJ,
      FPU_SGNJN,
      FPU_SGNJX,
      FPU_CLASS,
      FPU_MFEQ,
      FPU_MFNE,
      FPU_MFLT,
      FPU_MFLE,
      FPU_MFGT,
      FPU_MFGE
  };

  // FP scalar, often a special value
  function automatic xlen_t rand_fp_scalar(input int unsigned sew);
    word_t specials[] = '{
        64'h0,
        64'h8000_0000_0000_0000,
        64'h7ff0_0000_0000_0000,
        64'h7ff8_0000_0000_0000,
        64'h7ff4_0000_0000_0000,
        64'h0000_0000_0000_0001
    };
    word_t value;
    if ($urandom_range(99) < 30) begin
      value = specials[$urandom_range(specials.size()-1)];
      // Move the special exponent pattern down to the narrower formats
      if (sew == 32)
        value = 64'({value[63], value[62:52] == 11'h7ff ? 8'hff : 8'h00, value[51:29]});
      if (sew == 16)
        value = 64'({value[63], value[62:52] == 11'h7ff ? 5'h1f : 5'h00, value[51:42]});
    end else begin
      value = {$urandom(), $urandom()};
    end
    return value & width_mask(sew);
  endfunction

  // FMA multiplies by plus or minus one, plain and widening
  function automatic void add_fma_insn();
    uop_t base;
    int unsigned sew;
    int unsigned lmul;
    int unsigned vd;
    int unsigned vs2;
    int unsigned dest_size;

    base = '0;
    base.op = uop_code_t'(FMA_MUL);
    base.wide_dst = ($urandom_range(1) != 0);
    sew = base.wide_dst ? 1 + $urandom_range(1) : 1 + $urandom_range(2);
    lmul = rand_lmul(base.wide_dst ? 4 : 8);
    dest_size = base.wide_dst ? 2 * lmul : lmul;
    base.sew = ew_e'(sew);
    base.masked = ($urandom_range(99) < 35);
    base.scalar_op = 1'b1;
    base.scalar = (sew == 1) ? 64'h3c00 : (sew == 2) ? 64'h3f80_0000 : 64'h3ff0_0000_0000_0000;
    if ($urandom_range(1) != 0) base.scalar |= xlen_t'(1) << ((8 << sew) - 1);
    base.rd_vs1 = 1'b1;
    base.rd_vs2 = 1'b1;
    base.vl = rand_vl(lmul * VLEN / (8 << sew));
    base.vstart = rand_vstart(base.vl);
    do begin
      vd  = rand_group(dest_size);
      vs2 = rand_group(lmul);
    end while ((base.masked && vd == 0) || (base.wide_dst && overlap(
        vd, dest_size, vs2, lmul
    )));
    fma_hits++;
    sew_hits[sew]++;
    if (base.masked) masked_hits++;

    for (int unsigned eg = 0; eg < 2 * dest_size; eg++) begin
      uop_t uop;
      uop = base;
      uop.eg = uop_eg_t'(eg);
      uop.vd_word = word_idx_t'(2 * vd + eg);
      if (base.wide_dst) begin
        uop.src_part = 3'(eg % 2);
        uop.vs2_word = word_idx_t'(2 * vs2 + eg / 2);
      end else begin
        uop.vs2_word = word_idx_t'(2 * vs2 + eg);
      end
      push_uop(PORT_FMA, uop);
    end
    commit_insn(1'b0);
  endfunction

  fpu_op_e divide_ops[] = '{FPU_DIV, FPU_RDIV, FPU_SQRT};
  fpu_op_e convert_ops[] = '{
      FPU_CVT_XU_F,
      FPU_CVT_X_F,
      FPU_CVT_RTZ_XU_F,
      FPU_CVT_RTZ_X_F,
      FPU_CVT_F_XU,
      FPU_CVT_F_X,
      FPU_CVT_F_F,
      FPU_CVT_ROD_F_F,
      FPU_REC7,
      FPU_RSQRT7
  };
  int_op_e multiply_ops[] = '{
      INT_MUL,
      INT_MULH,
      INT_MULHU,
      INT_MULHSU,
      INT_MACC,
      INT_NMSAC,
      INT_MADD,
      INT_NMSUB
  };
  int_op_e widen_multiply_ops[] = '{
      INT_WMUL,
      INT_WMULU,
      INT_WMULSU,
      INT_WMACC,
      INT_WMACCU,
      INT_WMACCSU,
      INT_WMACCUS
  };
  int_op_e divide_int_ops[] = '{INT_DIVU, INT_DIV, INT_REMU, INT_REM};
  int_op_e carry_less_ops[] = '{INT_CLMUL, INT_CLMULH};
  int_op_e fixed_ops[] = '{
      INT_SADDU,
      INT_SADD,
      INT_SSUBU,
      INT_SSUB,
      INT_AADDU,
      INT_AADD,
      INT_ASUBU,
      INT_ASUB,
      INT_SMUL,
      INT_SSRL,
      INT_SSRA,
      INT_NCLIPU,
      INT_NCLIP
  };
  int unsigned new_unit_percent;

  // Conversion, estimate, divide and square root instructions on the FPU port
  function automatic void add_fpu_unit_insn();
    uop_t base;
    fpu_op_e op;
    int unsigned sew;
    int unsigned lmul;
    int unsigned vd;
    int unsigned vs1;
    int unsigned vs2;
    int unsigned dest_regs;
    int unsigned source_regs;
    int unsigned uops;
    bit divide;

    base   = '0;
    divide = ($urandom_range(2) == 0);
    if (divide) begin
      op  = divide_ops[$urandom_range(divide_ops.size()-1)];
      sew = 1 + $urandom_range(2);
    end else begin
      op = convert_ops[$urandom_range(convert_ops.size()-1)];
      unique case ((op == FPU_REC7 || op == FPU_RSQRT7) ? 0 : $urandom_range(
          2
      ))
        1: base.wide_dst = (op != FPU_CVT_ROD_F_F);
        2: base.narrow = 1'b1;
        default: ;
      endcase
      if (!base.wide_dst && !base.narrow && (op == FPU_CVT_F_F || op == FPU_CVT_ROD_F_F)) begin
        base.narrow = 1'b1;
      end

      // Integer sides may be 8 bits wide, FP sides are FP16 and up
      if (base.wide_dst) begin
        sew = (op == FPU_CVT_F_XU || op == FPU_CVT_F_X) ? $urandom_range(2) : 1 + $urandom_range(1);
      end else if (base.narrow) begin
        sew = (op <= FPU_CVT_RTZ_X_F) ? $urandom_range(2) : 1 + $urandom_range(1);
      end else begin
        sew = 1 + $urandom_range(2);
      end
    end
    lmul = rand_lmul((base.wide_dst || base.narrow) ? 4 : 8);
    dest_regs = base.wide_dst ? 2 * lmul : lmul;
    source_regs = base.narrow ? 2 * lmul : lmul;
    uops = 2 * dest_regs;
    base.op = uop_code_t'(op);
    base.sew = ew_e'(sew);
    base.frm = spw_fp_pkg::rm_e'($urandom_range(4));
    base.masked = ($urandom_range(99) < 35);
    base.rd_vs2 = 1'b1;
    base.rd_vs1 = (op == FPU_DIV || op == FPU_RDIV);
    base.scalar_op = (op == FPU_RDIV) || (op == FPU_DIV && $urandom_range(1) != 0);
    base.scalar = rand_fp_scalar(8 << sew);
    base.vl = rand_vl(dest_regs * VLEN / (8 << (sew + base.wide_dst)));
    base.vstart = rand_vstart(base.vl);
    vs1 = rand_group(lmul);
    do begin
      vd  = rand_group(dest_regs);
      vs2 = rand_group(source_regs);
    end while ((base.masked && vd == 0) || ((base.wide_dst || base.narrow) && overlap(
        vd, dest_regs, vs2, source_regs
    )));
    fpu_hits[op]++;
    sew_hits[sew]++;
    if (base.masked) masked_hits++;
    if (is_narrow_f16_int8(base)) narrow_flag_hits++;

    for (int unsigned eg = 0; eg < uops; eg++) begin
      uop_t uop;
      uop = base;
      uop.eg = uop_eg_t'(eg);
      uop.vd_word = word_idx_t'(2 * vd + eg);
      uop.vs1_word = word_idx_t'(2 * vs1 + eg);
      if (base.wide_dst) begin
        uop.src_part = 3'(eg % 2);
        uop.vs2_word = word_idx_t'(2 * vs2 + eg / 2);
      end else if (base.narrow) begin
        uop.vs2_word = word_idx_t'(2 * vs2 + 2 * eg);
      end else begin
        uop.vs2_word = word_idx_t'(2 * vs2 + eg);
      end
      push_uop(PORT_FPU, uop);
    end
    commit_insn(!is_narrow_f16_int8(base));
  endfunction

  // Multiply, divide and fixed-point instructions on the integer port
  function automatic void add_int_unit_insn();
    uop_t base;
    int_op_e op;
    int unsigned kind;
    int unsigned sew;
    int unsigned lmul;
    int unsigned vd;
    int unsigned vs1;
    int unsigned vs2;
    int unsigned dest_regs;
    int unsigned source_regs;
    int unsigned uops;
    int unsigned form;

    base = '0;
    kind = $urandom_range(99);
    form = $urandom_range(2);
    if (kind < 35) begin
      op  = multiply_ops[$urandom_range(multiply_ops.size()-1)];
      sew = $urandom_range(3);
      if ($urandom_range(99) < 20) begin
        // Carry-less multiply, .vv and .vx at SEW 64 only
        op   = carry_less_ops[$urandom_range(carry_less_ops.size()-1)];
        sew  = 3;
        form = (form != 0) ? 1 : 0;
      end
    end else if (kind < 55) begin
      op = widen_multiply_ops[$urandom_range(widen_multiply_ops.size()-1)];
      sew = $urandom_range(2);
      base.wide_dst = 1'b1;
      if (op == INT_WMACCUS && form == 0) form = 1;
    end else if (kind < 75) begin
      op  = divide_int_ops[$urandom_range(divide_int_ops.size()-1)];
      sew = $urandom_range(3);
    end else begin
      op = fixed_ops[$urandom_range(fixed_ops.size()-1)];
      base.narrow = (op == INT_NCLIPU || op == INT_NCLIP);
      sew = base.narrow ? $urandom_range(2) : $urandom_range(3);
    end
    lmul = rand_lmul((base.wide_dst || base.narrow) ? 4 : 8);
    dest_regs = base.wide_dst ? 2 * lmul : lmul;
    source_regs = base.narrow ? 2 * lmul : lmul;
    uops = 2 * dest_regs;
    base.op = uop_code_t'(op);
    base.sew = ew_e'(sew);
    base.vxrm = 2'($urandom_range(3));
    base.masked = ($urandom_range(99) < 35);
    base.rd_vs1 = 1'b1;
    base.rd_vs2 = 1'b1;
    base.rd_vd = ((op >= INT_MACC) && (op <= INT_NMSUB)) || ((op >= INT_WMACC) && (op <= INT_WMACCUS));
    base.scalar_op = (form != 0);
    base.scalar = rand_scalar(form == 2);
    base.vl = rand_vl(dest_regs * VLEN / (8 << (sew + base.wide_dst)));
    base.vstart = rand_vstart(base.vl);
    do begin
      vd  = rand_group(dest_regs);
      vs1 = rand_group(lmul);
      vs2 = rand_group(source_regs);
    end while ((base.masked && vd == 0) || ((base.wide_dst || base.narrow) && (overlap(
        vd, dest_regs, vs2, source_regs
    ) || overlap(
        vd, dest_regs, vs1, lmul
    ))));
    op_hits[op]++;
    sew_hits[sew]++;
    if (base.masked) masked_hits++;

    for (int unsigned eg = 0; eg < uops; eg++) begin
      uop_t uop;
      uop = base;
      uop.eg = uop_eg_t'(eg);
      uop.vd_word = word_idx_t'(2 * vd + eg);
      if (base.wide_dst) begin
        uop.src_part = 3'(eg % 2);
        uop.vs1_word = word_idx_t'(2 * vs1 + eg / 2);
        uop.vs2_word = word_idx_t'(2 * vs2 + eg / 2);
      end else if (base.narrow) begin
        uop.vs1_word = word_idx_t'(2 * vs1 + eg);
        uop.vs2_word = word_idx_t'(2 * vs2 + 2 * eg);
      end else begin
        uop.vs1_word = word_idx_t'(2 * vs1 + eg);
        uop.vs2_word = word_idx_t'(2 * vs2 + eg);
      end
      push_uop(PORT_INT, uop);
    end
    commit_insn(is_fixed_point(op));
  endfunction

  // FP sign, merge, move, classify and compare instructions on the FPU port
  function automatic void add_fpu_insn();
    uop_t base;
    fpu_op_e op;
    int unsigned sew;
    int unsigned lmul;
    int unsigned vd;
    int unsigned vs1;
    int unsigned vs2;
    bit compare;

    if ($urandom_range(99) < new_unit_percent) begin
      add_fpu_unit_insn();
      return;
    end
    base = '0;
    op = fpu_ops[$urandom_range(fpu_ops.size()-1)];
    sew = 1 + $urandom_range(2);
    lmul = rand_lmul(8);
    compare = (op >= FPU_MFEQ) && (op <= FPU_MFGE);
    base.op = uop_code_t'(op);
    base.sew = ew_e'(sew);
    base.masked = (op == FPU_MV) ? 1'b0 : (op == FPU_MERGE) ? 1'b1 : ($urandom_range(99) < 35);
    base.scalar_op = (op == FPU_MERGE || op == FPU_MV || op == FPU_MFGT || op == FPU_MFGE)
                     || (op != FPU_CLASS && $urandom_range(1) != 0);
    base.scalar = rand_fp_scalar(8 << sew);
    base.rd_vs1 = op != FPU_CLASS;
    base.rd_vs2 = op != FPU_MV;
    base.vl = rand_vl(lmul * VLEN / (8 << sew));
    base.vstart = rand_vstart(base.vl);
    vs1 = rand_group(lmul);
    vs2 = rand_group(lmul);
    if (compare) begin
      do begin vd = $urandom_range(NUM_PREGS - 1);
          end while ((overlap(vd, 1, vs1, lmul) && vd != vs1 && !base.scalar_op) ||
                     (overlap(vd, 1, vs2, lmul) && vd != vs2));
    end else begin
      do begin
        vd = rand_group(lmul);
      end while (base.masked && vd == 0);
    end
    fpu_hits[op]++;
    sew_hits[sew]++;
    if (base.masked) masked_hits++;

    for (int unsigned eg = 0; eg < 2 * lmul; eg++) begin
      uop_t uop;
      int unsigned bits_per_eg;
      bits_per_eg = 8 >> sew;
      uop = base;
      uop.eg = uop_eg_t'(eg);
      uop.vs1_word = word_idx_t'(2 * vs1 + eg);
      uop.vs2_word = word_idx_t'(2 * vs2 + eg);
      if (compare) begin
        uop.vd_word = word_idx_t'(2 * vd + (eg * bits_per_eg) / 64);
        uop.mask_dst = 1'b1;
        uop.mask_first = ((eg * bits_per_eg) % 64) == 0;
        uop.mask_last = (((eg + 1) * bits_per_eg) % 64) == 0 || eg == 2 * lmul - 1;
        uop.rd_vd = uop.mask_first;
      end else begin
        uop.vd_word = word_idx_t'(2 * vd + eg);
      end
      push_uop(PORT_FPU, uop);
    end
    commit_insn(1'b0);
  endfunction

  function automatic void add_int_insn();
    uop_t base;
    int_op_e op;
    int unsigned kind;
    int unsigned sew;
    int unsigned lmul;
    int unsigned vd;
    int unsigned vs1;
    int unsigned vs2;
    int unsigned ratio;
    int unsigned vlmax;
    int unsigned form;
    bit masked;

    if ($urandom_range(99) < new_unit_percent) begin
      add_int_unit_insn();
      return;
    end
    base   = '0;
    kind   = $urandom_range(99);
    form   = $urandom_range(2);
    masked = ($urandom_range(99) < 35);

    if (kind < 40) begin
      // Same-width arithmetic, logic, shifts, min/max, merge, move and Zvbb
      op = plain_ops[$urandom_range(plain_ops.size()-1)];
      if ($urandom_range(99) < 30) begin
        op = bit_ops[$urandom_range(bit_ops.size()-1)];
        if ((op == INT_ANDN || op == INT_ROL) && form == 2) form = 1;
      end
      sew  = $urandom_range(3);
      lmul = rand_lmul(8);
      if (op == INT_ADC || op == INT_SBC) masked = 1'b1;
      if (op == INT_RSUB && form == 0) form = 1;
      if (op == INT_MV) masked = 1'b0;
      do begin
        vd = rand_group(lmul);
      end while (masked && vd == 0);
      vs1   = rand_group(lmul);
      vs2   = rand_group(lmul);
      vlmax = lmul * VLEN / (8 << sew);
    end else if (kind < 60) begin
      // Compares and carry outs into a mask register
      op   = compare_ops[$urandom_range(compare_ops.size()-1)];
      sew  = $urandom_range(3);
      lmul = rand_lmul(8);
      if ((op == INT_MSGTU || op == INT_MSGT) && form == 0) form = 1;
      vs1 = rand_group(lmul);
      vs2 = rand_group(lmul);
      do begin
        vd = $urandom_range(NUM_PREGS - 1);
      end while ((overlap(
          vd, 1, vs1, lmul
      ) && vd != vs1 && form == 0) || (overlap(
          vd, 1, vs2, lmul
      ) && vd != vs2));
      vlmax = lmul * VLEN / (8 << sew);
    end else if (kind < 70) begin
      // Widening add and subtract
      op = widen_ops[$urandom_range(widen_ops.size()-1)];
      sew = $urandom_range(2);
      lmul = rand_lmul(4);
      base.wide_dst = 1'b1;
      base.wide_vs2 = ($urandom_range(1) != 0) && op != INT_WSLL;
      do begin
        vd  = rand_group(2 * lmul);
        vs1 = rand_group(lmul);
        vs2 = rand_group(base.wide_vs2 ? 2 * lmul : lmul);
      end while ((masked && vd == 0) || overlap(
          vd, 2 * lmul, vs1, lmul
      ) || overlap(
          vd, 2 * lmul, vs2, base.wide_vs2 ? 2 * lmul : lmul
      ));
      vlmax = lmul * VLEN / (8 << sew);
    end else if (kind < 78) begin
      // Narrowing shifts
      op = ($urandom_range(1) != 0) ? INT_NSRL : INT_NSRA;
      sew = $urandom_range(2);
      lmul = rand_lmul(4);
      base.narrow = 1'b1;
      do begin
        vd  = rand_group(lmul);
        vs1 = rand_group(lmul);
        vs2 = rand_group(2 * lmul);
      end while ((masked && vd == 0) || overlap(
          vd, lmul, vs2, 2 * lmul
      ));
      vlmax = lmul * VLEN / (8 << sew);
    end else if (kind < 86) begin
      // Zero and sign extension
      op = ($urandom_range(1) != 0) ? INT_ZEXT : INT_SEXT;
      sew = 1 + $urandom_range(2);
      ratio = 1 + $urandom_range(sew - 1);
      lmul = rand_lmul(8);
      base.ext_ratio = 2'(ratio);
      do begin
        vd  = rand_group(lmul);
        vs2 = rand_group((lmul >> ratio) == 0 ? 1 : lmul >> ratio);
      end while ((masked && vd == 0) || overlap(
          vd, lmul, vs2, (lmul >> ratio) == 0 ? 1 : lmul >> ratio
      ));
      vs1   = 0;
      vlmax = lmul * VLEN / (8 << sew);
    end else if (kind < 90) begin
      // Element index
      op   = INT_VID;
      sew  = $urandom_range(3);
      lmul = rand_lmul(8);
      do begin
        vd = rand_group(lmul);
      end while (masked && vd == 0);
      vs1   = 0;
      vs2   = 0;
      vlmax = lmul * VLEN / (8 << sew);
    end else begin
      // Mask logicals
      op = logic_ops[$urandom_range(logic_ops.size()-1)];
      sew = $urandom_range(3);
      lmul = 1;
      masked = 1'b0;
      vd = $urandom_range(NUM_PREGS - 1);
      vs1 = $urandom_range(NUM_PREGS - 1);
      vs2 = $urandom_range(NUM_PREGS - 1);
      vlmax = VLEN;
    end

    base.op = uop_code_t'(op);
    base.sew = ew_e'(sew);
    base.masked = masked;
    base.vl = rand_vl(vlmax);
    base.vstart = rand_vstart(base.vl);
    base.scalar_op = (form != 0) && !is_mask_logic(op) && op != INT_VID && op != INT_ZEXT &&
        op != INT_SEXT && !is_unary_bit_op(op);
    base.scalar = rand_scalar(form == 2);

    // The immediates of vror.vi and vwsll.vi are unsigned, six and five bits wide
    if (op == INT_ROR && form == 2) base.scalar = xlen_t'($urandom_range(63));
    if (op == INT_WSLL && form == 2) base.scalar = xlen_t'($urandom_range(31));
    base.rd_vs1 = op != INT_VID && op != INT_ZEXT && op != INT_SEXT && !is_unary_bit_op(op);
    base.rd_vs2 = op != INT_VID && op != INT_MV && !(op == INT_MERGE && !masked);

    op_hits[op]++;
    sew_hits[sew]++;
    if (masked) masked_hits++;

    if (is_mask_logic(op)) begin
      int unsigned words;
      words = (base.vl > 256 || $urandom_range(1) != 0) ? 2 : 1;
      for (int unsigned w = 0; w < words; w++) begin
        uop_t uop;
        uop = base;
        uop.eg = uop_eg_t'(w);
        uop.vd_word = word_idx_t'(2 * vd + w);
        uop.vs1_word = word_idx_t'(2 * vs1 + w);
        uop.vs2_word = word_idx_t'(2 * vs2 + w);
        uop.rd_vd = 1'b1;
        uop.mask_dst = 1'b1;
        uop.mask_first = 1'b1;
        uop.mask_last = 1'b1;
        push_uop(PORT_INT, uop);
      end
    end else if (is_compare(op)) begin
      int unsigned bits_per_eg;
      bits_per_eg = 8 >> sew;
      for (int unsigned eg = 0; eg < 2 * lmul; eg++) begin
        uop_t uop;
        uop = base;
        uop.eg = uop_eg_t'(eg);
        uop.vs1_word = word_idx_t'(2 * vs1 + eg);
        uop.vs2_word = word_idx_t'(2 * vs2 + eg);
        uop.vd_word = word_idx_t'(2 * vd + (eg * bits_per_eg) / 64);
        uop.mask_dst = 1'b1;
        uop.mask_first = ((eg * bits_per_eg) % 64) == 0;
        uop.mask_last = (((eg + 1) * bits_per_eg) % 64) == 0 || eg == 2 * lmul - 1;
        uop.rd_vd = uop.mask_first;
        push_uop(PORT_INT, uop);
      end
    end else if (base.wide_dst) begin
      for (int unsigned eg = 0; eg < 4 * lmul; eg++) begin
        uop_t uop;
        uop = base;
        uop.eg = uop_eg_t'(eg);
        uop.src_part = 3'(eg % 2);
        uop.vd_word = word_idx_t'(2 * vd + eg);
        uop.vs1_word = word_idx_t'(2 * vs1 + eg / 2);
        uop.vs2_word = word_idx_t'(base.wide_vs2 ? 2 * vs2 + eg : 2 * vs2 + eg / 2);
        push_uop(PORT_INT, uop);
      end
    end else begin
      for (int unsigned eg = 0; eg < 2 * lmul; eg++) begin
        uop_t uop;
        uop = base;
        uop.eg = uop_eg_t'(eg);
        uop.vd_word = word_idx_t'(2 * vd + eg);
        uop.vs1_word = word_idx_t'(2 * vs1 + eg);
        if (base.narrow) begin
          uop.vs2_word = word_idx_t'(2 * vs2 + 2 * eg);
        end else if (op == INT_ZEXT || op == INT_SEXT) begin
          uop.vs2_word = word_idx_t'(2 * vs2 + (eg >> ratio));
          uop.src_part = 3'(eg % (1 << ratio));
        end else begin
          uop.vs2_word = word_idx_t'(2 * vs2 + eg);
        end
        push_uop(PORT_INT, uop);
      end
    end
    commit_insn(is_fixed_point(op));
  endfunction

  function automatic void add_random();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 12) begin
      add_raw_read($urandom_range(NUM_WORDS - 1));
    end else if (pick < 22) begin
      add_raw_write($urandom_range(NUM_WORDS - 1), $urandom_range(3) == 0);
    end else if (pick < 32 && !int_only) begin
      add_fpu_insn();
    end else if (pick < 38 && !int_only) begin
      add_fma_insn();
    end else begin
      add_int_insn();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Issue, as a sequencer with hazard checks and credits
  // ---------------------------------------------------------------------------

  function automatic bit reads_word(input tb_uop entry, input int word);
    foreach (entry.reads[i]) begin
      if (entry.reads[i] == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit can_issue(input tb_uop cand);
    foreach (window[i]) begin
      tb_uop older;
      older = window[i];
      if (older.seq >= cand.seq) break;
      if (older.insn == cand.insn) continue;
      if (!older.write_done && older.write_word >= 0 && reads_word(cand, older.write_word))
        return 0;
      if (!older.read_done && cand.write_word >= 0 && reads_word(older, cand.write_word)) return 0;
      if (!older.write_done && older.write_word >= 0 && older.write_word == cand.write_word)
        return 0;
      if (cand.mask_dst && older.mask_dst && !older.write_done) return 0;
    end
    return 1'b1;
  endfunction

  function automatic bit has_credit(input lane_port_e port);
    int unsigned returned;
    returned = is_raw_write(port) ? min_count(write_count[port]) : min_count(read_count[port]);
    return (issued[port] - returned) < Credits;
  endfunction

  function automatic string uop_text(input uop_t uop);
    return $sformatf(
        {
          "%s e%0d vd %0d vs1 %0d vs2 %0d eg %0d vstart %0d vl %0d masked %0d",
          " scalar %0d/%h wide %0d/%0d narrow %0d ext %0d part %0d mask %0d%0d%0d"
        },
        int_op_e'(uop.op),
        8 << uop.sew,
        uop.vd_word,
        uop.vs1_word,
        uop.vs2_word,
        uop.eg,
        uop.vstart,
        uop.vl,
        uop.masked,
        uop.scalar_op,
        uop.scalar,
        uop.wide_dst,
        uop.wide_vs2,
        uop.narrow,
        uop.ext_ratio,
        uop.src_part,
        uop.mask_dst,
        uop.mask_first,
        uop.mask_last
    );
  endfunction

  // Apply an issued entry to the model and drive it
  function automatic void issue(input tb_uop entry);
    entry.issued = 1'b1;
    issued[entry.port]++;
    await_read[entry.port].push_back(entry);
    await_write[entry.port].push_back(entry);
    unique case (entry.port)
      PORT_LSU_RD, PORT_XLN_RD: begin
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          expect_data[entry.port][lane].push_back(model[lane][entry.rd.word]);
          expect_known[entry.port][lane].push_back(known[lane][entry.rd.word]);
        end
        expect_note[entry.port].push_back(last_writer[entry.rd.word]);
        if (entry.port == PORT_LSU_RD) begin
          lsu_rd_valid = 1'b1;
          lsu_rd = entry.rd;
        end else begin
          xln_rd_valid = 1'b1;
          xln_rd = entry.rd;
        end
      end
      PORT_LSU_WR, PORT_XLN_WR: begin
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          word_t bits;
          bits = '0;
          for (int unsigned j = 0; j < 8; j++) begin
            if (entry.wr[lane].be[j]) bits[8*j+:8] = 8'hff;
          end
          model[lane][entry.wr[lane].word] = (model[lane][entry.wr[lane].word] & ~bits)
                                             | (entry.wr[lane].data & bits);
          known[lane][entry.wr[lane].word] |= bits;
        end
        last_writer[entry.wr[0].word] = $sformatf("raw write insn %0d", entry.insn);
        if (entry.port == PORT_LSU_WR) begin
          lsu_wr_valid = 1'b1;
          for (int unsigned lane = 0; lane < NUM_LANES; lane++) lsu_wr[lane] = entry.wr[lane];
        end else begin
          xln_wr_valid = 1'b1;
          for (int unsigned lane = 0; lane < NUM_LANES; lane++) xln_wr[lane] = entry.wr[lane];
        end
      end
      default: begin
        uop_t uop;
        uop = entry.uop;
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          effect_t effect;
          if (entry.unknown) begin
            // Only the enables are predicted, so the written bits become unknown
            effect = exec_enables(lane, uop, model[lane]);
            known[lane][uop.vd_word] &= ~effect.enable;
            if (entry.port == PORT_FPU) begin
              expect_fflags[lane].push_back('0);
              expect_fflags_check[lane].push_back(1'b0);
            end
          end else if (entry.port == PORT_FPU) begin
            logic [4:0] flags;
            if (is_narrow_f16_int8(uop)) begin
              effect = exec_narrow_f16_int8(lane, uop, model[lane], flags);
            end else begin
              effect = exec_fpu(lane, uop, model[lane], flags);
            end
            expect_fflags[lane].push_back(flags);
            expect_fflags_check[lane].push_back(1'b1);
          end else if (entry.port == PORT_FMA) begin
            logic [4:0] flags;
            effect = exec_fma_unit_mul(lane, uop, model[lane], flags);
            expect_fma_fflags[lane].push_back(flags);
          end else begin
            effect = exec_int(lane, uop, model[lane]);
          end
          if (entry.port == PORT_INT) begin
            expect_vxsat_allowed[lane].push_back(is_fixed_point(int_op_e'(uop.op)));
          end
          if (entry.unknown) begin
            continue;
          end
          if (uop.mask_dst) begin
            word_t start;
            start = uop.mask_first ? (uop.rd_vd ? model[lane][uop.vd_word] : '0) : mask_acc[lane];
            mask_acc[lane] = (start & ~effect.enable) | (effect.data & effect.enable);
            if (uop.mask_last) begin
              model[lane][uop.vd_word] = mask_acc[lane];
              known[lane][uop.vd_word] = '1;
            end
          end else begin
            model[lane][uop.vd_word] = (model[lane][uop.vd_word] & ~effect.enable)
                                       | (effect.data & effect.enable);
            known[lane][uop.vd_word] |= effect.enable;
          end
        end
        if (!uop.mask_dst || uop.mask_last) begin
          last_writer[uop.vd_word] = $sformatf("insn %0d %s", entry.insn, uop_text(uop));
        end
        if (entry.port == PORT_FPU) begin
          fpu_valid = 1'b1;
          fpu_uop   = uop;
        end else if (entry.port == PORT_FMA) begin
          fma_valid = 1'b1;
          fma_uop   = uop;
        end else begin
          int_valid = 1'b1;
          int_uop   = uop;
        end
      end
    endcase
  endfunction

  // Count bank conflicts among the words read in one cycle, for the summary
  function automatic void note_conflicts(input tb_uop entry);
    int unsigned banks[4];
    foreach (entry.reads[i]) begin
      banks[word_bank(word_idx_t'(entry.reads[i]))]++;
    end
    foreach (banks[b]) begin
      if (banks[b] > 1) conflict_hits++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle checks and issue, all at the falling edge
  // ---------------------------------------------------------------------------

  lane_port_e active_ports[] = '{
      PORT_INT,
      PORT_FPU,
      PORT_FMA,
      PORT_LSU_RD,
      PORT_XLN_RD,
      PORT_LSU_WR,
      PORT_XLN_WR
  };
  bit run_traffic;
  bit int_only;
  bit expect_first_issue;

  function automatic void idle_inputs();
    fma_valid = 1'b0;
    fpu_valid = 1'b0;
    int_valid = 1'b0;
    lsu_rd_valid = 1'b0;
    xln_rd_valid = 1'b0;
    lsu_wr_valid = 1'b0;
    xln_wr_valid = 1'b0;
    fma_uop = '0;
    fpu_uop = '0;
    int_uop = '0;
    lsu_rd = '0;
    xln_rd = '0;
    lsu_wr = '0;
    xln_wr = '0;
  endfunction

  function automatic void check_reports();
    string lsu_note;
    string xln_note;
    lsu_note = "";
    xln_note = "";
    if (lsu_rd_data_valid[0] && expect_note[PORT_LSU_RD].size() != 0) begin
      lsu_note = expect_note[PORT_LSU_RD].pop_front();
    end
    if (xln_rd_data_valid[0] && expect_note[PORT_XLN_RD].size() != 0) begin
      xln_note = expect_note[PORT_XLN_RD].pop_front();
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (report[lane].read_done[port]) read_count[port][lane]++;
        if (report[lane].write_done[port]) write_count[port][lane]++;
        if (read_count[port][lane] > issued[port]) begin
          error($sformatf("lane %0d port %0d read_done without a micro-op", lane, port));
          read_count[port][lane] = issued[port];
        end
        if (write_count[port][lane] > issued[port]) begin
          error($sformatf("lane %0d port %0d write_done without a micro-op", lane, port));
          write_count[port][lane] = issued[port];
        end
      end
      if (write_count[PORT_INT][lane] > read_count[PORT_INT][lane]
          || write_count[PORT_FPU][lane] > read_count[PORT_FPU][lane]
          || write_count[PORT_FMA][lane] > read_count[PORT_FMA][lane]) begin
        error($sformatf("lane %0d write_done ahead of read_done", lane));
      end
      // Only fixed-point micro-ops may saturate
      if (report[lane].write_done[PORT_INT] && expect_vxsat_allowed[lane].size() != 0) begin
        if (!expect_vxsat_allowed[lane].pop_front() && report[lane].int_vxsat) begin
          error($sformatf("lane %0d reports vxsat for a micro-op that cannot saturate", lane));
        end
      end else if (report[lane].int_vxsat) begin
        error($sformatf("lane %0d reports vxsat without a cause", lane));
      end
      if (report[lane].write_done[PORT_FMA] && expect_fma_fflags[lane].size() != 0) begin
        logic [4:0] expected;
        expected = expect_fma_fflags[lane].pop_front();
        if (report[lane].fma_fflags !== expected) begin
          error($sformatf(
                "lane %0d FMA flags %b expected %b", lane, report[lane].fma_fflags, expected));
        end else begin
          passed++;
        end
      end else if (report[lane].fma_fflags != '0) begin
        error($sformatf("lane %0d reports FMA flags without a cause", lane));
      end

      // FP flags come with each FPU write_done
      if (report[lane].write_done[PORT_FPU] && expect_fflags[lane].size() != 0) begin
        logic [4:0] expected;
        expected = expect_fflags[lane].pop_front();
        if (!expect_fflags_check[lane].pop_front()) begin
          // Flags of unmodelled conversions and divides are not predicted
        end else if (report[lane].fpu_fflags !== expected) begin
          error($sformatf(
                "lane %0d FPU flags %b expected %b", lane, report[lane].fpu_fflags, expected));
        end else begin
          passed++;
        end
      end else if (report[lane].fpu_fflags != '0) begin
        error($sformatf("lane %0d reports FPU flags without a cause", lane));
      end

      // Raw read data in request order
      if (lsu_rd_data_valid[lane]) begin
        if (expect_data[PORT_LSU_RD][lane].size() == 0) begin
          error($sformatf("lane %0d unexpected LSU read data", lane));
        end else begin
          word_t expected;
          word_t care;
          expected = expect_data[PORT_LSU_RD][lane].pop_front();
          care = expect_known[PORT_LSU_RD][lane].pop_front();
          if (((lsu_rd_data[lane] ^ expected) & care) != '0) begin
            error($sformatf(
                  "lane %0d LSU read got %h expected %h, last written by %s",
                  lane,
                  lsu_rd_data[lane],
                  expected,
                  lsu_note
                  ));
          end else begin
            passed++;
          end
        end
      end
      if (xln_rd_data_valid[lane]) begin
        if (expect_data[PORT_XLN_RD][lane].size() == 0) begin
          error($sformatf("lane %0d unexpected cross-lane read data", lane));
        end else begin
          word_t expected;
          word_t care;
          expected = expect_data[PORT_XLN_RD][lane].pop_front();
          care = expect_known[PORT_XLN_RD][lane].pop_front();
          if (((xln_rd_data[lane] ^ expected) & care) != '0) begin
            error($sformatf(
                  "lane %0d cross-lane read got %h expected %h, last written by %s",
                  lane,
                  xln_rd_data[lane],
                  expected,
                  xln_note
                  ));
          end else begin
            passed++;
          end
        end
      end
    end

    // Release entries once every lane has reported them
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      int unsigned reads_seen;
      int unsigned writes_seen;
      reads_seen  = min_count(read_count[port]);
      writes_seen = min_count(write_count[port]);
      while (issued[port] - await_read[port].size() < reads_seen) begin
        tb_uop entry;
        entry = await_read[port].pop_front();
        entry.read_done = 1'b1;
      end
      while (issued[port] - await_write[port].size() < writes_seen) begin
        tb_uop entry;
        entry = await_write[port].pop_front();
        entry.write_done = 1'b1;
      end
    end
    while (window.size() != 0 && window[0].read_done && window[0].write_done) begin
      void'(window.pop_front());
    end
  endfunction

  function automatic void drive_issue();
    bit progress;
    idle_inputs();
    progress = 1'b0;
    foreach (active_ports[i]) begin
      lane_port_e port;
      port = active_ports[i];
      if (todo[port].size() != 0 && has_credit(
              port
          ) && $urandom_range(
              99
          ) < issue_percent[port] && can_issue(
              todo[port][0]
          )) begin
        tb_uop entry;
        entry = todo[port].pop_front();
        note_conflicts(entry);
        issue(entry);
        progress = 1'b1;
      end
    end
    if (progress || window.size() == 0) begin
      stall_cycles = 0;
    end else begin
      stall_cycles++;
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      check_reports();
      if (run_traffic) drive_issue();
      else idle_inputs();
      if (expect_first_issue) begin
        expect_first_issue = 1'b0;
        if (!(lsu_wr_valid || xln_wr_valid)) begin
          error("no write issued in the first cycle after reset");
        end
      end
      if (stall_cycles > StallLimit) begin
        error("no progress, the lane appears to hang");
        stall_cycles = 0;
        window.delete();
        foreach (todo[p]) todo[p].delete();
      end
    end
  end

  // Check that outputs stay idle in reset
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (lsu_rd_data_valid[lane] || xln_rd_data_valid[lane] || report[lane] != '0) begin
          error($sformatf("lane %0d drives a valid output or report in reset", lane));
        end
      end
    end
  end

  // Record issue and completion cycles on lane 0 for the paired read test
  int unsigned probe_uop_issue;
  int unsigned probe_uop_done;
  int unsigned probe_read_issue;
  int unsigned probe_read_done;

  always @(posedge clk) begin
    if (int_valid) probe_uop_issue = cycle;
    if (report[0].read_done[PORT_INT]) probe_uop_done = cycle;
    if (lsu_rd_valid || xln_rd_valid) probe_read_issue = cycle;
    if (lsu_rd_data_valid[0] || xln_rd_data_valid[0]) probe_read_done = cycle;
  end

  // A plain micro-op reads no upper vs2 word, so a raw read of that word in the same cycle
  // finds its bank free. Each must then take exactly as long as when it runs alone.
  task automatic run_paired_reads(input int unsigned trials);
    foreach (active_ports[i]) issue_percent[active_ports[i]] = 100;
    for (int unsigned trial = 0; trial < trials; trial++) begin
      uop_t uop;
      int unsigned source;
      int unsigned alone_uop;
      int unsigned alone_read;
      int unsigned paired_uop;
      int unsigned paired_read;

      // Build vadd.vx at e64 on word 0 of a random source register
      source = $urandom_range(31);
      uop = '0;
      uop.op = uop_code_t'(INT_ADD);
      uop.sew = ew_e'(3);
      uop.vs2_word = word_idx_t'(2 * source);
      uop.vd_word = word_idx_t'(2 * ((source + 1 + $urandom_range(29)) % 32));
      uop.rd_vs1 = 1'b1;
      uop.rd_vs2 = 1'b1;
      uop.scalar_op = 1'b1;
      uop.scalar = rand_scalar(1'b0);
      uop.vl = vl_t'(VLEN / 64);

      // Time each alone, then both in one cycle
      push_uop(PORT_INT, uop);
      commit_insn(1'b0);
      wait_drained();
      alone_uop = probe_uop_done - probe_uop_issue;
      add_raw_read(2 * source + 1);
      wait_drained();
      alone_read = probe_read_done - probe_read_issue;
      push_uop(PORT_INT, uop);
      commit_insn(1'b0);
      add_raw_read(2 * source + 1);
      wait_drained();
      paired_uop  = probe_uop_done - probe_uop_issue;
      paired_read = probe_read_done - probe_read_issue;
      if (paired_uop != alone_uop || paired_read != alone_read) begin
        error($sformatf(
              "v%0d word 0 micro-op and word 1 read took %0d and %0d cycles together, %0d and %0d alone",
              source,
              paired_uop,
              paired_read,
              alone_uop,
              alone_read
              ));
      end else begin
        passed++;
      end
    end
    $display("phase 3: %0d paired operand reads done, %0d checks passed, %0d failed", trials,
             passed, failed);
  endtask

  // Write completions of lane 0 per port, for the throughput phase
  int unsigned done_first[NUM_PORTS];
  int unsigned done_last [NUM_PORTS];

  always @(posedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (report[0].write_done[port]) begin
        if (done_first[port] == 0) done_first[port] = cycle;
        done_last[port] = cycle;
      end
    end
  end

  // Sixteen micro-ops of one latency, each reading one word of its own bank, must leave the port
  // at one per cycle
  task automatic run_back_to_back(input lane_port_e port, input uop_code_t op, input ew_e sew,
                                  input bit wide_dst, input bit unknown);
    uop_t base;
    int unsigned span;
    base = '0;
    base.op = op;
    base.sew = sew;
    base.wide_dst = wide_dst;
    base.rd_vs1 = 1'b1;
    base.rd_vs2 = 1'b1;
    base.scalar_op = 1'b1;
    base.scalar = (port == PORT_FMA) ? 64'h3ff0_0000_0000_0000 : 64'h1;
    base.vl = vl_t'(8 * VLEN / (8 << sew));
    foreach (active_ports[i]) issue_percent[active_ports[i]] = 100;
    for (int unsigned eg = 0; eg < 16; eg++) begin
      uop_t uop;
      uop = base;
      uop.eg = uop_eg_t'(eg);
      uop.vd_word = word_idx_t'(32 + eg);
      uop.vs2_word = word_idx_t'(wide_dst ? 16 + eg / 2 : 16 + eg);
      uop.src_part = 3'(eg % 2);
      push_uop(port, uop);
    end
    done_first[port] = 0;
    commit_insn(unknown);
    wait_drained();
    span = done_last[port] - done_first[port] + 1;
    if (span > 17) begin
      error($sformatf("port %0d op %0d: 16 micro-ops took %0d cycles to write back", port, op, span
            ));
    end else begin
      passed++;
    end
    $display("phase 4: port %0d op %0d e%0d, 16 micro-ops written back over %0d cycles", port, op,
             8 << sew, span);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  function automatic void clear_bookkeeping();
    window.delete();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      todo[port].delete();
      if (port < NUM_LANES) begin
        expect_fflags[port].delete();
        expect_fflags_check[port].delete();
        expect_vxsat_allowed[port].delete();
        expect_fma_fflags[port].delete();
      end
      await_read[port].delete();
      await_write[port].delete();
      issued[port] = 0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        expect_data[port][lane].delete();
        expect_known[port][lane].delete();
        expect_note[port].delete();
        read_count[port][lane]  = 0;
        write_count[port][lane] = 0;
      end
    end
    stall_cycles = 0;
    for (int unsigned word = 0; word < NUM_WORDS; word++) begin
      gen_known[word] = 1'b0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) known[lane][word] = '0;
    end
  endfunction

  function automatic void shuffle_timing();
    foreach (active_ports[i]) begin
      issue_percent[active_ports[i]] = ($urandom_range(3) == 0) ? 100 : 20 + $urandom_range(80);
    end
  endfunction

  task automatic wait_drained();
    while (window.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic init_registers();
    for (int unsigned word = 0; word < NUM_WORDS; word++) begin
      add_raw_write(word, 1'b1);
    end
  endtask

  task automatic run_random(input int unsigned count, input string phase);
    for (int unsigned n = 0; n < count; n++) begin
      while (window.size() >= WindowLimit) @(negedge clk);
      add_random();
      if ((n + 1) % 1000 == 0) begin
        $display("%s: %0d of %0d instructions queued, %0d checks passed, %0d failed", phase, n + 1,
                 count, passed, failed);
        shuffle_timing();
      end
    end
  endtask

  task automatic sweep_registers(input string phase);
    for (int unsigned word = 0; word < NUM_WORDS; word++) add_raw_read(word);
    wait_drained();
    $display("%s: register sweep done, %0d checks passed, %0d failed", phase, passed, failed);
  endtask

  task automatic check_counts(input string phase);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (read_count[port][lane] != issued[port] || write_count[port][lane] != issued[port]) begin
          error($sformatf(
                "%s: lane %0d port %0d issued %0d read_done %0d write_done %0d",
                phase,
                lane,
                port,
                issued[port],
                read_count[port][lane],
                write_count[port][lane]
                ));
        end else begin
          passed++;
        end
      end
    end
  endtask

  function automatic void check_generated(input int_op_e op);
    if (!op_hits.exists(op)) error($sformatf("operation %s never generated", op.name()));
    else passed++;
  endfunction

  initial begin
    int unsigned count;
    if (!$value$plusargs("insns=%d", count)) count = 4000;
    int_only = $test$plusargs("int_only");
    idle_inputs();
    clear_bookkeeping();
    run_traffic = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    conflict_hits = 0;
    masked_hits = 0;
    fma_hits = 0;
    next_seq = 0;
    next_insn = 0;
    new_unit_percent = 25;
    narrow_flag_hits = 0;
    shuffle_timing();

    expect_first_issue = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    run_traffic = 1'b1;
    $display("phase 1: register initialization");
    init_registers();
    run_random(count / 2, "phase 1");
    wait_drained();
    sweep_registers("phase 1");
    check_counts("phase 1");

    // Reset in mid-traffic, then write in the first cycle after release
    $display("phase 2: reset with traffic in flight");
    for (int unsigned n = 0; n < 40; n++) add_random();
    repeat (20) @(posedge clk);
    rst_n = 1'b0;
    run_traffic = 1'b0;
    clear_bookkeeping();
    idle_inputs();
    repeat (3) @(posedge clk);
    foreach (active_ports[i]) issue_percent[active_ports[i]] = 100;
    init_registers();
    rst_n = 1'b1;
    run_traffic = 1'b1;
    expect_first_issue = 1'b1;
    repeat (2) @(posedge clk);
    shuffle_timing();
    run_random(count / 2, "phase 2");
    wait_drained();
    sweep_registers("phase 2");
    check_counts("phase 2");

    $display("phase 3: paired operand reads on free banks");
    run_paired_reads(16);
    sweep_registers("phase 3");

    // Rate of each port at one latency, then mixed latencies at full issue rate
    $display("phase 4: back-to-back micro-ops and mixed unit latencies");
    run_back_to_back(PORT_INT, uop_code_t'(INT_ADD), EW32, 1'b0, 1'b0);
    run_back_to_back(PORT_FPU, uop_code_t'(FPU_SGNJ), EW32, 1'b0, 1'b0);
    run_back_to_back(PORT_FMA, uop_code_t'(FMA_MUL), EW64, 1'b0, 1'b0);
    run_back_to_back(PORT_INT, uop_code_t'(INT_MUL), EW16, 1'b0, 1'b0);
    run_back_to_back(PORT_INT, uop_code_t'(INT_WMULU), EW8, 1'b1, 1'b0);
    run_back_to_back(PORT_INT, uop_code_t'(INT_CLMULH), EW64, 1'b0, 1'b0);
    run_back_to_back(PORT_INT, uop_code_t'(INT_ROR), EW16, 1'b0, 1'b0);
    run_back_to_back(PORT_INT, uop_code_t'(INT_WSLL), EW8, 1'b1, 1'b0);
    run_back_to_back(PORT_FPU, uop_code_t'(FPU_CVT_F_X), EW32, 1'b0, 1'b1);
    run_back_to_back(PORT_FPU, uop_code_t'(FPU_CVT_F_F), EW16, 1'b1, 1'b1);
    new_unit_percent = 70;
    run_random(count / 4, "phase 4");
    wait_drained();
    new_unit_percent = 25;
    sweep_registers("phase 4");
    check_counts("phase 4");

    $display("coverage: %0d masked instructions, %0d same-bank operand pairs", masked_hits,
             conflict_hits);
    $display("coverage: SEW 8/16/32/64 instructions %0d/%0d/%0d/%0d", sew_hits[0], sew_hits[1],
             sew_hits[2], sew_hits[3]);
    foreach (plain_ops[i]) check_generated(plain_ops[i]);
    foreach (compare_ops[i]) check_generated(compare_ops[i]);
    foreach (widen_ops[i]) check_generated(widen_ops[i]);
    foreach (bit_ops[i]) check_generated(bit_ops[i]);
    foreach (logic_ops[i]) check_generated(logic_ops[i]);
    foreach (other_ops[i]) check_generated(other_ops[i]);
    foreach (fpu_ops[i]) begin
      if (int_only) break;
      if (!fpu_hits.exists(fpu_ops[i])) error($sformatf("%s never generated", fpu_ops[i].name()));
      else passed++;
    end
    if (fma_hits == 0 && !int_only) error("no FMA multiply generated");
    foreach (multiply_ops[i]) check_generated(multiply_ops[i]);
    foreach (widen_multiply_ops[i]) check_generated(widen_multiply_ops[i]);
    foreach (divide_int_ops[i]) check_generated(divide_int_ops[i]);
    foreach (carry_less_ops[i]) check_generated(carry_less_ops[i]);
    foreach (fixed_ops[i]) check_generated(fixed_ops[i]);
    if (!int_only) begin
      foreach (divide_ops[i]) begin
        if (!fpu_hits.exists(divide_ops[i]))
          error($sformatf("%s never generated", divide_ops[i].name()));
        else passed++;
      end
    end
    if (!int_only) begin
      foreach (convert_ops[i]) begin
        if (!fpu_hits.exists(convert_ops[i]))
          error($sformatf("%s never generated", convert_ops[i].name()));
        else passed++;
      end
      if (narrow_flag_hits == 0) error("no narrowing conversion to 8-bit integers generated");
      else passed++;
    end
    $display("coverage: %0d integer and %0d FPU operations, %0d FMA multiplies generated",
             op_hits.num(), fpu_hits.num(), fma_hits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lane test failed");
    $finish;
  end

  // Stop at the first failure under +stop_on_fail
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(posedge clk) begin
    if (stop_on_fail && failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "lane: stopped at the first failure");
    end
  end

  // Watchdog
  initial begin
    #50ms;
    $display("ERROR: simulation timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "lane test timed out");
  end

endmodule
