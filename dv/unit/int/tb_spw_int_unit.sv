// Integer unit testbench

module tb_spw_int_unit;

  import spw_pkg::*;
  import spw_if_pkg::*;

  localparam int unsigned MaxFailReports = 10;
  localparam int unsigned NumOps = 128;
  localparam int unsigned ProgressStep = 5000;

  typedef struct {
    int_op_e op;
    ew_e sew;
    logic wide;
    logic narrow;
    logic [1:0] vxrm;
    logic masked;
    logic [7:0] v0;
    lane_word_t a;
    lane_word_t a_hi;
    lane_word_t b;
    lane_word_t c;
    lane_word_t result;
    logic [7:0] sat;
  } vector_t;

  typedef struct {
    vector_t vector;
    longint unsigned due;
  } expect_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic valid_i = 1'b0;
  logic ready_o;
  int_op_e op_i = INT_ADD;
  ew_e sew_i = EW8;
  logic wide_dst_i = 1'b0;
  logic narrow_i = 1'b0;
  logic [1:0] vxrm_i = '0;
  logic masked_i = 1'b0;
  logic [7:0] v0_i = '0;
  lane_word_t a_i = '0;
  lane_word_t a_hi_i = '0;
  lane_word_t b_i = '0;
  lane_word_t c_i = '0;
  logic valid_o;
  lane_word_t result_o;
  logic [7:0] mask_o;
  logic [7:0] sat_o;

  always #5 clk = ~clk;

  spw_int_unit #(
      .LaneId(0)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .ready_o    (ready_o),
      .op_i       (op_i),
      .sew_i      (sew_i),
      .wide_dst_i (wide_dst_i),
      .wide_vs2_i (1'b0),
      .narrow_i   (narrow_i),
      .ext_ratio_i(2'd0),
      .src_part_i (3'd0),
      .eg_i       ('0),
      .masked_i   (masked_i),
      .v0_i       (v0_i),
      .a_i        (a_i),
      .a_hi_i     (a_hi_i),
      .b_i        (b_i),
      .c_i        (c_i),
      .vxrm_i     (vxrm_i),
      .valid_o    (valid_o),
      .result_o   (result_o),
      .mask_o     (mask_o),
      .sat_o      (sat_o)
  );

  vector_t vectors[$];
  expect_t expected[$];
  longint unsigned cycle = 0;
  longint unsigned last_due = 0;
  longint unsigned divide_due = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned op_passed[NumOps];
  int unsigned op_failed[NumOps];
  int unsigned reports = 0;
  bit stop_on_fail = 1'b0;

  task automatic fail(input string message);
    failed++;
    if (reports < MaxFailReports) begin
      $display("FAIL at cycle %0d: %s", cycle, message);
      reports++;
    end
    if (stop_on_fail) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stopping on the first failure");
    end
  endtask

  // Read the generated vectors
  task automatic load(input string path);
    int file;
    int count;
    int unsigned op;
    int unsigned sew;
    int unsigned wide;
    int unsigned narrow;
    int unsigned vxrm;
    int unsigned masked;
    int unsigned v0;
    vector_t vector;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open the vector file %s", path);
    end
    while (!$feof(
        file
    )) begin
      count = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          op,
          sew,
          wide,
          narrow,
          vxrm,
          masked,
          v0,
          vector.a,
          vector.a_hi,
          vector.b,
          vector.c,
          vector.result,
          vector.sat
      );
      if (count != 13) begin
        $fatal(1, "unparsed line %0d in %s", vectors.size() + 1, path);
      end
      vector.op = int_op_e'(op);
      vector.sew = ew_e'(sew);
      vector.wide = wide[0];
      vector.narrow = narrow[0];
      vector.vxrm = vxrm[1:0];
      vector.masked = masked[0];
      vector.v0 = v0[7:0];
      vectors.push_back(vector);
    end
    $fclose(file);
  endtask

  // Check the unit outputs of the current cycle
  task automatic check_outputs();
    if (ready_o != (cycle >= divide_due)) begin
      fail($sformatf("ready_o %0d with the divide result due at cycle %0d", ready_o, divide_due));
    end
    if (valid_o) begin
      if (expected.size() == 0) begin
        fail("valid_o without a micro-op in flight");
      end else if (expected[0].due != cycle) begin
        fail($sformatf(
             "%s result at cycle %0d, due at %0d",
             expected[0].vector.op.name(),
             cycle,
             expected[0].due
             ));
        void'(expected.pop_front());
      end else begin
        expect_t entry;
        entry = expected.pop_front();
        if (result_o !== entry.vector.result || sat_o !== entry.vector.sat) begin
          fail($sformatf(
               "%s sew %0d vxrm %0d v0 %0d/%h a %h a_hi %h b %h c %h: result %h sat %h, expected %h sat %h",
               entry.vector.op.name(),
               8 << entry.vector.sew,
               entry.vector.vxrm,
               entry.vector.masked,
               entry.vector.v0,
               entry.vector.a,
               entry.vector.a_hi,
               entry.vector.b,
               entry.vector.c,
               result_o,
               sat_o,
               entry.vector.result,
               entry.vector.sat
               ));
          op_failed[entry.vector.op]++;
        end else begin
          passed++;
          op_passed[entry.vector.op]++;
        end
      end
    end else if (expected.size() != 0 && expected[0].due <= cycle) begin
      fail($sformatf("%s result missing at cycle %0d", expected[0].vector.op.name(), expected[0].due
           ));
      void'(expected.pop_front());
    end
  endtask

  // Drive one micro-op or an idle cycle
  task automatic drive(input vector_t vector, input bit issue);
    valid_i <= issue;
    op_i <= vector.op;
    sew_i <= vector.sew;
    wide_dst_i <= vector.wide;
    narrow_i <= vector.narrow;
    vxrm_i <= vector.vxrm;
    masked_i <= vector.masked;
    v0_i <= vector.v0;
    a_i <= vector.a;
    a_hi_i <= vector.a_hi;
    b_i <= vector.b;
    c_i <= vector.c;
  endtask

  // Issue a micro-op when its result leaves after every older one, and a divide only when
  // the divider is free
  function automatic bit can_issue(input vector_t vector);
    longint unsigned due;
    due = cycle + 64'(int_latency(uop_code_t'(vector.op), vector.sew));
    if (vector.op inside {[INT_DIVU : INT_REM]} && !ready_o) begin
      return 1'b0;
    end
    return due > last_due;
  endfunction

  task automatic issue(input vector_t vector);
    expect_t entry;
    entry.vector = vector;
    entry.due = cycle + 64'(int_latency(uop_code_t'(vector.op), vector.sew));
    last_due = entry.due;
    if (vector.op inside {[INT_DIVU : INT_REM]}) begin
      divide_due = entry.due;
    end
    expected.push_back(entry);
    drive(vector, 1'b1);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Run the vectors in random order with random gaps
  task automatic run_vectors(input int unsigned gap_percent);
    int unsigned next_report;
    next_report = ProgressStep;
    vectors.shuffle();
    while (vectors.size() != 0 || expected.size() != 0) begin
      @(negedge clk);
      check_outputs();
      if (vectors.size() != 0 && $urandom_range(99) >= gap_percent && can_issue(vectors[0])) begin
        issue(vectors.pop_front());
      end else begin
        valid_i <= 1'b0;
      end
      if (passed + failed >= next_report) begin
        $display("tb_spw_int_unit: %0d checked, %0d to issue, %0d failed", passed + failed,
                 vectors.size(), failed);
        next_report += ProgressStep;
      end
    end
  endtask

  // Reset with a divide in flight, then issue in the first cycle after reset
  task automatic reset_in_divide();
    vector_t divide;
    vector_t add;
    divide = '{op: INT_DIVU, sew: EW64, a: 64'd1000, b: 64'd7, result: 64'd142, default: '0};
    add = '{
        op: INT_ADD,
        sew: EW32,
        a: 64'h1_0000_0002,
        b: 64'h3_0000_0004,
        result: 64'h4_0000_0006,
        default: '0
    };
    @(negedge clk);
    check_outputs();
    issue(divide);
    repeat (IDIV_LATENCY_E64 / 2) begin
      @(negedge clk);
      check_outputs();
      drive(divide, 1'b0);
    end
    rst_ni <= 1'b0;
    expected.delete();
    last_due   = 0;
    divide_due = 0;
    repeat (3) begin
      @(negedge clk);
      if (valid_o) begin
        fail("valid_o during reset");
      end
    end
    rst_ni <= 1'b1;
    @(negedge clk);
    if (!ready_o) begin
      fail("ready_o low in the first cycle after reset");
    end
    issue(add);
    @(negedge clk);
    check_outputs();
    issue(divide);
    for (int unsigned i = 0; i < IDIV_LATENCY_E64 + 4; i++) begin
      @(negedge clk);
      check_outputs();
      drive(add, 1'b0);
    end
    if (expected.size() != 0) begin
      fail("micro-ops lost after reset");
    end
  endtask

  initial begin
    string path;
    if ($test$plusargs("stop_on_fail")) begin
      stop_on_fail = 1'b1;
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors file given");
    end
    load(path);
    $display("tb_spw_int_unit: loaded %0d vectors from %s", vectors.size(), path);

    repeat (3) @(negedge clk);
    rst_ni <= 1'b1;

    $display("tb_spw_int_unit: reset in the middle of a divide");
    reset_in_divide();

    $display("tb_spw_int_unit: back to back, in random order");
    run_vectors(0);

    load(path);
    $display("tb_spw_int_unit: again with random gaps");
    run_vectors(40);

    $display("tb_spw_int_unit: reset in the middle of a divide after traffic");
    reset_in_divide();

    for (int unsigned op = 0; op < NumOps; op++) begin
      if (op_passed[op] + op_failed[op] != 0) begin
        int_op_e code;
        code = int_op_e'(op);
        $display("  %s: %0d passed, %0d failed", code.name(), op_passed[op], op_failed[op]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "tb_spw_int_unit failed");
    end
    $finish;
  end

endmodule
