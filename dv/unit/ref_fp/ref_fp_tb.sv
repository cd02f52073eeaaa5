// Reference FP arithmetic against softfloat vectors

module ref_fp_tb;

  import spw_fp_pkg::*;
  import spw_ref_fp_pkg::*;

  int passed;
  int failed;

  function automatic fp_fmt_e parse_fmt(input string name);
    case (name)
      "bf16":  return REF_FMT_BF16;
      "f16":   return FMT_F16;
      "f32":   return FMT_F32;
      default: return FMT_F64;
    endcase
  endfunction

  // Compute one vector with the model
  function automatic void evaluate(input string op, input string src_name, input string dst_name,
                                   input bit wide_a, input logic [2:0] rm, input logic [63:0] a,
                                   input logic [63:0] b, input logic [63:0] c,
                                   output logic [63:0] result, output fflags_t flags);
    fp_fmt_e src_fmt;
    fp_fmt_e dst_fmt;
    fp_fmt_e a_fmt;
    src_fmt = parse_fmt(src_name);
    dst_fmt = parse_fmt(dst_name);
    a_fmt   = wide_a ? dst_fmt : src_fmt;
    flags   = '0;
    case (op)
      "add":   result = fp_add(a, a_fmt, b, src_fmt, 0, dst_fmt, rm, flags);
      "sub":   result = fp_add(a, a_fmt, b, src_fmt, 1, dst_fmt, rm, flags);
      "mul":   result = fp_mul(a, b, src_fmt, dst_fmt, rm, flags);
      "fma":   result = fp_fma(a, b, c, src_fmt, dst_fmt, 0, 0, rm, flags);
      "min":   result = fp_minmax(a, b, src_fmt, 0, flags);
      "max":   result = fp_minmax(a, b, src_fmt, 1, flags);
      "feq":   result = 64'(fp_compare(a, b, src_fmt, CMP_EQ, flags));
      "flt":   result = 64'(fp_compare(a, b, src_fmt, CMP_LT, flags));
      "fle":   result = 64'(fp_compare(a, b, src_fmt, CMP_LE, flags));
      "class": result = 64'(fp_class(a, src_fmt));
      "sgnj":  result = fp_sgnj(a, b, src_fmt, SGNJ_COPY);
      "sgnjn": result = fp_sgnj(a, b, src_fmt, SGNJ_NEGATE);
      "sgnjx": result = fp_sgnj(a, b, src_fmt, SGNJ_XOR);
      "div":   result = fp_div(a, b, src_fmt, rm, flags);
      "sqrt":  result = fp_sqrt(a, src_fmt, rm, flags);
      "cvt":   result = fp_convert(a, src_fmt, dst_fmt, rm, flags);
      "f2i":   result = fp_to_int(a, src_fmt, dst_name.atoi(), 1, rm, flags);
      "f2u":   result = fp_to_int(a, src_fmt, dst_name.atoi(), 0, rm, flags);
      "i2f":   result = int_to_fp(a, src_name.atoi(), 1, dst_fmt, rm, flags);
      "u2f":   result = int_to_fp(a, src_name.atoi(), 0, dst_fmt, rm, flags);
      default: begin
        result = 'x;
        $fatal(1, "ref_fp_tb: unknown op %s", op);
      end
    endcase
  endfunction

  // Check one vector file
  task automatic run_file(input string op, input string src_name, input string dst_name,
                          input bit wide_a, input string path);
    int fd;
    int count;
    int file_failed;
    int rm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] expected;
    logic [7:0] expected_flags;
    logic [63:0] result;
    fflags_t flags;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open", path);
      failed++;
      return;
    end
    count = 0;
    file_failed = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h %h", rm, a, b, c, expected, expected_flags
    ) == 6) begin
      evaluate(op, src_name, dst_name, wide_a, 3'(rm), a, b, c, result, flags);
      count++;
      if (result !== expected || 8'(flags) !== expected_flags) begin
        file_failed++;
        if (file_failed <= 5) begin
          $display(
              "FAIL %s %s->%s rm %0d a %h b %h c %h: got %h flags %02h, expected %h flags %02h",
              op, src_name, dst_name, rm, a, b, c, result, 8'(flags), expected, expected_flags);
        end
      end
    end
    $fclose(fd);
    if (count == 0) begin
      $display("FAIL %s: no vectors read", path);
      failed++;
      return;
    end
    $display("ref_fp: %-6s %s->%s%s %0d vectors, %0d mismatches", op, src_name, dst_name,
             wide_a ? " (wide a)" : "", count, file_failed);
    if (file_failed == 0) passed++;
    else failed++;
  endtask

  // Run every vector file named in the list given by +list
  task automatic run();
    string list_path;
    string op;
    string src_name;
    string dst_name;
    string path;
    int wide_a;
    int list_fd;

    passed = 0;
    failed = 0;
    $display("ref_fp: FP vectors");
    if (!$value$plusargs("list=%s", list_path)) begin
      $display("FAIL ref_fp: +list=FILE is required");
      failed++;
      return;
    end
    list_fd = $fopen(list_path, "r");
    if (list_fd == 0) begin
      $display("FAIL ref_fp: cannot open %s", list_path);
      failed++;
      return;
    end
    while ($fscanf(
        list_fd, "%s %s %s %d %s", op, src_name, dst_name, wide_a, path
    ) == 5) begin
      run_file(op, src_name, dst_name, wide_a != 0, path);
    end
    $fclose(list_fd);
    if (passed == 0 && failed == 0) begin
      $display("FAIL ref_fp: no vector files in %s", list_path);
      failed++;
    end
  endtask

endmodule
