// Permute and reduction unit testbench

module tb_spw_permute;
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_fp_pkg::*;
  import spw_ref_fp_pkg::*;
  import spw_ref_pkg::*;

  localparam int unsigned LaneWords = 128;
  localparam int unsigned AccReg = 48;
  localparam int unsigned Timeout = 20000;
  localparam int unsigned WriteCredits = 8;
  localparam logic [6:0] OpcodeV = 7'b1010111;

  // Case kinds
  typedef enum int {
    C_SLIDEUP,
    C_SLIDEDOWN,
    C_SLIDE1UP,
    C_SLIDE1DOWN,
    C_FSLIDE1UP,
    C_FSLIDE1DOWN,
    C_GATHER_VV,
    C_GATHER_VX,
    C_GATHER_VI,
    C_GATHEREI16,
    C_COMPRESS,
    C_IOTA,
    C_CPOP,
    C_FIRST,
    C_MSBF,
    C_MSIF,
    C_MSOF,
    C_ORDERED,
    C_COMBINE_INT,
    C_COMBINE_FP,
    C_MV_X_S,
    C_FMV_F_S,
    C_MV_S_X,
    C_FMV_S_F,
    C_MV_NR,
    C_RESHUFFLE,
    C_KINDS
  } case_e;

  logic clk;
  logic rst_n;

  logic insn_valid;
  logic insn_ready;
  vinsn_t insn;
  logic done_valid;
  iid_t done_iid;
  logic [EG_IDX_W:0] done_words;
  fflags_t done_fflags;
  logic scalar_valid;
  scalar_result_t scalar;
  logic lane_rd_valid;
  raw_rd_t lane_rd;
  logic [NUM_LANES-1:0] lane_rd_data_valid;
  lane_word_t [NUM_LANES-1:0] lane_rd_data;
  logic lane_wr_valid;
  raw_wr_t [NUM_LANES-1:0] lane_wr;
  lane_report_t [NUM_LANES-1:0] lane_report;

  spw_permute_unit u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .insn_valid_i        (insn_valid),
      .insn_ready_o        (insn_ready),
      .insn_i              (insn),
      .done_valid_o        (done_valid),
      .done_iid_o          (done_iid),
      .done_words_o        (done_words),
      .done_fflags_o       (done_fflags),
      .scalar_valid_o      (scalar_valid),
      .scalar_o            (scalar),
      .lane_rd_valid_o     (lane_rd_valid),
      .lane_rd_o           (lane_rd),
      .lane_rd_data_valid_i(lane_rd_data_valid),
      .lane_rd_data_i      (lane_rd_data),
      .lane_wr_valid_o     (lane_wr_valid),
      .lane_wr_o           (lane_wr),
      .lane_report_i       (lane_report)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Memory callback, never used by these instructions
  class no_memory extends ref_mem_cb;
    virtual function int translate(longint unsigned vaddr, bit is_store,
                                   output longint unsigned paddr);
      paddr = vaddr;
      return 2;
    endfunction
    virtual function bit read_byte(longint unsigned paddr, output byte unsigned value);
      value = 0;
      return 1;
    endfunction
    virtual function bit write_byte(longint unsigned paddr, byte unsigned value);
      return 1;
    endfunction
  endclass

  // Lane model behind the raw ports
  logic [63:0] lane_mem[NUM_LANES][LaneWords];
  int cycle;
  int writes_seen;
  int read_due[NUM_LANES][$];
  logic [63:0] read_data[NUM_LANES][$];
  int write_due[NUM_LANES][$];
  int latest_read[NUM_LANES];
  int latest_write[NUM_LANES];
  int jitter;
  int credit_errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_rd_data_valid[lane] <= 1'b0;
      lane_report[lane] <= '0;
      if (!rst_n) begin
        read_due[lane].delete();
        read_data[lane].delete();
        write_due[lane].delete();
      end else if (lane_rd_valid) begin
        latest_read[lane] = (latest_read[lane] > cycle ? latest_read[lane] : cycle)
            + 1 + $urandom_range(0, jitter);
        read_due[lane].push_back(latest_read[lane]);
        read_data[lane].push_back(lane_mem[lane][lane_rd.word]);
      end
      if (read_due[lane].size() != 0 && read_due[lane][0] <= cycle) begin
        void'(read_due[lane].pop_front());
        lane_rd_data_valid[lane] <= 1'b1;
        lane_rd_data[lane] <= read_data[lane].pop_front();
      end
      if (lane_wr_valid) begin
        for (int b = 0; b < 8; b++) begin
          if (lane_wr[lane].be[b]) begin
            lane_mem[lane][lane_wr[lane].word][b*8+:8] = lane_wr[lane].data[b*8+:8];
          end
        end
        latest_write[lane] = (latest_write[lane] > cycle ? latest_write[lane] : cycle)
            + 1 + $urandom_range(0, jitter + 1);
        write_due[lane].push_back(latest_write[lane]);

        // Count writes past the issuer's credits, which would overflow the lane's queue
        if (write_due[lane].size() > WriteCredits) begin
          credit_errors++;
          if (credit_errors == 1) begin
            $display("permute: lane %0d holds %0d writes without write_done at cycle %0d", lane,
                     write_due[lane].size(), cycle);
          end
        end
      end
      if (write_due[lane].size() != 0 && write_due[lane][0] <= cycle) begin
        void'(write_due[lane].pop_front());
        lane_report[lane].write_done[PORT_XLN_WR] <= 1'b1;
        lane_report[lane].read_done[PORT_XLN_WR]  <= 1'b1;
      end
    end
    if (lane_wr_valid) begin
      writes_seen = writes_seen + 1;
    end
  end

  // Lane layout of a register's bytes
  function automatic void stripe_reg(input int r, input layout_e layout,
                                     input byte unsigned bytes[64]);
    for (int w = 0; w < 2; w++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_mem[lane][2*r+w] = '0;
      end
    end
    if (layout == LAYOUT_MASK) begin
      for (int i = 0; i < 512; i++) begin
        int position;
        position = i / 4;
        lane_mem[i%4][2*r+position/64][position%64] = bytes[i/8][i%8];
      end
    end else begin
      int width;
      width = 1 << int'(layout);
      for (int w = 0; w < 2; w++) begin
        for (int j = 0; j < 32; j++) begin
          int element;
          int lane;
          int lane_byte;
          element = j / width;
          lane = element % 4;
          lane_byte = (element / 4) * width + j % width;
          lane_mem[lane][2*r+w][lane_byte*8+:8] = bytes[32*w+j];
        end
      end
    end
  endfunction

  function automatic void unstripe_reg(input int r, input layout_e layout,
                                       output byte unsigned bytes[64]);
    if (layout == LAYOUT_MASK) begin
      for (int i = 0; i < 512; i++) begin
        int position;
        position = i / 4;
        bytes[i/8][i%8] = lane_mem[i%4][2*r+position/64][position%64];
      end
    end else begin
      int width;
      width = 1 << int'(layout);
      for (int w = 0; w < 2; w++) begin
        for (int j = 0; j < 32; j++) begin
          int element;
          int lane;
          int lane_byte;
          element = j / width;
          lane = element % 4;
          lane_byte = (element / 4) * width + j % width;
          bytes[32*w+j] = lane_mem[lane][2*r+w][lane_byte*8+:8];
        end
      end
    end
  endfunction

  // Compare every register with the expected bytes
  function automatic string register_mismatch(input byte unsigned expected[32][64]);
    byte unsigned observed[64];
    for (int r = 0; r < 32; r++) begin
      unstripe_reg(r, layout[r], observed);
      for (int j = 0; j < 64; j++) begin
        if (observed[j] != expected[r][j]) begin
          return $sformatf("v%0d byte %0d is %02h, expected %02h", r, j, observed[j],
                           expected[r][j]);
        end
      end
    end
    return "";
  endfunction

  // Encode an OP-V instruction
  function automatic logic [31:0] encode(input logic [5:0] funct6, input logic vm, input int vs2,
                                         input int vs1, input logic [2:0] funct3, input int vd);
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OpcodeV};
  endfunction

  // Random FP value with a bias to special values
  function automatic logic [63:0] random_fp(input fp_fmt_e fmt);
    logic [63:0] bits;
    int exp_w;
    int man_w;
    int choice;
    logic [63:0] fraction;
    exp_w = exp_width(fmt);
    man_w = man_width(fmt);
    bits = {$urandom, $urandom};
    choice = $urandom_range(0, 15);
    fraction = bits & ((64'd1 << man_w) - 1);
    unique case (choice)
      0: bits = zero(bits[63], fmt);
      1: bits = infinity(bits[63], fmt);
      2: bits = canonical_nan(fmt);
      3: bits = ((fraction >> 2) | 64'd1) | (((64'd1 << exp_w) - 1) << man_w);
      4: bits = fraction | (64'(bits[63]) << (exp_w + man_w));
      5: bits = largest_finite(bits[63], fmt);
      6, 7: begin
        bits = fraction | (64'(exp_bias(fmt) + $urandom_range(0, 3) - 1) << man_w) |
            (64'(bits[62]) << (exp_w + man_w));
      end
      default: ;
    endcase
    return bits & fmt_mask(fmt);
  endfunction

  function automatic fp_fmt_e fmt_of_log(input int sew_log2);
    return (sew_log2 == 1) ? FMT_F16 : (sew_log2 == 2) ? FMT_F32 : FMT_F64;
  endfunction

  // Integer combine of one reduction step at a width
  function automatic logic [63:0] int_combine(input xlane_op_e op, input logic [63:0] a,
                                              input logic [63:0] b, input int width);
    logic [63:0] mask;
    logic signed [63:0] sa;
    logic signed [63:0] sb;
    mask = (width == 64) ? '1 : (64'd1 << width) - 1;
    a = a & mask;
    b = b & mask;
    sa = signed'(a << (64 - width)) >>> (64 - width);
    sb = signed'(b << (64 - width)) >>> (64 - width);
    unique case (op)
      XLN_RED_AND: return a & b;
      XLN_RED_OR: return a | b;
      XLN_RED_XOR: return a ^ b;
      XLN_RED_MINU: return (a < b) ? a : b;
      XLN_RED_MAXU: return (a > b) ? a : b;
      XLN_RED_MIN: return (sa < sb) ? a : b;
      XLN_RED_MAX: return (sa > sb) ? a : b;
      default: return (a + b) & mask;
    endcase
  endfunction

  // State of the run
  ref_model model;
  no_memory memory;
  layout_e layout[32];
  int passed;
  int failed;
  int kind_passed[C_KINDS];
  bit stop_on_fail;
  int scalar_count;
  xlen_t scalar_seen;
  int last_start;
  int last_cycles;
  int resets;
  int skipped;
  int skip_reasons[string];

  always @(posedge clk) begin
    if (scalar_valid) begin
      scalar_count <= scalar_count + 1;
      scalar_seen  <= scalar.value;
    end
  end

  // Issue one instruction and wait for its completion
  task automatic run_insn(input vinsn_t value, output bit timed_out, output int words,
                          output fflags_t flags);
    int start;
    @(negedge clk);
    insn_valid = 1'b1;
    insn = value;
    @(posedge clk);
    while (!insn_ready) @(posedge clk);
    @(negedge clk);
    insn_valid = 1'b0;
    start = cycle;
    timed_out = 1'b0;
    last_start = start;
    while (!done_valid) begin
      @(posedge clk);
      if (cycle - start > Timeout) begin
        timed_out = 1'b1;
        break;
      end
    end
    words = int'(done_words);
    flags = done_fflags;
    last_cycles = cycle - last_start;
    @(negedge clk);
  endtask

  // Report a failure and stop when asked
  function automatic void fail(input int index, input string what);
    failed++;
    $display("case %0d FAIL: %s", index, what);
    if (stop_on_fail) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_spw_permute failed");
    end
  endfunction

  // Count a case that cannot be presented to the unit, with its reason
  function automatic void skip(input string reason);
    skipped++;
    if (skip_reasons.exists(reason)) skip_reasons[reason]++;
    else skip_reasons[reason] = 1;
  endfunction

  // Finish the vmv.x.s that was issued with the reset release
  task automatic check_first_cycle_move();
    int start;
    @(posedge clk);
    while (!insn_ready) @(posedge clk);
    @(negedge clk);
    insn_valid = 1'b0;
    start = cycle;
    while (!done_valid && cycle - start <= Timeout) @(posedge clk);
    @(negedge clk);
    if (cycle - start > Timeout) begin
      fail(-1, "vmv.x.s issued in the first cycle after reset timed out");
    end else if (scalar_count != 1) begin
      fail(-1, $sformatf("vmv.x.s in the first cycle after reset returned %0d scalars", scalar_count));
    end else begin
      passed++;
      $display("permute: vmv.x.s in the first cycle after reset passed");
    end
  endtask

  // Generate, run and check one case
  task automatic run_case(input int index);
    case_e kind;
    int sew_log2;
    int lmul_log2;
    int vlmax;
    int vl;
    int vstart;
    bit vm;
    int vd;
    int vs1;
    int vs2;
    int group;
    logic [31:0] word;
    logic [63:0] rs1;
    logic [63:0] frs1;
    logic [2:0] frm;
    logic [63:0] vtype;
    layout_e want[32];
    bit wanted[32];
    bit conflict;
    vinsn_t value;
    ref_report_t report;
    byte unsigned expected[32][64];
    bit timed_out;
    int words;
    int writes_before;
    int scalars_before;
    fflags_t flags;
    fflags_t expected_flags;
    bit expect_scalar;
    bit is_fp_case;
    int tries;
    int nr_log;
    bit tag_source;
    bit tag_copy;

    // Pick a legal instruction
    tries = 0;
    do begin
      tries++;
      kind = case_e'($urandom_range(0, int'(C_KINDS) - 1));
      is_fp_case = kind inside {C_FSLIDE1UP, C_FSLIDE1DOWN, C_ORDERED, C_COMBINE_FP, C_FMV_F_S,
                                C_FMV_S_F};
      sew_log2 = is_fp_case ? $urandom_range(1, 3) : $urandom_range(0, 3);
      lmul_log2 = $urandom_range(0, 6) - 3;
      if ($urandom_range(0, 3) == 0) lmul_log2 = 3;
      if (lmul_log2 < sew_log2 - 3) lmul_log2 = sew_log2 - 3;
      vlmax = (lmul_log2 >= 0) ? (512 >> (sew_log2 + 3)) << lmul_log2
          : (512 >> (sew_log2 + 3)) >> (-lmul_log2);
      unique case ($urandom_range(
          0, 9
      ))
        0: vl = 0;
        1, 2: vl = vlmax;
        3: vl = $urandom_range(1, 4) > vlmax ? vlmax : $urandom_range(1, 4);
        default: vl = $urandom_range(0, vlmax);
      endcase
      vstart = ($urandom_range(0, 3) == 0) ? $urandom_range(0, vl + 2) : 0;
      vm = $urandom_range(0, 1);
      group = (lmul_log2 > 0) ? (1 << lmul_log2) : 1;
      vd = $urandom_range(0, 31 / group) * group;
      vs2 = $urandom_range(0, 31 / group) * group;
      vs1 = $urandom_range(0, 31);
      if ($urandom_range(0, 4) == 0) vs2 = vd;
      nr_log = $urandom_range(0, 3);
      if (kind == C_MV_NR) begin
        vd  = $urandom_range(0, 31 >> nr_log) << nr_log;
        vs2 = $urandom_range(0, 31 >> nr_log) << nr_log;
      end
      frm = 3'($urandom_range(0, 4));
      unique case ($urandom_range(
          0, 7
      ))
        0: rs1 = 0;
        1: rs1 = 1;
        2: rs1 = 64'(vlmax);
        3: rs1 = 64'(vlmax) + 64'($urandom_range(0, 3));
        4: rs1 = {$urandom, $urandom};
        5: rs1 = 64'(vlmax - 1);
        default: rs1 = 64'($urandom_range(0, vlmax));
      endcase
      frs1 = {$urandom, $urandom};
      if ($urandom_range(0, 3) != 0) begin
        frs1 = random_fp(fmt_of_log(sew_log2)) | ~fmt_mask(fmt_of_log(sew_log2));
      end
      unique case (kind)
        C_SLIDEUP:
        word = encode(6'b001110, vm, vs2, int'(rs1[4:0]), $urandom_range(0, 1) ? 3'd3 : 3'd4, vd);
        C_SLIDEDOWN:
        word = encode(6'b001111, vm, vs2, int'(rs1[4:0]), $urandom_range(0, 1) ? 3'd3 : 3'd4, vd);
        C_SLIDE1UP: word = encode(6'b001110, vm, vs2, 1, 3'd6, vd);
        C_SLIDE1DOWN: word = encode(6'b001111, vm, vs2, 1, 3'd6, vd);
        C_FSLIDE1UP: word = encode(6'b001110, vm, vs2, 1, 3'd5, vd);
        C_FSLIDE1DOWN: word = encode(6'b001111, vm, vs2, 1, 3'd5, vd);
        C_GATHER_VV: word = encode(6'b001100, vm, vs2, vs1, 3'd0, vd);
        C_GATHER_VX: word = encode(6'b001100, vm, vs2, 1, 3'd4, vd);
        C_GATHER_VI: word = encode(6'b001100, vm, vs2, int'(rs1[4:0]), 3'd3, vd);
        C_GATHEREI16: word = encode(6'b001110, vm, vs2, vs1, 3'd0, vd);
        C_COMPRESS: word = encode(6'b010111, 1'b1, vs2, vs1, 3'd2, vd);
        C_IOTA: word = encode(6'b010100, vm, vs1, 5'b10000, 3'd2, vd);
        C_CPOP: word = encode(6'b010000, vm, vs1, 5'b10000, 3'd2, 1);
        C_FIRST: word = encode(6'b010000, vm, vs1, 5'b10001, 3'd2, 1);
        C_MSBF: word = encode(6'b010100, vm, vs1, 5'b00001, 3'd2, vd);
        C_MSIF: word = encode(6'b010100, vm, vs1, 5'b00011, 3'd2, vd);
        C_MSOF: word = encode(6'b010100, vm, vs1, 5'b00010, 3'd2, vd);
        C_ORDERED: begin
          if ($urandom_range(0, 1)) word = encode(6'b000011, vm, vs2, vs1, 3'd1, vd);
          else word = encode(6'b110011, vm, vs2, vs1, 3'd1, vd);
        end
        C_MV_X_S: word = encode(6'b010000, 1'b1, vs2, 0, 3'd2, 10);
        C_FMV_F_S: word = encode(6'b010000, 1'b1, vs2, 0, 3'd1, 10);
        C_MV_S_X: word = encode(6'b010000, 1'b1, 0, 1, 3'd6, vd);
        C_FMV_S_F: word = encode(6'b010000, 1'b1, 0, 1, 3'd5, vd);
        C_MV_NR: word = encode(6'b100111, 1'b1, vs2, (1 << nr_log) - 1, 3'd3, vd);
        default: word = encode(6'b000000, vm, vs2, vs1, 3'd2, vd);
      endcase
      vtype = {
        56'd0, 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)), 3'(sew_log2), 3'(lmul_log2)
      };
      if (kind inside {C_SLIDEUP, C_SLIDEDOWN, C_GATHER_VI} && word[14:12] == 3'd3) begin
        rs1 = 64'(word[19:15]);
      end
    end while (kind inside {C_COMBINE_INT, C_COMBINE_FP, C_RESHUFFLE} ? 1'b0 : !legal(
        word, vtype, vl, vstart, frm
    ) && tries < 1000);
    if (!(kind inside {C_COMBINE_INT, C_COMBINE_FP, C_RESHUFFLE})
        && !legal(word, vtype, vl, vstart, frm)) begin
      skip("no legal instruction in 1000 draws");
      return;
    end

    if (kind inside {C_COMBINE_INT, C_COMBINE_FP}) begin
      run_combine(index, kind == C_COMBINE_FP, vm, vl, vd, vs1);
      return;
    end
    if (kind == C_RESHUFFLE) begin
      run_reshuffle(index, vd);
      return;
    end

    // Refresh the register contents now and then
    if ($urandom_range(0, 3) == 0) begin
      foreach (model.vreg[r, j]) model.vreg[r][j] = 8'($urandom);
    end
    if ($urandom_range(0, 3) == 0) begin
      for (int j = 0; j < 64; j++) begin
        model.vreg[0][j] = ($urandom_range(0, 3) == 0) ? 8'hff : 8'($urandom);
      end
    end

    // Make gather indices mostly fit the group
    if (kind inside {C_GATHER_VV, C_GATHEREI16}) begin
      int index_bytes;
      index_bytes = (kind == C_GATHEREI16) ? 2 : (1 << sew_log2);
      for (int i = 0; i < vlmax; i++) begin
        logic [63:0] index;
        int offset;
        index  = ($urandom_range(0, 4) == 0) ? {$urandom, $urandom} : 64'($urandom_range(0, vlmax));
        offset = i * index_bytes;
        if (offset / 64 + vs1 > 31) break;
        for (int k = 0; k < index_bytes; k++) begin
          model.vreg[vs1+(offset+k)/64][(offset+k)%64] = index[8*k+:8];
        end
      end
    end

    // Build the sequencer's view of the instruction
    value = '0;
    value.iid = iid_t'(index);
    value.unit = UNIT_XLANE;
    value.vm = vm;
    value.sew = ew_e'(sew_log2);
    value.vl = vl_t'(vl);
    value.vstart = vl_t'(vstart);
    value.evl = vl_t'(vl);
    value.vlmax = vl_t'(vlmax);
    value.frm = rm_e'(frm);
    value.vd = '{1'b1, preg_t'(vd), ew_e'(sew_log2), 1'b0, 2'(lmul_log2 > 0 ? lmul_log2 : 0)};
    value.vs2 = '{1'b1, preg_t'(vs2), ew_e'(sew_log2), 1'b0, 2'(lmul_log2 > 0 ? lmul_log2 : 0)};
    value.vs1 = '0;
    value.scalar_op = 1'b1;
    value.scalar = rs1;
    unique case (kind)
      C_SLIDEUP: value.op = XLN_SLIDEUP;
      C_SLIDEDOWN: value.op = XLN_SLIDEDOWN;
      C_SLIDE1UP: value.op = XLN_SLIDE1UP;
      C_SLIDE1DOWN: value.op = XLN_SLIDE1DOWN;
      C_FSLIDE1UP: value.op = XLN_FSLIDE1UP;
      C_FSLIDE1DOWN: value.op = XLN_FSLIDE1DOWN;
      C_GATHER_VX, C_GATHER_VI: value.op = XLN_RGATHER;
      C_GATHER_VV: begin
        value.op = XLN_RGATHER;
        value.scalar_op = 1'b0;
        value.vs1 = value.vs2;
        value.vs1.base = preg_t'(vs1);
      end
      C_GATHEREI16: begin
        int emul;
        value.op = XLN_RGATHEREI16;
        value.scalar_op = 1'b0;
        emul = lmul_log2 + 1 - sew_log2;
        value.vs1 = '{1'b1, preg_t'(vs1), EW16, 1'b0, 2'(emul > 0 ? emul : 0)};
      end
      C_COMPRESS: begin
        value.op = XLN_COMPRESS;
        value.scalar_op = 1'b0;
        value.vs1 = '{1'b1, preg_t'(vs1), ew_e'(sew_log2), 1'b1, 2'd0};
      end
      C_IOTA, C_CPOP, C_FIRST, C_MSBF, C_MSIF, C_MSOF: begin
        value.op = (kind == C_IOTA) ? XLN_IOTA : (kind == C_CPOP) ? XLN_CPOP
            : (kind == C_FIRST) ? XLN_FIRST : (kind == C_MSBF) ? XLN_MSBF
            : (kind == C_MSIF) ? XLN_MSIF : XLN_MSOF;
        value.scalar_op = 1'b0;
        value.vs2 = '{1'b1, preg_t'(vs1), ew_e'(sew_log2), 1'b1, 2'd0};
        if (kind inside {C_MSBF, C_MSIF, C_MSOF}) begin
          value.vd = '{1'b1, preg_t'(vd), ew_e'(sew_log2), 1'b1, 2'd0};
        end
        if (kind inside {C_CPOP, C_FIRST}) begin
          value.vd = '0;
        end
      end
      default: begin
        value.op = word[31:26] == 6'b110011 ? XLN_RED_FWOSUM : XLN_RED_FOSUM;
        value.scalar_op = 1'b0;
        value.wide_dst = (value.op == XLN_RED_FWOSUM);
        value.vs1 = '{1'b1, preg_t'(vs1), ew_e'(sew_log2 + int'(value.wide_dst)), 1'b0, 2'd0};
        value.vd = '{1'b1, preg_t'(vd), ew_e'(sew_log2 + int'(value.wide_dst)), 1'b0, 2'd0};
      end
    endcase
    if (kind inside {C_FSLIDE1UP, C_FSLIDE1DOWN}) begin
      value.scalar = unbox_scalar(frs1, fmt_of_log(sew_log2));
    end

    // Moves read their source in its own layout and copy whole registers as they are
    tag_source = kind inside {C_MV_X_S, C_FMV_F_S};
    tag_copy   = (kind == C_MV_NR) && (vstart == 0);
    unique case (kind)
      C_MV_X_S, C_FMV_F_S: begin
        value.op = (kind == C_MV_X_S) ? XLN_MV_X_S : XLN_FMV_F_S;
        value.vd = '0;
        value.vs2 = '{1'b1, preg_t'(vs2), ew_e'(sew_log2), 1'b0, 2'd0};
        value.scalar_op = 1'b0;
      end
      C_MV_S_X, C_FMV_S_F: begin
        value.op = (kind == C_MV_S_X) ? XLN_MV_S_X : XLN_FMV_S_F;
        value.vd = '{1'b1, preg_t'(vd), ew_e'(sew_log2), 1'b0, 2'd0};
        value.vs2 = '0;
        value.scalar = (kind == C_MV_S_X) ? rs1 : unbox_scalar(frs1, fmt_of_log(sew_log2));
      end
      C_MV_NR: begin
        value.op = XLN_MV_NR;
        value.vd = '{1'b1, preg_t'(vd), ew_e'(sew_log2), 1'b0, 2'(nr_log)};
        value.vs2 = '{1'b1, preg_t'(vs2), ew_e'(sew_log2), 1'b0, 2'(nr_log)};
        value.evl = vl_t'((64 << nr_log) >> sew_log2);
        value.scalar_op = 1'b0;
        if (tag_copy) begin
          value.vd.valid  = 1'b0;
          value.vs2.valid = 1'b0;
        end
      end
      default: ;
    endcase

    // Place every operand in the layout it is read in, and the rest anywhere
    value.dst_layout = value.vd.mask_layout ? LAYOUT_MASK : layout_e'({1'b0, value.vd.eew});
    if (kind == C_ORDERED && vd == 0 && !vm) begin
      value.dst_layout = LAYOUT_MASK;
    end
    conflict = 1'b0;
    foreach (wanted[r]) wanted[r] = 1'b0;
    begin
      vopnd_t opnds[3];
      opnds[0] = value.vd;
      opnds[1] = value.vs2;
      opnds[2] = value.vs1;
      for (int k = 0; k < 3; k++) begin
        if (!opnds[k].valid) continue;
        for (int g = 0; g < (1 << opnds[k].emul_log2); g++) begin
          int r;
          layout_e l;
          r = int'(opnds[k].base) + g;
          l = opnds[k].mask_layout ? LAYOUT_MASK : layout_e'({1'b0, opnds[k].eew});
          if (k == 0) l = value.dst_layout;
          if (r > 31) continue;
          if (wanted[r] && want[r] != l) conflict = 1'b1;
          wanted[r] = 1'b1;
          want[r]   = l;
        end
      end
      if (!vm && kind != C_COMPRESS) begin
        if (wanted[0] && want[0] != LAYOUT_MASK) conflict = 1'b1;
        wanted[0] = 1'b1;
        want[0]   = LAYOUT_MASK;
      end
    end
    if (conflict) begin
      skip("a register read in two layouts, which dispatch resolves with a scratch copy");
      return;
    end
    for (int r = 0; r < 32; r++) begin
      layout[r] = wanted[r] ? want[r] : layout_e'($urandom_range(0, 4));
      stripe_reg(r, layout[r], model.vreg[r]);
    end
    if (tag_source) begin
      value.src_layout = layout[vs2];
    end
    if (tag_copy) begin
      value.vd.valid  = 1'b1;
      value.vs2.valid = 1'b1;
    end

    // Step the model
    model.vtype = vtype;
    model.vl = vl;
    model.vstart = vstart;
    model.frm = frm;
    model.fflags = '0;
    report = model.step(word, rs1, 64'd0, frs1, 8'(index));
    if (report.status != STATUS_DONE) begin
      fail(index, $sformatf("model refused %h", word));
      return;
    end
    expected = model.vreg;
    if (kind == C_MSIF) begin
      set_including_first(vm, vl, vs1, vd, expected);
    end
    expected_flags = fflags_t'(model.fflags);
    expect_scalar  = report.result_valid;

    // Reset the unit in the middle of some instructions, then go on with the next case
    if (index % 97 == 96) begin
      reset_midway(value);
      return;
    end

    // Run the unit
    writes_before  = writes_seen;
    scalars_before = scalar_count;
    run_insn(value, timed_out, words, flags);
    if (timed_out) begin
      fail(index, $sformatf("%s timed out", kind.name()));
      return;
    end

    // A whole-register copy takes the source layout along
    if (tag_copy) begin
      layout_e copied[8];
      for (int g = 0; g < (1 << nr_log); g++) copied[g] = layout[vs2+g];
      for (int g = 0; g < (1 << nr_log); g++) layout[vd+g] = copied[g];
    end

    // Compare every register, the write count, the scalar and the flags
    begin
      string problem;
      problem = register_mismatch(expected);
      if (problem == "" && words != writes_seen - writes_before) begin
        problem = $sformatf("done_words %0d but %0d writes", words, writes_seen - writes_before);
      end
      if (problem == "" && expect_scalar) begin
        if (scalar_count != scalars_before + 1) begin
          problem = "no scalar result";
        end else if (scalar_seen != report.result) begin
          problem = $sformatf("scalar %h, expected %h", scalar_seen, report.result);
        end
      end
      if (problem == "" && kind == C_ORDERED && flags != expected_flags) begin
        problem = $sformatf("flags %b, expected %b", flags, expected_flags);
      end
      if (problem != "") begin
        fail(index, $sformatf(
             "%s sew %0d lmul %0d vl %0d vstart %0d vm %0d vd %0d vs2 %0d vs1 %0d rs1 %h: %s",
             kind.name(),
             8 << sew_log2,
             lmul_log2,
             vl,
             vstart,
             vm,
             vd,
             vs2,
             vs1,
             rs1,
             problem
             ));
        model.vreg = expected;
        for (int r = 0; r < 32; r++) begin
          stripe_reg(r, layout[r], model.vreg[r]);
        end
      end else begin
        passed++;
        kind_passed[kind]++;
      end
    end
  endtask

  // Combine step of a reduction from accumulator words written here
  task automatic run_combine(input int index, input bit is_fp_op, input bit vm, input int vl,
                             input int vd, input int vs1);
    xlane_op_e op;
    int sew_log2;
    int acc_log2;
    int width;
    int slots;
    bit wide;
    fp_fmt_e fmt;
    logic [2:0] frm;
    logic [63:0] words_in[2][NUM_LANES];
    logic [63:0] values[64];
    logic [63:0] vs1_value;
    logic [63:0] result;
    logic [63:0] identity;
    fflags_t expected_flags;
    fflags_t flags;
    bit any_active;
    vinsn_t value;
    bit timed_out;
    int count;
    int writes_before;
    string problem;

    // Pick the operation and widths
    if (is_fp_op) begin
      unique case ($urandom_range(
          0, 3
      ))
        0: op = XLN_RED_FUSUM;
        1: op = XLN_RED_FMIN;
        2: op = XLN_RED_FMAX;
        default: op = XLN_RED_FWUSUM;
      endcase
      wide = (op == XLN_RED_FWUSUM);
      sew_log2 = wide ? $urandom_range(1, 2) : $urandom_range(1, 3);
    end else begin
      op = xlane_op_e'($urandom_range(int'(XLN_RED_SUM), int'(XLN_RED_WSUM)));
      wide = op inside {XLN_RED_WSUMU, XLN_RED_WSUM};
      sew_log2 = wide ? $urandom_range(0, 2) : $urandom_range(0, 3);
    end
    acc_log2 = sew_log2 + int'(wide);
    width = 8 << acc_log2;
    slots = 64 / width;
    fmt = fmt_of_log(acc_log2);
    frm = 3'($urandom_range(0, 4));
    if (vs1 == 0) vm = 1'b1;
    if (vl > 512 >> sew_log2) vl = 512 >> sew_log2;

    // Fill the accumulator words and the scalar operand
    unique case (op)
      XLN_RED_FUSUM, XLN_RED_FWUSUM: identity = (frm == 3'b010) ? 64'd0 : zero(1'b1, fmt);
      XLN_RED_FMIN, XLN_RED_FMAX: identity = canonical_nan(fmt);
      XLN_RED_AND, XLN_RED_MINU: identity = '1;
      XLN_RED_MIN: identity = 64'd1 << (width - 1);
      XLN_RED_MAX: identity = ~(64'd1 << (width - 1));
      default: identity = '0;
    endcase
    for (int a = 0; a < 2; a++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int s = 0; s < slots; s++) begin
          logic [63:0] slot_value;
          slot_value = is_fp_op ? random_fp(fmt) : {$urandom, $urandom};
          if ($urandom_range(0, 3) == 0) slot_value = identity;
          for (int k = 0; k < width; k++) words_in[a][lane][s*width+k] = slot_value[k];
          values[(4*a+lane)*slots+s] = slot_value & ((width == 64) ? '1 : (64'd1 << width) - 1);
        end
        lane_mem[lane][2*AccReg+a] = words_in[a][lane];
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      for (int j = 0; j < 64; j++) begin
        model.vreg[0][j] = ($urandom_range(0, 2) == 0) ? 8'h00 : 8'($urandom);
      end
    end
    vs1_value = is_fp_op ? random_fp(fmt) : {$urandom, $urandom};
    for (int k = 0; k < width / 8; k++) begin
      model.vreg[vs1][k] = vs1_value[8*k+:8];
    end
    if (width < 64) vs1_value = vs1_value & ((64'd1 << width) - 1);

    // Work out the expected tree
    any_active = 1'b0;
    for (int i = 0; i < vl; i++) begin
      if (vm || model.vreg[0][i/8][i%8]) any_active = 1'b1;
    end
    expected_flags = '0;
    result = vs1_value;
    if (any_active) begin
      count = 8 * slots;
      while (count > 1) begin
        for (int j = 0; j < count / 2; j++) begin
          values[j] = tree_op(op, values[2*j], values[2*j+1], width, fmt, frm, expected_flags);
        end
        count = count / 2;
      end
      result = tree_op(op, vs1_value, values[0], width, fmt, frm, expected_flags);
    end
    if (vl == 0) expected_flags = '0;

    // Place the operands and run
    for (int r = 0; r < 32; r++) begin
      layout[r] = layout_e'($urandom_range(0, 4));
    end
    layout[vs1] = layout_e'(acc_log2);
    layout[vd]  = layout_e'(acc_log2);
    if (!vm) layout[0] = LAYOUT_MASK;
    for (int r = 0; r < 32; r++) begin
      stripe_reg(r, layout[r], model.vreg[r]);
    end
    if (vl != 0) begin
      for (int k = 0; k < width / 8; k++) begin
        model.vreg[vd][k] = result[8*k+:8];
      end
    end

    value = '0;
    value.iid = iid_t'(index);
    value.unit = UNIT_XLANE;
    value.op = op;
    value.vm = vm;
    value.sew = ew_e'(sew_log2);
    value.vl = vl_t'(vl);
    value.evl = vl_t'(vl);
    value.frm = rm_e'(frm);
    value.wide_dst = wide;
    value.vd = '{1'b1, preg_t'(vd), ew_e'(acc_log2), 1'b0, 2'd0};
    value.vs1 = '{1'b1, preg_t'(vs1), ew_e'(acc_log2), 1'b0, 2'd0};
    value.vs2 = '{1'b1, preg_t'(AccReg), ew_e'(acc_log2), 1'b0, 2'd0};
    value.dst_layout = layout[vd];
    writes_before = writes_seen;
    run_insn(value, timed_out, count, flags);

    // Compare
    problem = "";
    if (timed_out) problem = "timed out";
    if (problem == "") problem = register_mismatch(model.vreg);
    if (problem == "" && count != writes_seen - writes_before) begin
      problem = $sformatf("done_words %0d but %0d writes", count, writes_seen - writes_before);
    end
    if (problem == "" && flags != expected_flags) begin
      problem = $sformatf("flags %b, expected %b", flags, expected_flags);
    end
    if (problem != "") begin
      fail(index, $sformatf(
           "%s sew %0d vl %0d vm %0d vd %0d vs1 %0d frm %0d: %s",
           op.name(),
           8 << sew_log2,
           vl,
           vm,
           vd,
           vs1,
           frm,
           problem
           ));
    end else begin
      passed++;
      kind_passed[is_fp_op?C_COMBINE_FP : C_COMBINE_INT]++;
    end
  endtask

  // Set-including-first from the specification, whose model form is still open
  function automatic void set_including_first(input bit vm, input int vl, input int source,
                                              input int destination,
                                              inout byte unsigned expected[32][64]);
    bit found;
    found = 1'b0;
    for (int i = 0; i < vl; i++) begin
      if (!vm && !model.vreg[0][i/8][i%8]) continue;
      expected[destination][i/8][i%8] = !found;
      if (model.vreg[source][i/8][i%8]) found = 1'b1;
    end
  endfunction

  // Reshuffle one register in place, which keeps its bytes
  task automatic run_reshuffle(input int index, input int r);
    vinsn_t value;
    layout_e target;
    bit timed_out;
    int words;
    fflags_t flags;
    string problem;
    for (int k = 0; k < 32; k++) begin
      stripe_reg(k, layout[k], model.vreg[k]);
    end
    target = layout_e'($urandom_range(0, 4));
    value = '0;
    value.iid = iid_t'(index);
    value.unit = UNIT_XLANE;
    value.op = XLN_RESHUFFLE;
    value.vm = 1'b1;
    value.sew = ew_e'(target[1:0]);
    value.vd = '{1'b1, preg_t'(r), ew_e'(target[1:0]), target == LAYOUT_MASK, 2'd0};
    value.vs2 = '{1'b1, preg_t'(r), ew_e'(layout[r][1:0]), layout[r] == LAYOUT_MASK, 2'd0};
    value.src_layout = layout[r];
    value.dst_layout = target;
    run_insn(value, timed_out, words, flags);
    layout[r] = target;
    problem   = timed_out ? "timed out" : "";
    if (problem == "") problem = register_mismatch(model.vreg);
    if (problem == "" && words != 2) begin
      problem = $sformatf("done_words %0d, expected 2", words);
    end
    if (problem != "") begin
      fail(index, $sformatf("C_RESHUFFLE v%0d to layout %0d: %s", r, target, problem));
    end else begin
      passed++;
      kind_passed[C_RESHUFFLE]++;
    end
  endtask

  // One step of the combine tree
  function automatic logic [63:0] tree_op(input xlane_op_e op, input logic [63:0] a,
                                          input logic [63:0] b, input int width, input fp_fmt_e fmt,
                                          input logic [2:0] frm, inout fflags_t flags);
    unique case (op)
      XLN_RED_FUSUM, XLN_RED_FWUSUM: return fp_add(a, fmt, b, fmt, 1'b0, fmt, frm, flags);
      XLN_RED_FMIN: return fp_minmax(a, b, fmt, 1'b0, flags);
      XLN_RED_FMAX: return fp_minmax(a, b, fmt, 1'b1, flags);
      default: return int_combine(op, a, b, width);
    endcase
  endfunction

  // Start an instruction, reset the unit after a few cycles and check that it is idle
  task automatic reset_midway(input vinsn_t value);
    @(negedge clk);
    insn_valid = 1'b1;
    insn = value;
    @(posedge clk);
    while (!insn_ready) @(posedge clk);
    @(negedge clk);
    insn_valid = 1'b0;
    repeat ($urandom_range(0, 20)) @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
    if (!insn_ready || done_valid || lane_rd_valid || lane_wr_valid || scalar_valid) begin
      fail(-1, "the unit is not idle after a reset");
    end else begin
      resets++;
    end
  endtask

  // Run one element-group instruction through the crypto route, all registers in its layout
  task automatic run_crypto(input string name, input logic [5:0] funct6, input logic [4:0] field,
                            input xlane_op_e op, input int sew_log2, input int lmul_log2,
                            input int vl, input int vstart, input int vd, input int vs2,
                            input int vs1);
    logic [31:0] word;
    logic [63:0] vtype;
    int emul;
    int vlmax;
    bit scalar_form;
    bit uimm_form;
    layout_e crypto_layout;
    vinsn_t value;
    ref_report_t report;
    bit timed_out;
    int words;
    int writes_before;
    int scalars_before;
    fflags_t flags;
    string problem;

    // Encode the instruction and check it against the model's legality
    word = {funct6, 1'b1, 5'(vs2), field, 3'b010, 5'(vd), 7'b1110111};
    vtype = {58'd0, 3'(sew_log2), 3'(lmul_log2)};
    vlmax = (lmul_log2 >= 0) ? (512 >> (sew_log2 + 3)) << lmul_log2
        : (512 >> (sew_log2 + 3)) >> (-lmul_log2);
    if (!legal(word, vtype, vl, vstart, 3'd0)) begin
      fail(-1, {name, " is not legal in the model"});
      return;
    end
    emul = (lmul_log2 > 0) ? lmul_log2 : 0;
    scalar_form = (funct6 == 6'b101001);
    uimm_form = funct6 inside {6'b100010, 6'b101010, 6'b100001, 6'b101011};

    // Fill every register and place it in the layout of the instruction's width
    foreach (model.vreg[r, j]) model.vreg[r][j] = 8'($urandom);
    crypto_layout = layout_e'(sew_log2);
    for (int r = 0; r < 32; r++) begin
      layout[r] = crypto_layout;
      stripe_reg(r, layout[r], model.vreg[r]);
    end

    // Build the sequencer's view as dispatch sends it
    value = '0;
    value.iid = iid_t'(7);
    value.unit = UNIT_XLANE;
    value.op = op;
    value.vm = 1'b1;
    value.sew = ew_e'(sew_log2);
    value.vl = vl_t'(vl);
    value.vstart = vl_t'(vstart);
    value.evl = vl_t'(vl);
    value.vlmax = vl_t'(vlmax);
    value.vd = '{1'b1, preg_t'(vd), ew_e'(sew_log2), 1'b0, 2'(emul)};
    value.vs2 = '{1'b1, preg_t'(vs2), ew_e'(sew_log2), 1'b0, scalar_form ? 2'd0 : 2'(emul)};
    value.vs1 = '{vs1 >= 0, preg_t'(vs1 >= 0 ? vs1 : 0), ew_e'(sew_log2), 1'b0, 2'(emul)};
    value.vd_is_src = !(op inside {XLN_AESKF1, XLN_SM4K, XLN_SM3ME});
    value.scalar_op = uimm_form;
    value.scalar = uimm_form ? xlen_t'(field) : '0;
    value.src_layout = crypto_layout;
    value.dst_layout = crypto_layout;

    // Step the model and run the unit
    model.vtype = vtype;
    model.vl = vl;
    model.vstart = vstart;
    model.frm = 3'd0;
    model.fflags = '0;
    report = model.step(word, 64'd0, 64'd0, 64'd0, 8'd7);
    if (report.status != STATUS_DONE) begin
      fail(-1, {"model refused ", name});
      return;
    end
    writes_before  = writes_seen;
    scalars_before = scalar_count;
    run_insn(value, timed_out, words, flags);

    // Compare every register, the write count and the absence of a scalar result
    problem = timed_out ? "timed out" : "";
    if (problem == "") problem = register_mismatch(model.vreg);
    if (problem == "" && words != writes_seen - writes_before) begin
      problem = $sformatf("done_words %0d but %0d writes", words, writes_seen - writes_before);
    end
    if (problem == "" && scalar_count != scalars_before) begin
      problem = $sformatf("%0d scalar results", scalar_count - scalars_before);
    end
    if (problem != "") begin
      fail(-1, {name, ": ", problem});
    end else begin
      passed++;
      $display("permute: %s passed", name);
    end
  endtask

  // Time one instruction on whatever the registers hold
  task automatic measure(input string name, input xlane_op_e op, input int sew_log2,
                         input int lmul_log2, input int vl, input logic [63:0] scalar,
                         input bit scalar_op, input int amount, input string unit_name);
    vinsn_t value;
    bit timed_out;
    int words;
    fflags_t flags;
    int acc_log2;
    acc_log2 = sew_log2 + int'(op inside {XLN_RED_FWOSUM, XLN_RED_FWUSUM, XLN_RED_WSUM});
    value = '0;
    value.unit = UNIT_XLANE;
    value.op = op;
    value.vm = 1'b1;
    value.sew = ew_e'(sew_log2);
    value.vl = vl_t'(vl);
    value.evl = vl_t'(vl);
    value.vlmax = vl_t'((512 >> (sew_log2 + 3)) << lmul_log2);
    value.scalar_op = scalar_op;
    value.scalar = scalar;
    value.vd = '{1'b1, preg_t'(8), ew_e'(sew_log2), 1'b0, 2'(lmul_log2)};
    value.vs2 = '{1'b1, preg_t'(16), ew_e'(sew_log2), 1'b0, 2'(lmul_log2)};
    value.vs1 = '{1'b1, preg_t'(24), ew_e'(sew_log2), 1'b0, 2'(lmul_log2)};
    value.dst_layout = layout_e'(sew_log2);
    if (op inside {XLN_COMPRESS, XLN_IOTA, XLN_MSBF}) begin
      value.vs1.mask_layout = 1'b1;
      value.vs2.mask_layout = (op != XLN_COMPRESS);
      value.vd.mask_layout  = (op == XLN_MSBF);
    end
    if (op >= XLN_RED_SUM) begin
      value.vd = '{1'b1, preg_t'(8), ew_e'(acc_log2), 1'b0, 2'd0};
      value.vs1 = '{1'b1, preg_t'(24), ew_e'(acc_log2), 1'b0, 2'd0};
      value.dst_layout = layout_e'(acc_log2);
      if (!(op inside {XLN_RED_FOSUM, XLN_RED_FWOSUM})) begin
        value.vs2 = '{1'b1, preg_t'(AccReg), ew_e'(acc_log2), 1'b0, 2'd0};
      end
    end
    run_insn(value, timed_out, words, flags);
    if (timed_out) fail(-1, $sformatf("%s timed out", name));
    $display("permute: %s took %0d cycles for %0d %s", name, last_cycles, amount, unit_name);
  endtask

  initial begin
    int count;
    count = 3000;
    stop_on_fail = $test$plusargs("stop_on_fail");
    void'($value$plusargs("count=%d", count));
    passed = 0;
    failed = 0;
    resets = 0;
    skipped = 0;
    foreach (kind_passed[k]) kind_passed[k] = 0;
    cycle = 0;
    writes_seen = 0;
    credit_errors = 0;
    scalar_count = 0;
    insn_valid = 1'b0;
    insn = '0;
    lane_rd_data_valid = '0;
    lane_report = '0;
    foreach (latest_read[lane]) latest_read[lane] = 0;
    foreach (latest_write[lane]) latest_write[lane] = 0;
    memory = new();
    model  = new(memory);
    foreach (model.vreg[r, j]) model.vreg[r][j] = 8'($urandom);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int w = 0; w < LaneWords; w++) begin
        lane_mem[lane][w] = {$urandom, $urandom};
      end
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);

    // Present an e64 vmv.x.s of v3 with the reset release, so the unit accepts it in its first cycle
    @(negedge clk);
    insn.unit = UNIT_XLANE;
    insn.op = XLN_MV_X_S;
    insn.sew = EW64;
    insn.vl = vl_t'(1);
    insn.evl = vl_t'(1);
    insn.vlmax = vl_t'(8);
    insn.vm = 1'b1;
    insn.vs2 = '{1'b1, preg_t'(3), EW64, 1'b0, 2'd0};
    insn_valid = 1'b1;
    scalar_count = 0;
    jitter = 0;
    rst_n = 1'b1;
    $display("permute: running a vmv.x.s accepted in the first cycle after reset");
    check_first_cycle_move();

    $display("permute: timing single instructions with lanes that answer every cycle");
    jitter = 0;
    measure("vslidedown e8 m8 by 5", XLN_SLIDEDOWN, 0, 3, 512, 64'd5, 1'b1, 16, "EGs");
    measure("vslideup e64 m8 by 3", XLN_SLIDEUP, 3, 3, 64, 64'd3, 1'b1, 16, "EGs");
    measure("vrgather.vx e8 m8", XLN_RGATHER, 0, 3, 512, 64'd7, 1'b1, 512, "elements");
    measure("vrgather.vv e32 m8", XLN_RGATHER, 2, 3, 128, 64'd0, 1'b0, 128, "elements");
    measure("vcompress e8 m8", XLN_COMPRESS, 0, 3, 512, 64'd0, 1'b0, 512, "elements");
    measure("viota e8 m8", XLN_IOTA, 0, 3, 512, 64'd0, 1'b0, 512, "elements");
    measure("vmsbf vl 512", XLN_MSBF, 0, 3, 512, 64'd0, 1'b0, 2, "mask EGs");
    measure("vredsum combine e8", XLN_RED_SUM, 0, 3, 512, 64'd0, 1'b0, 64, "accumulator slots");
    measure("vfredusum combine e64", XLN_RED_FUSUM, 3, 3, 64, 64'd0, 1'b0, 8, "accumulator slots");
    measure("vfredosum e32 m8", XLN_RED_FOSUM, 2, 3, 128, 64'd0, 1'b0, 128, "elements");
    jitter = 2;
    $display("permute: running %0d random cases", count);
    for (int index = 0; index < count; index++) begin
      int verdicts;
      verdicts = passed + failed + resets + skipped;
      run_case(index);
      if (passed + failed + resets + skipped == verdicts) begin
        fail(index, "the case ended without a verdict");
      end
      if ((index + 1) % 500 == 0) begin
        $display("permute: %0d cases, %0d passed, %0d failed", index + 1, passed, failed);
      end
    end

    // Account for every case: the first-cycle move and the random ones
    for (int k = 0; k < int'(C_KINDS); k++) begin
      $display("permute: %-14s %0d passed", case_e'(k), kind_passed[k]);
    end
    foreach (skip_reasons[reason]) begin
      $display("permute: %0d skipped: %s", skip_reasons[reason], reason);
    end
    $display("permute: %0d cases (the first-cycle move and %0d random): %0d passed, %0d failed,",
             count + 1, count, passed, failed);
    $display("permute: %0d reset in mid-instruction, %0d skipped", resets, skipped);
    if (passed + failed + resets + skipped != count + 1) begin
      fail(-1, $sformatf("%0d verdicts for %0d cases", passed + failed + resets + skipped,
                         count + 1));
    end

    // Route element-group instructions to the crypto sub-unit
    $display("permute: running element-group instructions through the crypto route");
    jitter = 2;
    run_crypto("vaesem.vs e32 m8 with the key in v1", 6'b101001, 5'b00010, XLN_AESEM_VS, 2, 3, 128,
               0, 16, 1, -1);
    run_crypto("vghsh.vv e32 m2 from vstart 4", 6'b101100, 5'd12, XLN_GHSH, 2, 1, 16, 4, 8, 10, 12);
    run_crypto("vsha2ch.vv e64 m2", 6'b101110, 5'd2, XLN_SHA2CH, 3, 1, 8, 0, 4, 6, 2);
    run_crypto("vsm3c.vi e32 m1 round 5", 6'b101011, 5'd5, XLN_SM3C, 2, 0, 16, 0, 20, 22, -1);
    run_crypto("vaeskf1.vi e32 m4 vl 48", 6'b100010, 5'd3, XLN_AESKF1, 2, 2, 48, 0, 24, 28, -1);
    run_crypto("vgmul.vv e32 mf2", 6'b101000, 5'b10001, XLN_GMUL, 2, -1, 8, 0, 3, 5, -1);

    // Check the write credits over the whole run
    if (credit_errors != 0) begin
      fail(-1, $sformatf(
           "%0d writes past the %0d write credits of a lane", credit_errors, WriteCredits));
    end else begin
      passed++;
      $display("permute: no lane held more than %0d writes without write_done", WriteCredits);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "tb_spw_permute failed");
    end
    $finish;
  end

endmodule
