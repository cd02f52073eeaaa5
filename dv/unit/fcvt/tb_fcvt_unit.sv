// Conversion and estimate unit testbench

module tb_fcvt_unit;

  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;

  localparam int unsigned MaxFailReports = 10;
  localparam int unsigned FieldCount = 9;

  typedef struct {
    logic [6:0] op;
    logic [1:0] sew;
    logic wide;
    logic narrow;
    logic [2:0] rm;
    logic [63:0] a;
    logic [63:0] a_hi;
    logic [63:0] result;
    logic [39:0] flags;
    int unsigned line;
  } vector_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic valid_i = 1'b0;
  fpu_op_e op_i = FPU_CVT_XU_F;
  ew_e sew_i = EW32;
  logic wide_dst_i = 1'b0;
  logic narrow_i = 1'b0;
  lane_word_t a_i = '0;
  lane_word_t a_hi_i = '0;
  rm_e rm_i = RM_RNE;
  logic valid_o;
  lane_word_t result_o;
  fflags_t [7:0] flags_o;

  always #5 clk = ~clk;

  spw_fcvt_unit dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .op_i      (op_i),
      .sew_i     (sew_i),
      .wide_dst_i(wide_dst_i),
      .narrow_i  (narrow_i),
      .a_i       (a_i),
      .a_hi_i    (a_hi_i),
      .rm_i      (rm_i),
      .valid_o   (valid_o),
      .result_o  (result_o),
      .flags_o   (flags_o)
  );

  vector_t pending[$];
  string kind_name;
  int unsigned kind_passed;
  int unsigned kind_failed;
  int unsigned total_passed = 0;
  int unsigned total_failed = 0;
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  // Compare every result with the oldest vector in flight
  always @(posedge clk) begin
    if (rst_ni && valid_o) begin
      vector_t expected;
      int unsigned slots;
      logic [39:0] flag_mask;
      if (pending.size() == 0) begin
        $display("fcvt: %s result with no micro-op in flight", kind_name);
        kind_failed++;
      end else begin
        expected = pending.pop_front();
        slots = 8 >> (expected.wide ? expected.sew + 1 : expected.sew);
        flag_mask = (40'd1 << (5 * slots)) - 40'd1;
        if (result_o === expected.result && (flags_o & flag_mask) === expected.flags) begin
          kind_passed++;
        end else begin
          kind_failed++;
          if (total_failed + kind_failed <= MaxFailReports) begin
            $display(
                "fcvt: FAIL %s line %0d op %0d sew %0d wide %0d narrow %0d rm %0d a %h a_hi %h",
                kind_name, expected.line, expected.op, expected.sew, expected.wide,
                expected.narrow, expected.rm, expected.a, expected.a_hi);
            $display("fcvt:   expected %h flags %h, got %h flags %h", expected.result,
                     expected.flags, result_o, flags_o & flag_mask);
          end
          if (stop_on_fail) begin
            $display("%0d passed, %0d failed", total_passed + kind_passed,
                     total_failed + kind_failed);
            $fatal(1, "fcvt: stopped at the first failure");
          end
        end
      end
    end
  end

  // Drive one file of vectors, back to back or with random idle cycles, with an optional reset
  task automatic run_file(input string name, input string path, input bit gaps,
                          input int unsigned reset_line);
    int fd;
    int count;
    int unsigned line;
    vector_t vector;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "fcvt: cannot open %s", path);
    kind_name = name;
    kind_passed = 0;
    kind_failed = 0;
    line = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h\n",
          vector.op,
          vector.sew,
          vector.wide,
          vector.narrow,
          vector.rm,
          vector.a,
          vector.a_hi,
          vector.result,
          vector.flags
      );
      if (count != FieldCount) $fatal(1, "fcvt: %s line %0d does not parse", path, line + 1);
      line++;
      vector.line = line;
      @(negedge clk);

      // Reset with micro-ops in flight and this one offered, then offer it again right after
      if (line == reset_line) begin
        valid_i = 1'b1;
        a_i = vector.a;
        rst_ni = 1'b0;
        repeat (2) @(negedge clk);
        if (valid_o !== 1'b0) begin
          $display("fcvt: FAIL valid_o asserted during reset");
          kind_failed++;
        end
        pending.delete();
        rst_ni = 1'b1;
      end
      while (gaps && $urandom_range(
          3
      ) == 0) begin
        valid_i = 1'b0;
        @(negedge clk);
      end
      valid_i = 1'b1;
      op_i = fpu_op_e'(vector.op);
      sew_i = ew_e'(vector.sew);
      wide_dst_i = vector.wide;
      narrow_i = vector.narrow;
      rm_i = rm_e'(vector.rm);
      a_i = vector.a;
      a_hi_i = vector.a_hi;
      pending.push_back(vector);
    end
    $fclose(fd);
    if (line == 0) $fatal(1, "fcvt: %s holds no vectors", path);

    // Drain before reporting
    @(negedge clk);
    valid_i = 1'b0;
    while (pending.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    $display("fcvt: %-22s %6d passed, %0d failed%s", name, kind_passed, kind_failed,
             reset_line != 0 ? " (reset in traffic)" : gaps ? " (with idle cycles)" : "");
    total_passed += kind_passed;
    total_failed += kind_failed;
  endtask

  initial begin
    string vecdir;
    string index_path;
    string name;
    string file;
    int fd;
    int files;
    if (!$value$plusargs("vecdir=%s", vecdir)) $fatal(1, "fcvt: +vecdir= is missing");
    index_path = {vecdir, "/index.txt"};
    fd = $fopen(index_path, "r");
    if (fd == 0) $fatal(1, "fcvt: cannot open %s", index_path);

    // Leave reset with the inputs idle
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);

    files = 0;
    while ($fscanf(
        fd, "%s %s\n", name, file
    ) == 2) begin
      run_file(name, {vecdir, "/", file}, files % 2 == 1, 0);
      files++;
    end
    $fclose(fd);
    if (files == 0) $fatal(1, "fcvt: %s lists no vector files", index_path);

    // Repeat the first file with a reset in the middle of its traffic
    fd = $fopen(index_path, "r");
    if ($fscanf(fd, "%s %s\n", name, file) != 2) $fatal(1, "fcvt: %s does not parse", index_path);
    $fclose(fd);
    run_file(name, {vecdir, "/", file}, 1'b0, 500);

    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "fcvt: failures");
    $finish;
  end

endmodule
