// FP add unit testbench

module tb_fp_add;

  import spw_if_pkg::*;
  import spw_fp_pkg::*;

  localparam int unsigned MaxFailReports = 5;
  localparam int unsigned MaxCases = 64;

  typedef struct packed {
    logic [63:0] result;
    fflags_t [3:0] flags;
    logic [3:0] cmp;
    logic ignore;
    logic [7:0] case_id;
    logic [2:0] slots;
    logic [6:0] dst_width;
    logic [3:0][31:0] vector_index;
  } expect_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic valid_i = 1'b0;
  fpu_op_e op_i = FPU_ADD;
  fp_fmt_e fmt_i = FMT_F64;
  logic wide_dst_i = 1'b0;
  logic wide_vs2_i = 1'b0;
  logic [63:0] a_i = '0;
  logic [63:0] b_i = '0;
  rm_e rm_i = RM_RNE;
  logic valid_o;
  logic [63:0] result_o;
  fflags_t [3:0] flags_o;
  logic [3:0] cmp_o;

  always #5 clk = ~clk;

  spw_fp_add_unit dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .op_i      (op_i),
      .fmt_i     (fmt_i),
      .wide_dst_i(wide_dst_i),
      .wide_vs2_i(wide_vs2_i),
      .a_i       (a_i),
      .b_i       (b_i),
      .rm_i      (rm_i),
      .valid_o   (valid_o),
      .result_o  (result_o),
      .flags_o   (flags_o),
      .cmp_o     (cmp_o)
  );

  // Vectors of the running case
  logic [2:0] vec_rm[$];
  logic [63:0] vec_a[$];
  logic [63:0] vec_b[$];
  logic [63:0] vec_result[$];
  logic [4:0] vec_flags[$];

  expect_t expected[$];
  string case_name[MaxCases];
  int unsigned case_passed[MaxCases];
  int unsigned case_failed[MaxCases];
  int unsigned num_cases = 0;
  int unsigned total_passed = 0;
  int unsigned total_failed = 0;

  // Compare every output slot against the expected word
  always @(negedge clk) begin
    if (!rst_ni) begin
      if (valid_o) begin
        $display("FAIL: valid_o asserted during reset");
        total_failed++;
      end
    end else if (valid_o) begin
      if (expected.size() == 0) begin
        $display("FAIL: valid_o without an operation in flight");
        total_failed++;
      end else if (!expected[0].ignore) begin
        check_word(expected.pop_front());
      end else begin
        void'(expected.pop_front());
      end
    end
  end

  // Stop at the first failure under +stop_on_fail
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(posedge clk) begin
    if (stop_on_fail) begin
      int unsigned failures;
      failures = total_failed;
      for (int unsigned id = 0; id < num_cases; id++) failures += case_failed[id];
      if (failures != 0) begin
        $display("%0d passed, %0d failed", total_passed, failures);
        $fatal(1, "fp_add: stopped at the first failure");
      end
    end
  end

  task automatic check_word(input expect_t exp);
    int unsigned id = int'(exp.case_id);
    int unsigned width = int'(exp.dst_width);
    for (int unsigned slot = 0; slot < 4; slot++) begin
      logic [63:0] mask;
      logic [63:0] got_slot;
      logic [63:0] exp_slot;
      logic ok;
      mask = (width == 64) ? '1 : ((64'd1 << width) - 64'd1);
      ok   = (flags_o[slot] == exp.flags[slot]) && (cmp_o[slot] == exp.cmp[slot]);
      if (slot < 64 / width) begin
        got_slot = (result_o >> (slot * width)) & mask;
        exp_slot = (exp.result >> (slot * width)) & mask;
        ok = ok && (got_slot == exp_slot);
      end
      if (slot >= int'(exp.slots)) begin
        if (!ok) begin
          $display("FAIL: %s unused slot %0d result %h flags %b cmp %b", case_name[id], slot,
                   result_o, flags_o, cmp_o);
          case_failed[id]++;
        end
      end else if (ok) begin
        case_passed[id]++;
      end else begin
        case_failed[id]++;
        if (case_failed[id] <= MaxFailReports) begin
          $display(
              "FAIL: %s vector %0d slot %0d: expected %h flags %b cmp %b, got %h flags %b cmp %b",
              case_name[id], exp.vector_index[slot], slot, (exp.result >> (slot * width)) & mask,
              exp.flags[slot], exp.cmp[slot], (result_o >> (slot * width)) & mask, flags_o[slot],
              cmp_o[slot]);
        end
      end
    end
  endtask

  // Read one vector file
  function automatic bit load_vectors(input string path);
    int fd;
    int count;
    logic [63:0] rm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    logic [63:0] flags;
    vec_rm.delete();
    vec_a.delete();
    vec_b.delete();
    vec_result.delete();
    vec_flags.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      return 1'b0;
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h %h %h %h %h\n", rm, a, b, c, result, flags);
      if (count != 6) begin
        break;
      end
      vec_rm.push_back(rm[2:0]);
      vec_a.push_back(a);
      vec_b.push_back(b);
      vec_result.push_back(result);
      vec_flags.push_back(flags[4:0]);
    end
    $fclose(fd);
    if (vec_rm.size() == 0) begin
      $display("FAIL: no vectors in %s", path);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Start a named case
  function automatic int unsigned new_case(input string name);
    int unsigned id = num_cases;
    case_name[id]   = name;
    case_passed[id] = 0;
    case_failed[id] = 0;
    num_cases++;
    return id;
  endfunction

  task automatic finish_case(input int unsigned id);
    while (expected.size() != 0) begin
      @(negedge clk);
    end
    $display("fp_add: %-28s %6d passed, %0d failed", case_name[id], case_passed[id],
             case_failed[id]);
    total_passed += case_passed[id];
    total_failed += case_failed[id];
  endtask

  // Drive one word at the next falling edge, with an occasional bubble
  task automatic issue(input fpu_op_e op, input fp_fmt_e fmt, input logic wide, input logic wide_a,
                       input rm_e rm, input logic [63:0] a, input logic [63:0] b,
                       input expect_t exp);
    @(negedge clk);
    if ($urandom_range(7) == 0) begin
      valid_i = 1'b0;
      op_i = fpu_op_e'($urandom_range(16));
      a_i = {$urandom, $urandom};
      b_i = {$urandom, $urandom};
      @(negedge clk);
    end
    valid_i = 1'b1;
    op_i = op;
    fmt_i = fmt;
    wide_dst_i = wide;
    wide_vs2_i = wide_a;
    rm_i = rm;
    a_i = a;
    b_i = b;
    expected.push_back(exp);
  endtask

  task automatic idle();
    @(negedge clk);
    valid_i = 1'b0;
  endtask

  function automatic int unsigned format_width(input fp_fmt_e fmt);
    return (fmt == FMT_F16) ? 16 : (fmt == FMT_F32) ? 32 : 64;
  endfunction

  // Run one vector file through the unit, packing one rounding mode per word
  task automatic run_file(input string vec_dir, input string file, input fpu_op_e op,
                          input fp_fmt_e fmt, input logic wide, input logic wide_a,
                          input logic swap, input logic invert);
    int unsigned id;
    int unsigned src_w;
    int unsigned dst_w;
    int unsigned a_w;
    int unsigned slots;
    int unsigned by_rm[5][$];
    logic is_compare;
    string name;

    name = $sformatf("%s %s", op.name(), file);
    id   = new_case(name);
    if (!load_vectors({vec_dir, "/", file})) begin
      case_failed[id]++;
      finish_case(id);
      return;
    end

    src_w = format_width(fmt);
    dst_w = wide ? 2 * src_w : src_w;
    a_w = wide_a ? dst_w : src_w;
    slots = 64 / dst_w;
    is_compare = op inside {FPU_MFEQ, FPU_MFNE, FPU_MFLT, FPU_MFLE, FPU_MFGT, FPU_MFGE};

    for (int unsigned index = 0; index < vec_rm.size(); index++) begin
      by_rm[vec_rm[index]].push_back(index);
    end

    for (int unsigned rm = 0; rm < 5; rm++) begin
      int unsigned count = by_rm[rm].size();
      for (int unsigned start = 0; start < count; start += slots) begin
        logic [63:0] a = {$urandom, $urandom};
        logic [63:0] b = {$urandom, $urandom};
        expect_t exp;
        exp = '0;
        exp.case_id = 8'(id);
        exp.slots = 3'(slots);
        exp.dst_width = 7'(dst_w);
        for (int unsigned slot = 0; slot < slots; slot++) begin
          int unsigned index = by_rm[rm][(start+slot)%count];
          logic [63:0] operand_a = swap ? vec_b[index] : vec_a[index];
          logic [63:0] operand_b = swap ? vec_a[index] : vec_b[index];
          for (int unsigned bit_index = 0; bit_index < a_w; bit_index++) begin
            a[slot*a_w+bit_index] = operand_a[bit_index];
          end
          for (int unsigned bit_index = 0; bit_index < src_w; bit_index++) begin
            b[slot*src_w+bit_index] = operand_b[bit_index];
          end
          if (is_compare) begin
            exp.cmp[slot] = vec_result[index][0] ^ invert;
          end else begin
            for (int unsigned bit_index = 0; bit_index < dst_w; bit_index++) begin
              exp.result[slot*dst_w+bit_index] = vec_result[index][bit_index];
            end
          end
          exp.flags[slot] = vec_flags[index];
          exp.vector_index[slot] = index;
        end
        issue(op, fmt, wide, wide_a, rm_e'(rm), a, b, exp);
      end
    end
    idle();
    finish_case(id);
  endtask

  // Issue one hand-checked word
  task automatic directed(input int unsigned id, input fpu_op_e op, input fp_fmt_e fmt,
                          input logic wide, input logic wide_a, input rm_e rm, input logic [63:0] a,
                          input logic [63:0] b, input logic [63:0] result,
                          input fflags_t [3:0] flags, input logic [3:0] cmp);
    expect_t exp;
    int unsigned width = wide ? 2 * format_width(fmt) : format_width(fmt);
    exp = '0;
    exp.case_id = 8'(id);
    exp.slots = 3'(64 / width);
    exp.dst_width = 7'(width);
    exp.result = result;
    exp.flags = flags;
    exp.cmp = cmp;
    issue(op, fmt, wide, wide_a, rm, a, b, exp);
  endtask

  // Hand-written special cases, one rounding mode and format at a time
  task automatic run_directed();
    int unsigned id = new_case("directed special cases");

    // Exact cancellation is +0, or -0 when rounding down
    directed(id, FPU_SUB, FMT_F64, 0, 0, RM_RNE, 64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000,
             64'h0, 20'h0, 4'b0);
    directed(id, FPU_SUB, FMT_F64, 0, 0, RM_RDN, 64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000,
             64'h8000_0000_0000_0000, 20'h0, 4'b0);
    directed(id, FPU_ADD, FMT_F64, 0, 0, RM_RNE, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000,
             64'h8000_0000_0000_0000, 20'h0, 4'b0);

    // Infinity minus infinity is invalid
    directed(id, FPU_SUB, FMT_F64, 0, 0, RM_RNE, 64'h7ff0_0000_0000_0000, 64'h7ff0_0000_0000_0000,
             64'h7ff8_0000_0000_0000, 20'h10, 4'b0);

    // Overflow in every rounding mode
    directed(id, FPU_ADD, FMT_F64, 0, 0, RM_RNE, 64'h7fef_ffff_ffff_ffff, 64'h7fef_ffff_ffff_ffff,
             64'h7ff0_0000_0000_0000, 20'h05, 4'b0);
    directed(id, FPU_ADD, FMT_F64, 0, 0, RM_RTZ, 64'h7fef_ffff_ffff_ffff, 64'h7fef_ffff_ffff_ffff,
             64'h7fef_ffff_ffff_ffff, 20'h05, 4'b0);
    directed(id, FPU_ADD, FMT_F64, 0, 0, RM_RDN, 64'hffef_ffff_ffff_ffff, 64'hffef_ffff_ffff_ffff,
             64'hfff0_0000_0000_0000, 20'h05, 4'b0);
    directed(id, FPU_ADD, FMT_F64, 0, 0, RM_RUP, 64'hffef_ffff_ffff_ffff, 64'hffef_ffff_ffff_ffff,
             64'hffef_ffff_ffff_ffff, 20'h05, 4'b0);

    // Two subnormals sum into the smallest normal
    directed(id, FPU_ADD, FMT_F64, 0, 0, RM_RNE, 64'h0008_0000_0000_0000, 64'h0008_0000_0000_0000,
             64'h0010_0000_0000_0000, 20'h0, 4'b0);

    // Four f16 slots: 1 + 1, 1 - 1, the smallest subnormals, and a tie to even
    directed(id, FPU_ADD, FMT_F16, 0, 0, RM_RNE, 64'h3c00_0001_3c00_3c00, 64'h1000_0001_bc00_3c00,
             64'h3c00_0002_0000_4000, {5'b00001, 15'h0}, 4'b0);

    // Widening f16 subnormal plus f16 sNaN, and a widened subnormal sum
    directed(id, FPU_ADD, FMT_F16, 1, 0, RM_RNE, 64'hdead_beef_0001_3c00, 64'hdead_beef_8001_7c01,
             64'h0000_0000_7fc0_0000, 20'h10, 4'b0);
    directed(id, FPU_ADD, FMT_F32, 1, 0, RM_RNE, 64'h1234_5678_0000_0001, 64'h9abc_def0_0000_0001,
             64'h36b0_0000_0000_0000, 20'h0, 4'b0);

    // Compares of signed zeros and NaNs
    directed(id, FPU_MFEQ, FMT_F32, 0, 0, RM_RNE, 64'h8000_0000_0000_0000, 64'h0000_0000_8000_0000,
             64'h0, 20'h0, 4'b0011);
    directed(id, FPU_MFLT, FMT_F32, 0, 0, RM_RNE, 64'h7fc0_0000_bf80_0000, 64'h3f80_0000_3f80_0000,
             64'h0, {10'h0, 5'b10000, 5'b0}, 4'b0001);

    // Min and max order -0 below +0
    directed(id, FPU_MIN, FMT_F64, 0, 0, RM_RNE, 64'h0000_0000_0000_0000, 64'h8000_0000_0000_0000,
             64'h8000_0000_0000_0000, 20'h0, 4'b0);
    directed(id, FPU_MAX, FMT_F64, 0, 0, RM_RNE, 64'h8000_0000_0000_0000, 64'h0000_0000_0000_0000,
             64'h0000_0000_0000_0000, 20'h0, 4'b0);

    // Sign injection passes NaN payloads through
    directed(id, FPU_SGNJN, FMT_F64, 0, 0, RM_RNE, 64'h7ff0_0000_0000_0001, 64'h0000_0000_0000_0000,
             64'hfff0_0000_0000_0001, 20'h0, 4'b0);

    // Moves return b, and the later units' operations return zero
    directed(id, FPU_MV, FMT_F32, 0, 0, RM_RNE, 64'h1111_1111_2222_2222, 64'h3f80_0000_3f80_0000,
             64'h3f80_0000_3f80_0000, 20'h0, 4'b0);
    directed(id, FPU_DIV, FMT_F64, 0, 0, RM_RNE, 64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000,
             64'h0, 20'h0, 4'b0);
    idle();
    finish_case(id);
  endtask

  // Reset in mid-traffic, then an operation in the first cycle after it ends
  task automatic run_reset();
    int unsigned id = new_case("reset under traffic");
    expect_t exp;
    exp = '0;
    exp.case_id = 8'(id);
    exp.slots = 3'd1;
    exp.dst_width = 7'd64;
    exp.ignore = 1'b1;
    for (int unsigned count = 0; count < 4; count++) begin
      issue(FPU_ADD, FMT_F64, 0, 0, RM_RNE, {$urandom, $urandom}, {$urandom, $urandom}, exp);
    end
    @(posedge clk);
    #1;
    rst_ni  = 1'b0;
    valid_i = 1'b0;
    expected.delete();
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    valid_i = 1'b1;
    op_i = FPU_ADD;
    fmt_i = FMT_F64;
    wide_dst_i = 1'b0;
    wide_vs2_i = 1'b0;
    rm_i = RM_RNE;
    a_i = 64'h3ff0_0000_0000_0000;
    b_i = 64'h3ff0_0000_0000_0000;
    exp.result = 64'h4000_0000_0000_0000;
    exp.ignore = 1'b0;
    expected.push_back(exp);
    idle();
    finish_case(id);
  endtask

  initial begin
    string vec_dir;
    if (!$value$plusargs("vecdir=%s", vec_dir)) begin
      vec_dir = "build/fp_add/vectors";
    end
    $display("fp_add: reading vectors from %s", vec_dir);

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Plain formats
    for (int unsigned index = 0; index < 3; index++) begin
      fp_fmt_e fmt;
      string   tag;
      fmt = (index == 0) ? FMT_F16 : (index == 1) ? FMT_F32 : FMT_F64;
      tag = (index == 0) ? "f16" : (index == 1) ? "f32" : "f64";
      run_file(vec_dir, {"add_", tag, ".vec"}, FPU_ADD, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"sub_", tag, ".vec"}, FPU_SUB, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"sub_", tag, ".vec"}, FPU_RSUB, fmt, 0, 0, 1, 0);
      run_file(vec_dir, {"min_", tag, ".vec"}, FPU_MIN, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"max_", tag, ".vec"}, FPU_MAX, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"feq_", tag, ".vec"}, FPU_MFEQ, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"feq_", tag, ".vec"}, FPU_MFNE, fmt, 0, 0, 0, 1);
      run_file(vec_dir, {"flt_", tag, ".vec"}, FPU_MFLT, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"flt_", tag, ".vec"}, FPU_MFGT, fmt, 0, 0, 1, 0);
      run_file(vec_dir, {"fle_", tag, ".vec"}, FPU_MFLE, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"fle_", tag, ".vec"}, FPU_MFGE, fmt, 0, 0, 1, 0);
      run_file(vec_dir, {"class_", tag, ".vec"}, FPU_CLASS, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"sgnj_", tag, ".vec"}, FPU_SGNJ, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"sgnjn_", tag, ".vec"}, FPU_SGNJN, fmt, 0, 0, 0, 0);
      run_file(vec_dir, {"sgnjx_", tag, ".vec"}, FPU_SGNJX, fmt, 0, 0, 0, 0);
    end

    // Widening forms
    for (int unsigned index = 0; index < 2; index++) begin
      fp_fmt_e fmt;
      string   tag;
      fmt = (index == 0) ? FMT_F16 : FMT_F32;
      tag = (index == 0) ? "f16" : "f32";
      run_file(vec_dir, {"add_", tag, "_w.vec"}, FPU_ADD, fmt, 1, 0, 0, 0);
      run_file(vec_dir, {"sub_", tag, "_w.vec"}, FPU_SUB, fmt, 1, 0, 0, 0);
      run_file(vec_dir, {"add_", tag, "_wa.vec"}, FPU_ADD, fmt, 1, 1, 0, 0);
      run_file(vec_dir, {"sub_", tag, "_wa.vec"}, FPU_SUB, fmt, 1, 1, 0, 0);
    end

    run_directed();
    run_reset();

    repeat (4) @(negedge clk);
    if (expected.size() != 0) begin
      $display("FAIL: %0d results never arrived", expected.size());
      total_failed++;
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "fp_add: failures");
    end
    $finish;
  end

endmodule
