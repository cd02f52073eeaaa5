// FMA unit testbench

module tb_fma_unit;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;

  localparam int unsigned Latency = 5;
  localparam int unsigned MaxFiles = 32;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned ProgressStep = 10000;

  typedef logic [$clog2(MaxFiles)-1:0] file_index_t;

  typedef struct {
    rm_e rm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    logic [4:0] flags;
    int line;
  } vector_t;

  typedef struct {
    string kind;
    string format_name;
    fp_fmt_e source_fmt;
    bit bf16;
    bit widening;
    string path;
    int source_w;
    int dest_w;
    int slots;
    int count;
    int remaining;
    int passed;
    int failed;
    int next_mode;
  } file_t;

  typedef struct {
    int file;
    int issue_cycle;
    fma_op_e op;
    rm_e rm;
    logic [3:0] checked;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    fflags_t [3:0] flags;
    int line[4];
  } expect_t;

  logic clk;
  logic rst_n;
  logic valid;
  fma_op_e op;
  fp_fmt_e fmt;
  logic wide_dst;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] c;
  rm_e rm;
  logic valid_out;
  logic [63:0] result;
  fflags_t [3:0] flags;

  spw_fma_unit dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid),
      .op_i(op),
      .fmt_i(fmt),
      .wide_dst_i(wide_dst),
      .a_i(a),
      .b_i(b),
      .c_i(c),
      .rm_i(rm),
      .valid_o(valid_out),
      .result_o(result),
      .flags_o(flags)
  );

  int cycle;
  int failed_other;
  int reports;
  int file_count;
  file_t files[MaxFiles];
  vector_t pools[MaxFiles][5][$];
  expect_t pending[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic int format_width(input fp_fmt_e format);
    unique case (format)
      FMT_F16: return 16;
      FMT_F32: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic logic [63:0] field_mask(input int width);
    return (width == 64) ? '1 : (64'h1 << width) - 1;
  endfunction

  function automatic logic [63:0] negate(input logic [63:0] value, input int width);
    return value ^ (64'h1 << (width - 1));
  endfunction

  function automatic int total_passed();
    int sum = 0;
    for (int index = 0; index < file_count; index++) begin
      sum += files[index].passed;
    end
    return sum;
  endfunction

  function automatic int total_failed();
    int sum = failed_other;
    for (int index = 0; index < file_count; index++) begin
      sum += files[index].failed;
    end
    return sum;
  endfunction

  // Compare one returned word against its expectation
  task automatic check_result(input expect_t expected);
    int dest_w;
    int slots;
    dest_w = files[expected.file].dest_w;
    slots  = files[expected.file].slots;
    if (cycle != expected.issue_cycle + Latency) begin
      files[expected.file].failed += slots;
      $display("FAIL %s: result after %0d cycles, expected %0d", files[expected.file].path,
               cycle - expected.issue_cycle, Latency);
      return;
    end
    for (int slot = 0; slot < 4; slot++) begin
      logic [63:0] got;
      logic [63:0] want;
      got  = (result >> (slot * dest_w)) & field_mask(dest_w);
      want = (expected.result >> (slot * dest_w)) & field_mask(dest_w);
      if (slot >= slots) begin
        if (flags[slot] != '0) begin
          files[expected.file].failed++;
          $display("FAIL %s: flags %b on unused slot %0d", files[expected.file].path, flags[slot],
                   slot);
        end
      end else if (expected.checked[slot]) begin
        if (got === want && flags[slot] === expected.flags[slot]) begin
          files[expected.file].passed++;
        end else begin
          files[expected.file].failed++;
          if (reports < MaxReports) begin
            reports++;
            $display(
                "FAIL %s line %0d slot %0d %s rm %0d: a %h b %h c %h -> %h flags %b, expected %h flags %b",
                files[expected.file].path, expected.line[slot], slot, expected.op.name(),
                expected.rm, expected.a, expected.b, expected.c, got, flags[slot], want,
                expected.flags[slot]);
          end
        end
      end
    end
  endtask

  // Check the outputs of the cycle that just ended
  task automatic sample_outputs();
    if (valid_out) begin
      if (pending.size() == 0) begin
        failed_other++;
        $display("FAIL: valid_o without a pending operation");
      end else begin
        check_result(pending.pop_front());
      end
    end else if (pending.size() != 0 && pending[0].issue_cycle + Latency <= cycle) begin
      files[pending[0].file].failed += files[pending[0].file].slots;
      $display("FAIL %s: no result %0d cycles after issue", files[pending[0].file].path, Latency);
      void'(pending.pop_front());
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    sample_outputs();
  endtask

  // Read one vector file into its per-mode pools
  task automatic load_file(input file_index_t index);
    int fd;
    int line;
    logic [2:0] mode;
    vector_t vector;
    fd = $fopen(files[index].path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", files[index].path);
      failed_other++;
      return;
    end
    line = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h %h\n", mode, vector.a, vector.b, vector.c, vector.result, vector.flags
    ) == 6) begin
      line++;
      vector.rm   = rm_e'(mode);
      vector.line = line;
      vector.a &= field_mask(files[index].source_w);
      vector.b &= field_mask(files[index].source_w);
      vector.c &= field_mask(files[index].dest_w);
      pools[index][mode].push_back(vector);
    end
    $fclose(fd);
    files[index].count = line;
    files[index].remaining = line;
    if (line == 0) begin
      $display("FAIL: no vectors in %s", files[index].path);
      failed_other++;
    end
  endtask

  // Read the manifest of vector files
  task automatic load_manifest(input string manifest);
    int fd;
    string kind;
    string format_name;
    int widening;
    string path;
    fd = $fopen(manifest, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", manifest);
      failed_other++;
      return;
    end
    while (file_count < MaxFiles && $fscanf(
        fd, "%s %s %d %s\n", kind, format_name, widening, path
    ) == 4) begin
      file_t entry;
      entry.kind = kind;
      entry.format_name = format_name;
      unique case (format_name)
        "bf16":  entry.source_fmt = FMT_F16;
        "f16":   entry.source_fmt = FMT_F16;
        "f32":   entry.source_fmt = FMT_F32;
        default: entry.source_fmt = FMT_F64;
      endcase
      entry.bf16 = (format_name == "bf16");
      entry.widening = (widening != 0);
      entry.path = path;
      entry.source_w = format_width(entry.source_fmt);
      entry.dest_w = entry.widening ? 2 * entry.source_w : entry.source_w;
      entry.slots = 64 / entry.dest_w;
      entry.passed = 0;
      entry.failed = 0;
      entry.next_mode = 0;
      files[file_count] = entry;
      load_file(file_index_t'(file_count));
      $display("loaded %0d %s %s%s vectors from %s", files[file_count].count, kind, format_name,
               entry.widening ? " wide" : "", path);
      file_count++;
    end
    $fclose(fd);
  endtask

  // Issue one packed operation from a file, mapped onto a random operation code
  task automatic issue(input file_index_t index);
    expect_t expected;
    fma_op_e code;
    int mode;
    int source_w;
    int dest_w;
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [63:0] vd;

    // Pack vectors of one rounding mode, since the mode is shared by the word
    mode = files[index].next_mode;
    while (pools[index][mode].size() == 0) begin
      mode = (mode + 1) % 5;
    end
    files[index].next_mode = (mode + 1) % 5;
    if (files[index].kind == "mul") begin
      code = FMA_MUL;
    end else if (files[index].bf16) begin
      code = FMA_WMACC_BF16;
    end else if (files[index].widening) begin
      code = fma_op_e'($urandom_range(3));
    end else begin
      code = fma_op_e'($urandom_range(7));
    end
    source_w = files[index].source_w;
    dest_w = files[index].dest_w;

    expected.file = int'(index);
    expected.op = code;
    expected.rm = rm_e'(mode);
    expected.checked = '0;
    expected.result = '0;
    expected.flags = '0;
    expected.line = '{default: 0};
    vs1 = '0;
    vs2 = '0;
    vd = {$urandom, $urandom};
    for (int slot = 0; slot < files[index].slots; slot++) begin
      vector_t vector;
      logic [63:0] x;
      logic [63:0] y;
      logic [63:0] z;
      if (pools[index][mode].size() == 0) begin
        break;
      end
      vector = pools[index][mode].pop_front();
      files[index].remaining--;
      expected.checked[slot] = 1'b1;
      expected.line[slot] = vector.line;
      expected.result |= vector.result << (slot * dest_w);
      expected.flags[slot] = vector.flags;

      // Negate operands so that the operation gives the generated a * b + c
      x = vector.a;
      y = vector.b;
      z = vector.c;
      unique case (code)
        FMA_NMACC, FMA_NMADD: begin
          x = negate(x, source_w);
          z = negate(z, dest_w);
        end
        FMA_MSAC, FMA_MSUB: z = negate(z, dest_w);
        FMA_NMSAC, FMA_NMSUB: x = negate(x, source_w);
        default: ;
      endcase
      vs1 |= y << (slot * source_w);
      if (code inside {FMA_MADD, FMA_NMADD, FMA_MSUB, FMA_NMSUB}) begin
        vd &= ~(field_mask(dest_w) << (slot * dest_w));
        vd |= x << (slot * dest_w);
        vs2 |= z << (slot * source_w);
      end else begin
        vs2 |= x << (slot * source_w);
        if (code != FMA_MUL) begin
          vd &= ~(field_mask(dest_w) << (slot * dest_w));
          vd |= z << (slot * dest_w);
        end
      end
    end

    // Fill the unused upper half of narrow sources, which the unit must ignore
    if (files[index].widening) begin
      vs1[63:32] = $urandom;
      vs2[63:32] = $urandom;
    end
    expected.a = vs2;
    expected.b = vs1;
    expected.c = vd;
    expected.issue_cycle = cycle;
    pending.push_back(expected);

    valid = 1'b1;
    op = code;
    fmt = files[index].source_fmt;
    wide_dst = files[index].widening;
    a = vs2;
    b = vs1;
    c = vd;
    rm = rm_e'(mode);
  endtask

  // Interleave every file at random, with an idle cycle now and then
  task automatic run_all();
    int remaining;
    int issued;
    int total;
    remaining = 0;
    for (int index = 0; index < file_count; index++) begin
      remaining += files[index].remaining;
    end
    total  = remaining;
    issued = 0;
    while (remaining > 0) begin
      int pick;
      int previous_remaining;
      if ($urandom_range(7) == 0) begin
        valid = 1'b0;
        next_cycle();
        continue;
      end
      pick = $urandom_range(file_count - 1);
      while (files[pick].remaining == 0) begin
        pick = (pick + 1) % file_count;
      end
      previous_remaining = files[pick].remaining;
      issue(file_index_t'(pick));
      remaining -= previous_remaining - files[pick].remaining;
      if ((total - remaining) / ProgressStep != issued / ProgressStep) begin
        $display("issued %0d of %0d vectors, %0d failed so far", total - remaining, total,
                 total_failed());
      end
      issued = total - remaining;
      next_cycle();
    end
    valid = 1'b0;
    while (pending.size() != 0) begin
      next_cycle();
    end
  endtask

  // Stop at the first failure under +stop_on_fail
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(posedge clk) begin
    if (stop_on_fail && total_failed() != 0) begin
      $display("%0d passed, %0d failed", total_passed(), total_failed());
      $fatal(1, "fma: stopped at the first failure");
    end
  end

  initial begin
    string manifest;
    int seed;

    cycle = 0;
    failed_other = 0;
    reports = 0;
    file_count = 0;
    valid = 1'b0;
    op = FMA_MACC;
    fmt = FMT_F32;
    wide_dst = 1'b0;
    a = '0;
    b = '0;
    c = '0;
    rm = RM_RNE;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    // Reset with an operation offered, which must not come out
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    valid = 1'b1;
    @(negedge clk);
    valid = 1'b0;
    rst_n = 1'b1;
    repeat (Latency + 2) begin
      @(negedge clk);
      if (valid_out) begin
        failed_other++;
        $display("FAIL: valid_o after reset without an operation");
      end
    end

    if (!$value$plusargs("manifest=%s", manifest)) begin
      $display("FAIL: no +manifest given");
      failed_other++;
    end else begin
      load_manifest(manifest);
      run_all();
    end

    for (int index = 0; index < file_count; index++) begin
      $display("%s %s%s: %0d vectors, %0d passed, %0d failed (%s)", files[index].kind,
               files[index].format_name, files[index].widening ? " wide" : "", files[index].count,
               files[index].passed, files[index].failed, files[index].path);
    end
    if (total_passed() == 0) begin
      $display("FAIL: no vectors were checked");
      failed_other++;
    end
    $display("%0d passed, %0d failed", total_passed(), total_failed());
    $finish(0);
  end

endmodule
