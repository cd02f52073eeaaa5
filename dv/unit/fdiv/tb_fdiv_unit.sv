// Divide and square root unit testbench

module tb_fdiv_unit;
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;

  typedef struct {
    fpu_op_e op;
    fp_fmt_e fmt;
    rm_e rm;
    lane_word_t a;
    lane_word_t b;
    lane_word_t result;
    fflags_t [3:0] flags;
    int unsigned line;
  } vector_t;

  typedef struct {
    vector_t vector;
    longint unsigned accept_cycle;
  } pending_t;

  logic clk;
  logic rst_n;
  logic valid_in;
  logic ready;
  fpu_op_e op;
  fp_fmt_e fmt;
  lane_word_t a;
  lane_word_t b;
  rm_e rm;
  logic valid_out;
  lane_word_t result;
  fflags_t [3:0] flags;

  spw_fdiv_unit dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid_in),
      .ready_o(ready),
      .op_i(op),
      .fmt_i(fmt),
      .a_i(a),
      .b_i(b),
      .rm_i(rm),
      .valid_o(valid_out),
      .result_o(result),
      .flags_o(flags)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  vector_t vectors[$];
  pending_t pending[$];
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned checked;
  int unsigned checked_latency;
  int unsigned resets;
  bit stop_on_fail;
  bit in_reset;
  int unsigned group_passed[3][4];
  int unsigned group_failed[3][4];

  function automatic int unsigned latency(fp_fmt_e format);
    unique case (format)
      FMT_F16: return FDIV_LATENCY_F16;
      FMT_F32: return FDIV_LATENCY_F32;
      default: return FDIV_LATENCY_F64;
    endcase
  endfunction

  function automatic string op_name(fpu_op_e code);
    unique case (code)
      FPU_DIV:  return "div";
      FPU_RDIV: return "rdiv";
      default:  return "sqrt";
    endcase
  endfunction

  function automatic int unsigned op_index(fpu_op_e code);
    unique case (code)
      FPU_DIV:  return 0;
      FPU_RDIV: return 1;
      default:  return 2;
    endcase
  endfunction

  task automatic fail(string message);
    failed++;
    $display("FAIL cycle %0d: %s", cycle, message);
    if (stop_on_fail) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_fdiv_unit failed");
    end
  endtask

  // Read the vector file
  task automatic load(string path);
    int file;
    int fields;
    int unsigned op_code;
    int unsigned fmt_code;
    int unsigned rm_code;
    int unsigned flag_codes[4];
    vector_t vector;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1, "tb_fdiv_unit failed");
    end
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%d %d %d %h %h %h %h %h %h %h\n",
          op_code,
          fmt_code,
          rm_code,
          vector.a,
          vector.b,
          vector.result,
          flag_codes[0],
          flag_codes[1],
          flag_codes[2],
          flag_codes[3]
      );
      if (fields != 10) begin
        $display("FAIL: %s line %0d does not parse", path, vectors.size() + 1);
        $display("0 passed, 1 failed");
        $fatal(1, "tb_fdiv_unit failed");
      end
      vector.op  = (op_code == 0) ? FPU_DIV : ((op_code == 1) ? FPU_RDIV : FPU_SQRT);
      vector.fmt = fp_fmt_e'(fmt_code);
      vector.rm  = rm_e'(rm_code);
      for (int slot = 0; slot < 4; slot++) begin
        vector.flags[slot] = fflags_t'(flag_codes[slot]);
      end
      vector.line = vectors.size() + 1;
      vectors.push_back(vector);
    end
    $fclose(file);
    $display("tb_fdiv_unit: %0d micro-ops from %s", vectors.size(), path);
  endtask

  // Count cycles and check every result in order
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_reset && (valid_out || ready)) begin
      fail("valid_o or ready_o during reset");
    end
    if (rst_n && valid_out) begin
      if (pending.size() == 0) begin
        fail("result without a micro-op");
      end else begin
        pending_t entry;
        vector_t  vector;
        entry  = pending.pop_front();
        vector = entry.vector;
        checked++;
        if (cycle - entry.accept_cycle != longint'(latency(vector.fmt))) begin
          fail($sformatf(
               "line %0d took %0d cycles, expected %0d",
               vector.line,
               cycle - entry.accept_cycle,
               latency(
                   vector.fmt
               )
               ));
        end else begin
          checked_latency++;
        end
        if (result !== vector.result || flags !== vector.flags) begin
          group_failed[op_index(vector.op)][vector.fmt]++;
          fail($sformatf(
               "line %0d %s fmt %0d rm %0d a %h b %h: result %h flags %h %h %h %h, expected %h flags %h %h %h %h",
               vector.line,
               op_name(
                   vector.op
               ),
               vector.fmt,
               vector.rm,
               vector.a,
               vector.b,
               result,
               flags[0],
               flags[1],
               flags[2],
               flags[3],
               vector.result,
               vector.flags[0],
               vector.flags[1],
               vector.flags[2],
               vector.flags[3]
               ));
        end else begin
          group_passed[op_index(vector.op)][vector.fmt]++;
          passed++;
        end
      end
    end
  end

  // Reset the unit for a few cycles, dropping the micro-op in flight
  task automatic pulse_reset(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    valid_in = 1'b0;
    pending.delete();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    resets++;
    if (ready) begin
      fail("ready_o in the cycle reset ends");
    end
  endtask

  // Offer one micro-op and wait for its handshake
  task automatic issue(vector_t vector);
    valid_in = 1'b1;
    op = vector.op;
    fmt = vector.fmt;
    rm = vector.rm;
    a = vector.a;
    b = vector.b;
    forever begin
      @(posedge clk);
      if (ready) begin
        pending.push_back('{vector: vector, accept_cycle: cycle});
        break;
      end
    end
    @(negedge clk);
    valid_in = 1'b0;
    op = fpu_op_e'($urandom_range(48, 50));
    a = {$urandom, $urandom};
    b = {$urandom, $urandom};
  endtask

  initial begin
    string path;
    int unsigned next_reset;
    rst_n = 1'b1;
    in_reset = 1'b0;
    valid_in = 1'b0;
    op = FPU_DIV;
    fmt = FMT_F64;
    rm = RM_RNE;
    a = '0;
    b = '0;
    cycle = 0;
    passed = 0;
    failed = 0;
    checked = 0;
    stop_on_fail = $test$plusargs("stop_on_fail");
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: no +vectors= file");
      $display("0 passed, 1 failed");
      $fatal(1, "tb_fdiv_unit failed");
    end
    load(path);
    void'($urandom(7));

    // Reset from the random initial state, then offer the first micro-op in the cycle it ends
    #1;
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    next_reset = 500;
    foreach (vectors[index]) begin
      // Mix back-to-back issue with random gaps
      if ($urandom_range(0, 1) == 1) begin
        repeat ($urandom_range(1, 4)) @(negedge clk);
      end
      issue(vectors[index]);

      // Reset in the middle of some operations, and retry the micro-op afterwards
      if (index == next_reset) begin
        repeat ($urandom_range(0, latency(vectors[index].fmt) - 2)) @(negedge clk);
        pulse_reset($urandom_range(1, 3));
        issue(vectors[index]);
        next_reset += $urandom_range(300, 900);
      end
      if (index % 2000 == 1999) begin
        $display("tb_fdiv_unit: %0d of %0d micro-ops issued, %0d passed, %0d failed", index + 1,
                 vectors.size(), passed, failed);
      end
    end

    // Drain
    repeat (FDIV_LATENCY_F64 + 2) @(negedge clk);
    if (pending.size() != 0) begin
      fail($sformatf("%0d results missing", pending.size()));
    end
    foreach (group_passed[op_code, fmt_code]) begin
      if (group_passed[op_code][fmt_code] + group_failed[op_code][fmt_code] != 0) begin
        $display("tb_fdiv_unit: %s fmt %0d: %0d passed, %0d failed", op_name(
                 op_code == 0 ? FPU_DIV : (op_code == 1 ? FPU_RDIV : FPU_SQRT)), fmt_code,
                 group_passed[op_code][fmt_code], group_failed[op_code][fmt_code]);
      end
    end
    $display("tb_fdiv_unit: %0d latencies checked, %0d resets in flight", checked_latency, resets);
    if (checked != vectors.size()) begin
      fail($sformatf("%0d of %0d micro-ops checked", checked, vectors.size()));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "tb_fdiv_unit failed");
    end
    $finish;
  end

endmodule
