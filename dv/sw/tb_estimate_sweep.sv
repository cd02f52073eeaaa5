// Estimate table sweep against Spike

module tb_estimate_sweep;

  import spw_fp_pkg::*;
  import spw_ref_fp_pkg::*;

  localparam int unsigned MaxPrinted = 20;
  localparam longint unsigned ProgressStep = 200000;
  localparam int unsigned OpRec7 = 0;
  localparam string FormatNames[4] = '{"", "f16", "f32", "f64"};
  localparam string OpNames[2] = '{"vfrec7", "vfrsqrt7"};

  initial begin
    string path;
    int fd;
    int fields;
    int unsigned format_code;
    int unsigned op;
    int unsigned rm;
    logic [63:0] value;
    logic [63:0] spike_result;
    logic [63:0] spike_flags;
    logic [63:0] model_result;
    fflags_t model_flags;
    longint unsigned checked;
    longint unsigned mismatches;
    longint unsigned per_group[4][2];
    int unsigned printed;

    checked = 0;
    mismatches = 0;
    printed = 0;
    foreach (per_group[f, o]) per_group[f][o] = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("tb_estimate_sweep: no +vectors= file given");
      $display("0 passed, 1 failed");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_estimate_sweep: cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end

    // Compare every vector, value and flags
    while (!$feof(
        fd
    )) begin
      fields =
          $fscanf(fd, "%d %d %d %h %h %h\n", format_code, op, rm, value, spike_result, spike_flags);
      if (fields != 6) break;
      model_flags = '0;
      if (op == OpRec7) begin
        model_result = fp_rec7(value, fp_fmt_e'(format_code), rm[2:0], model_flags);
      end else begin
        model_result = fp_rsqrt7(value, fp_fmt_e'(format_code), model_flags);
      end
      checked++;
      per_group[format_code][op]++;
      if (model_result != spike_result || 64'(model_flags) != spike_flags) begin
        mismatches++;
        if (printed < MaxPrinted) begin
          printed++;
          $display("  MISMATCH %s.%s rm %0d input %h: model %h flags %05b, Spike %h flags %05b",
                   OpNames[op], FormatNames[format_code], rm, value, model_result, model_flags,
                   spike_result, spike_flags[4:0]);
        end
      end
      if (checked % ProgressStep == 0) begin
        $display("tb_estimate_sweep: %0d vectors checked, %0d mismatches", checked, mismatches);
      end
    end
    $fclose(fd);

    // Summarize per format and operation
    for (int f = 1; f < 4; f++) begin
      for (int o = 0; o < 2; o++) begin
        $display("tb_estimate_sweep: %s.%s %0d vectors", OpNames[o], FormatNames[f],
                 per_group[f][o]);
      end
    end
    $display("tb_estimate_sweep: %0d vectors, %0d mismatches", checked, mismatches);
    if (checked == 0) $display("0 passed, 1 failed");
    else if (mismatches == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
