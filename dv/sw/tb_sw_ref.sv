// Reference model against a Spike trace

module tb_sw_ref;

  import spw_ref_pkg::*;
  import spw_sw_trace_pkg::*;

  localparam int unsigned MaxPrinted = 20;

  // Flat memory with identity translation, as Spike sees it
  class sw_mem_cb extends ref_mem_cb;
    byte unsigned bytes[longint unsigned];

    virtual function int translate(longint unsigned vaddr, bit is_store,
                                   output longint unsigned paddr);
      paddr = vaddr;
      return 0;
    endfunction

    virtual function bit read_byte(longint unsigned paddr, output byte unsigned value);
      value = bytes.exists(paddr) ? bytes[paddr] : 8'h00;
      return 1'b0;
    endfunction

    virtual function bit write_byte(longint unsigned paddr, byte unsigned value);
      bytes[paddr] = value;
      return 1'b0;
    endfunction
  endclass

  int unsigned mismatches = 0;
  int unsigned printed = 0;

  function automatic void mismatch(string message);
    mismatches++;
    if (printed < MaxPrinted) begin
      printed++;
      $display("  MISMATCH %s", message);
    end
  endfunction

  function automatic logic [511:0] model_vreg(ref_model model, int unsigned number);
    logic [511:0] value;
    for (int j = 0; j < VlenBytes; j++) value[8*j+:8] = model.vreg[number][j];
    return value;
  endfunction

  // Compare the CSRs that Spike logged with the model state
  function automatic void check_csr(ref_model model, string where, int unsigned number,
                                    logic [63:0] value);
    logic [63:0] observed;
    case (number)
      CsrFflags: observed = 64'(model.fflags);
      CsrFrm: observed = 64'(model.frm);
      CsrVstart: observed = 64'(model.vstart);
      CsrVxsat: observed = 64'(model.vxsat);
      CsrVxrm: observed = 64'(model.vxrm);
      CsrVl: observed = 64'(model.vl);
      CsrVtype: observed = model.vtype;
      default: return;
    endcase
    if (observed != value) begin
      mismatch($sformatf("%s: CSR %03h is %h, Spike %h", where, number, observed, value));
    end
  endfunction

  initial begin
    string path;
    sw_trace trace;
    sw_mem_cb memory;
    ref_model model;
    ref_report_t report;
    string where;

    trace  = new();
    memory = new();
    if (!$value$plusargs("trace=%s", path) || !trace.read(path)) begin
      $display("tb_sw_ref: cannot read the trace given by +trace=");
      $display("0 passed, 1 failed");
      $finish;
    end
    $display("tb_sw_ref: %s, %0d vector instructions", path, trace.steps.size());
    foreach (trace.image[address]) memory.bytes[address] = trace.image[address];
    model = new(memory);

    // Step every instruction and compare its effects
    foreach (trace.steps[index]) begin
      sw_step step;
      step   = trace.steps[index];
      where  = $sformatf("step %0d (%08h)", index, step.insn);
      report = model.step(step.insn, step.rs1, step.rs2, step.frs1, 8'(index));
      if (report.status != STATUS_DONE) begin
        mismatch($sformatf(
                 "%s: model reports status %0d cause %0d, Spike completed it",
                 where,
                 report.status,
                 report.cause
                 ));
        continue;
      end
      if (step.scalar_kind != ScalarNone) begin
        if (!report.result_valid || report.result != step.scalar) begin
          mismatch($sformatf(
                   "%s: scalar result %h (valid %0d), Spike %h",
                   where,
                   report.result,
                   report.result_valid,
                   step.scalar
                   ));
        end
      end
      foreach (step.vreg_number[k]) begin
        logic [511:0] observed;
        observed = model_vreg(model, step.vreg_number[k]);
        if (observed != step.vreg_value[k]) begin
          mismatch(
              $sformatf(
              "%s: v%0d is %h, Spike %h", where, step.vreg_number[k], observed, step.vreg_value[k]
              ));
        end
      end
      foreach (step.csr_number[k]) check_csr(model, where, step.csr_number[k], step.csr_value[k]);
    end

    // Final registers and every byte the vector stores wrote
    for (int number = 0; number < 32; number++) begin
      if (model_vreg(model, number) != trace.final_vreg[number]) begin
        mismatch($sformatf(
                 "final v%0d is %h, Spike %h",
                 number,
                 model_vreg(
                     model, number
                 ),
                 trace.final_vreg[number]
                 ));
      end
    end
    foreach (trace.stored[address]) begin
      byte unsigned value;
      void'(memory.read_byte(address, value));
      if (value != trace.stored[address]) begin
        mismatch($sformatf("memory %h is %02h, Spike %02h", address, value, trace.stored[address]));
      end
    end

    $display("tb_sw_ref: %0d steps, %0d stored bytes, %0d mismatches", trace.steps.size(),
             trace.stored.num(), mismatches);
    if (mismatches == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
