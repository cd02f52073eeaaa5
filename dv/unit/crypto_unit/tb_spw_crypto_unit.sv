// Crypto unit testbench

module tb_spw_crypto_unit;
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_ref_crypto_pkg::*;

  localparam int unsigned NumRegs = 32;
  localparam int unsigned RegBytes = VLEN / 8;
  localparam int unsigned LaneWords = NUM_WORDS;
  localparam int unsigned Timeout = 2000;
  localparam int unsigned NumOps = 21;
  localparam int unsigned CreditW = $clog2(LANE_QUEUE_DEPTH + 1);
  localparam real RateTarget = 0.9;
  localparam longint unsigned MaxEgLatency = 8;

  localparam xlane_op_e Ops[NumOps] = '{
      XLN_AESEF_VV,
      XLN_AESEF_VS,
      XLN_AESEM_VV,
      XLN_AESEM_VS,
      XLN_AESDF_VV,
      XLN_AESDF_VS,
      XLN_AESDM_VV,
      XLN_AESDM_VS,
      XLN_AESZ_VS,
      XLN_AESKF1,
      XLN_AESKF2,
      XLN_SHA2MS,
      XLN_SHA2CH,
      XLN_SHA2CL,
      XLN_GHSH,
      XLN_GMUL,
      XLN_SM4K,
      XLN_SM4R_VV,
      XLN_SM4R_VS,
      XLN_SM3ME,
      XLN_SM3C
  };

  // One instruction of a case
  typedef struct {
    xlane_op_e op;
    int unsigned sew;
    int lmul_log2;
    int unsigned vl;
    int unsigned vstart;
    int unsigned vd;
    int unsigned vs2;
    int unsigned vs1;
    int unsigned uimm;
  } case_t;

  logic clk;
  logic rst_n;

  logic start;
  vinsn_t insn;
  logic rd_valid;
  word_idx_t rd_word;
  logic rd_ready;
  logic data_valid;
  lane_word_t [NUM_LANES-1:0] data_head;
  logic data_pop;
  logic wr_valid;
  raw_wr_t [NUM_LANES-1:0] wr;
  logic wr_ready;
  logic done;

  spw_crypto_unit dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .insn_i      (insn),
      .rd_valid_o  (rd_valid),
      .rd_word_o   (rd_word),
      .rd_ready_i  (rd_ready),
      .data_valid_i(data_valid),
      .data_i      (data_head),
      .data_pop_o  (data_pop),
      .wr_valid_o  (wr_valid),
      .wr_o        (wr),
      .wr_ready_i  (wr_ready),
      .done_o      (done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Read data queues and credits, as the permute unit keeps them
  logic [NUM_LANES-1:0] lane_rd_data_valid;
  lane_word_t [NUM_LANES-1:0] lane_rd_data;
  logic [NUM_LANES-1:0] data_empty;
  logic [NUM_LANES-1:0] data_full;
  logic [CreditW-1:0] rd_inflight;
  logic [NUM_LANES-1:0][CreditW-1:0] wr_pending;
  logic [NUM_LANES-1:0] write_done;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_queue
    spw_fifo #(
        .data_t(lane_word_t),
        .Depth (LANE_QUEUE_DEPTH)
    ) u_data_fifo (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .clear_i(1'b0),
        .push_i (lane_rd_data_valid[lane]),
        .data_i (lane_rd_data[lane]),
        .full_o (data_full[lane]),
        .pop_i  (data_pop),
        .data_o (data_head[lane]),
        .empty_o(data_empty[lane]),
        .count_o()
    );
  end

  assign data_valid = ~|data_empty;
  assign rd_ready   = (rd_inflight < CreditW'(LANE_QUEUE_DEPTH));

  always_comb begin
    wr_ready = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (wr_pending[lane] == CreditW'(LANE_QUEUE_DEPTH)) begin
        wr_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_inflight <= '0;
      wr_pending  <= '0;
    end else begin
      rd_inflight <= rd_inflight + CreditW'(rd_valid) - CreditW'(data_pop);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wr_pending[lane] <= wr_pending[lane] + CreditW'(wr_valid) - CreditW'(write_done[lane]);
      end
    end
  end

  // Lanes behind the raw ports
  logic [63:0] lane_mem[NUM_LANES][LaneWords];
  longint unsigned cycle;
  int read_min;
  int read_max;
  int write_jitter;
  int read_due[NUM_LANES][$];
  logic [63:0] read_data[NUM_LANES][$];
  int write_due[NUM_LANES][$];
  int latest_read[NUM_LANES];
  int latest_write[NUM_LANES];
  int read_latency;
  longint unsigned issue_cycles[$];
  longint unsigned eg_latency;
  longint unsigned eg_latency_max;
  logic credit_stall;
  int unsigned writes_seen;
  int unsigned done_seen;
  int unsigned monitor_errors;
  longint unsigned write_cycles[$];
  longint unsigned done_cycle;
  int last_write_word;
  iid_t case_iid;
  logic case_active;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_rd_data_valid[lane] <= 1'b0;
      write_done[lane] <= 1'b0;
      if (!rst_n) begin
        read_due[lane].delete();
        read_data[lane].delete();
        write_due[lane].delete();
        latest_read[lane]  = 0;
        latest_write[lane] = 0;
      end else begin
        if (rd_valid) begin
          read_latency = int'(cycle) + $urandom_range(read_max, read_min);
          latest_read[lane] = (latest_read[lane] >= read_latency) ? latest_read[lane] + 1
              : read_latency;
          read_due[lane].push_back(latest_read[lane]);
          read_data[lane].push_back(lane_mem[lane][rd_word]);
        end
        if (read_due[lane].size() != 0 && read_due[lane][0] <= int'(cycle)) begin
          void'(read_due[lane].pop_front());
          lane_rd_data_valid[lane] <= 1'b1;
          lane_rd_data[lane] <= read_data[lane].pop_front();
        end
        if (wr_valid) begin
          for (int b = 0; b < LANE_WORD_BYTES; b++) begin
            if (wr[lane].be[b]) begin
              lane_mem[lane][wr[lane].word][b*8+:8] = wr[lane].data[b*8+:8];
            end
          end
          latest_write[lane] = (latest_write[lane] > int'(cycle) ? latest_write[lane] : int'(cycle))
              + 1 + $urandom_range(write_jitter, 0);
          write_due[lane].push_back(latest_write[lane]);
        end
        if (write_due[lane].size() != 0 && write_due[lane][0] <= int'(cycle)) begin
          void'(write_due[lane].pop_front());
          write_done[lane] <= 1'b1;
        end
      end
    end

    // Time each EG from its last operand word to its write
    if (!rst_n) begin
      issue_cycles.delete();
    end else begin
      if (case_active && !wr_ready) begin
        credit_stall = 1'b1;
      end
      if (wr_valid && issue_cycles.size() != 0) begin
        eg_latency = cycle - issue_cycles.pop_front();
        if (!credit_stall && eg_latency > eg_latency_max) begin
          eg_latency_max = eg_latency;
        end
        if (!credit_stall && eg_latency > MaxEgLatency) begin
          $display("  monitor: EG written %0d cycles after its last operand", eg_latency);
          monitor_errors = monitor_errors + 1;
        end
      end
      if (dut.pop_issue) begin
        issue_cycles.push_back(cycle);
      end
    end

    // Check the ports of the unit
    if (rst_n) begin
      if ((rd_valid || wr_valid || done) && !case_active) begin
        $display("  monitor: activity outside an instruction at cycle %0d", cycle);
        monitor_errors = monitor_errors + 1;
      end
      if (|(lane_rd_data_valid & data_full)) begin
        $display("  monitor: read data queue overflow at cycle %0d", cycle);
        monitor_errors = monitor_errors + 1;
      end
      if (wr_valid) begin
        writes_seen = writes_seen + 1;
        write_cycles.push_back(cycle);
        if (int'(wr[0].word) <= last_write_word) begin
          $display("  monitor: word %0d written after word %0d", wr[0].word, last_write_word);
          monitor_errors = monitor_errors + 1;
        end
        last_write_word = int'(wr[0].word);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (wr[lane].iid != case_iid || wr[lane].word != wr[0].word) begin
            $display("  monitor: lane %0d write carries iid %0d word %0d", lane, wr[lane].iid,
                     wr[lane].word);
            monitor_errors = monitor_errors + 1;
          end
        end
      end
      if (done) begin
        done_seen  = done_seen + 1;
        done_cycle = cycle;
      end
    end
  end

  // Lane layout of the register file at one element width
  function automatic void load_lanes(const ref crypto_vrf_t vreg, input int unsigned sew);
    int unsigned bytes;
    int unsigned lane_byte;
    bytes = sew / 8;
    for (int r = 0; r < NumRegs; r++) begin
      for (int unsigned i = 0; i < RegBytes / bytes; i++) begin
        for (int unsigned k = 0; k < bytes; k++) begin
          lane_byte = (i / NUM_LANES) * bytes + k;
          lane_mem[i%NUM_LANES][2*r+lane_byte/8][(lane_byte%8)*8+:8] = vreg[r][i*bytes+k];
        end
      end
    end
  endfunction

  function automatic void unload_lanes(ref crypto_vrf_t vreg, input int unsigned sew);
    int unsigned bytes;
    int unsigned lane_byte;
    bytes = sew / 8;
    for (int r = 0; r < NumRegs; r++) begin
      for (int unsigned i = 0; i < RegBytes / bytes; i++) begin
        for (int unsigned k = 0; k < bytes; k++) begin
          lane_byte = (i / NUM_LANES) * bytes + k;
          vreg[r][i*bytes+k] = lane_mem[i%NUM_LANES][2*r+lane_byte/8][(lane_byte%8)*8+:8];
        end
      end
    end
  endfunction

  // Encode one element-group instruction
  function automatic logic [31:0] encode(input case_t c);
    logic [5:0] funct6;
    logic [4:0] field;
    field = 5'(c.vs1);
    unique case (c.op)
      XLN_SM3ME:  funct6 = 6'b100000;
      XLN_SM4K:   funct6 = 6'b100001;
      XLN_AESKF1: funct6 = 6'b100010;
      XLN_AESKF2: funct6 = 6'b101010;
      XLN_SM3C:   funct6 = 6'b101011;
      XLN_GHSH:   funct6 = 6'b101100;
      XLN_SHA2MS: funct6 = 6'b101101;
      XLN_SHA2CH: funct6 = 6'b101110;
      XLN_SHA2CL: funct6 = 6'b101111;
      default: begin
        funct6 = is_scalar(c.op) ? 6'b101001 : 6'b101000;
        unique case (c.op)
          XLN_AESDM_VV, XLN_AESDM_VS: field = 5'b00000;
          XLN_AESDF_VV, XLN_AESDF_VS: field = 5'b00001;
          XLN_AESEM_VV, XLN_AESEM_VS: field = 5'b00010;
          XLN_AESEF_VV, XLN_AESEF_VS: field = 5'b00011;
          XLN_AESZ_VS: field = 5'b00111;
          XLN_SM4R_VV, XLN_SM4R_VS: field = 5'b10000;
          default: field = 5'b10001;
        endcase
      end
    endcase
    if (has_uimm(c.op)) begin
      field = 5'(c.uimm);
    end
    return {funct6, 1'b1, 5'(c.vs2), field, 3'b010, 5'(c.vd), 7'b1110111};
  endfunction

  function automatic bit is_scalar(input xlane_op_e op);
    return op inside {XLN_AESEF_VS, XLN_AESEM_VS, XLN_AESDF_VS, XLN_AESDM_VS, XLN_AESZ_VS,
                      XLN_SM4R_VS};
  endfunction

  function automatic bit has_uimm(input xlane_op_e op);
    return op inside {XLN_AESKF1, XLN_AESKF2, XLN_SM4K, XLN_SM3C};
  endfunction

  function automatic bit reads_vs1(input xlane_op_e op);
    return op inside {XLN_SHA2MS, XLN_SHA2CH, XLN_SHA2CL, XLN_GHSH, XLN_SM3ME};
  endfunction

  function automatic logic [63:0] vtype_of(input case_t c);
    return {58'd0, 3'($clog2(c.sew / 8)), 3'(c.lmul_log2)};
  endfunction

  function automatic int unsigned vlmax_of(input case_t c);
    return (c.lmul_log2 >= 0) ? (VLEN << c.lmul_log2) / c.sew : (VLEN >> -c.lmul_log2) / c.sew;
  endfunction

  function automatic int unsigned written_egs(input case_t c);
    int unsigned per_eg;
    per_eg = EG_W / c.sew;
    if (c.vstart >= c.vl) begin
      return 0;
    end
    return (c.vl - 1) / per_eg - c.vstart / per_eg + 1;
  endfunction

  function automatic vinsn_t vinsn_of(input case_t c, input iid_t iid);
    vinsn_t v;
    ew_e eew;
    logic [1:0] emul;
    eew = (c.sew == 64) ? EW64 : EW32;
    emul = (c.lmul_log2 > 0) ? 2'(c.lmul_log2) : 2'd0;
    v = '0;
    v.iid = iid;
    v.unit = unit_e'(0);
    v.op = uop_code_t'(c.op);
    v.vd = '{valid: 1'b1, base: preg_t'(c.vd), eew: eew, mask_layout: 1'b0, emul_log2: emul};
    v.vs2 = '{
        valid: 1'b1,
        base: preg_t'(c.vs2),
        eew: eew,
        mask_layout: 1'b0,
        emul_log2: is_scalar(c.op) ? 2'd0 : emul
    };
    v.vs1 = '{
        valid: reads_vs1(c.op),
        base: preg_t'(c.vs1),
        eew: eew,
        mask_layout: 1'b0,
        emul_log2: emul
    };
    v.vd_is_src = !(c.op inside {XLN_AESKF1, XLN_SM4K, XLN_SM3ME});
    v.vm = 1'b1;
    v.scalar = xlen_t'(c.uimm);
    v.sew = eew;
    v.vl = vl_t'(c.vl);
    v.vstart = vl_t'(c.vstart);
    v.evl = vl_t'(c.vl);
    v.src_layout = (c.sew == 64) ? LAYOUT_E64 : LAYOUT_E32;
    v.dst_layout = v.src_layout;
    v.vlmax = vl_t'(vlmax_of(c));
    return v;
  endfunction

  // Draw registers, vl and vstart for an operation at one width and LMUL
  function automatic bit draw_case(input xlane_op_e op, input int unsigned sew, input int lmul_log2,
                                   output case_t c);
    int unsigned regs;
    int unsigned egs;
    int unsigned vlmax;
    c.op = op;
    c.sew = sew;
    c.lmul_log2 = lmul_log2;
    c.uimm = $urandom_range(31, 0);
    regs = (lmul_log2 > 0) ? 1 << lmul_log2 : 1;
    egs = crypto_egs(op);
    vlmax = vlmax_of(c);
    unique case ($urandom_range(
        9, 0
    ))
      0: c.vl = 0;
      1, 2, 3: c.vl = vlmax;
      default: c.vl = egs * $urandom_range(vlmax / egs, 0);
    endcase
    unique case ($urandom_range(
        9, 0
    ))
      0: c.vstart = egs * $urandom_range(vlmax / egs, c.vl / egs);
      1, 2, 3, 4: c.vstart = 0;
      default: c.vstart = egs * $urandom_range(c.vl / egs, 0);
    endcase
    for (int attempt = 0; attempt < 100; attempt++) begin
      c.vd = regs * $urandom_range(NumRegs / regs - 1, 0);
      c.vs2 = is_scalar(op) ? $urandom_range(NumRegs - 1, 0) :
          regs * $urandom_range(NumRegs / regs - 1, 0);
      c.vs1 = regs * $urandom_range(NumRegs / regs - 1, 0);
      if (!is_scalar(op) && $urandom_range(3, 0) == 0) begin
        if (reads_vs1(op) && $urandom_range(1, 0) == 0) begin
          c.vs1 = c.vd;
        end else begin
          c.vs2 = c.vd;
        end
      end
      if (crypto_legal(encode(c), vtype_of(c), c.vl, c.vstart)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  int unsigned passed;
  int unsigned failed;
  logic stop_on_fail;
  iid_t next_iid;

  task automatic note(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("  FAIL %s", what);
      if (stop_on_fail) begin
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endtask

  function automatic string describe(input case_t c);
    return $sformatf(
        "%s e%0d lmul_log2 %0d vl %0d vstart %0d vd v%0d vs2 v%0d vs1 v%0d uimm %0d",
        c.op.name(),
        c.sew,
        c.lmul_log2,
        c.vl,
        c.vstart,
        c.vd,
        c.vs2,
        c.vs1,
        c.uimm
    );
  endfunction

  // Fill the register file, one register in ten all zeros or all ones
  function automatic void fill_registers(ref crypto_vrf_t vreg);
    int unsigned pattern;
    for (int r = 0; r < NumRegs; r++) begin
      pattern = $urandom_range(9, 0);
      for (int b = 0; b < RegBytes; b++) begin
        vreg[r][b] = (pattern == 0) ? 8'h00 : (pattern == 1) ? 8'hff : 8'($urandom);
      end
    end
  endfunction

  // Start one instruction in the next cycle
  task automatic issue(input case_t c);
    @(negedge clk);
    next_iid = next_iid + 1'b1;
    case_iid = next_iid;
    writes_seen = 0;
    done_seen = 0;
    write_cycles.delete();
    last_write_word = -1;
    credit_stall = 1'b0;
    case_active = 1'b1;
    insn = vinsn_of(c, next_iid);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    insn  = '0;
  endtask

  // Wait for completion and return the cycles from the start
  task automatic finish(output bit timed_out, output longint unsigned start_cycle);
    int unsigned waited;
    start_cycle = cycle - 1;
    waited = 0;
    while (done_seen == 0 && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    timed_out = (done_seen == 0);
    @(negedge clk);
    case_active = 1'b0;
  endtask

  // Run one instruction and compare every register with the reference model
  task automatic run_case(input case_t c, output longint unsigned offsets[$]);
    crypto_vrf_t vreg;
    crypto_vrf_t expected;
    crypto_vrf_t seen;
    bit timed_out;
    longint unsigned start_cycle;
    int unsigned errors;
    int unsigned monitor_before;
    monitor_before = monitor_errors;
    fill_registers(vreg);
    expected = vreg;
    crypto_exec(encode(c), vtype_of(c), c.vl, c.vstart, expected);
    load_lanes(vreg, c.sew);
    issue(c);
    finish(timed_out, start_cycle);
    offsets.delete();
    foreach (write_cycles[i]) offsets.push_back(write_cycles[i] - start_cycle);
    offsets.push_back(done_cycle - start_cycle);
    if (timed_out) begin
      note(0, {"timeout: ", describe(c)});
      reset_unit(3);
      return;
    end
    unload_lanes(seen, c.sew);
    errors = 0;
    for (int r = 0; r < NumRegs; r++) begin
      for (int b = 0; b < RegBytes; b++) begin
        if (seen[r][b] != expected[r][b]) begin
          if (errors < 4) begin
            $display("  v%0d byte %0d: %h, expected %h", r, b, seen[r][b], expected[r][b]);
          end
          errors++;
        end
      end
    end
    if (writes_seen != written_egs(c) || done_seen != 1) begin
      $display("  %0d writes and %0d completions, expected %0d and 1", writes_seen, done_seen,
               written_egs(c));
      errors++;
    end
    note(errors == 0 && monitor_errors == monitor_before, describe(c));
  endtask

  task automatic reset_unit(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    start = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    case_active = 1'b0;
  endtask

  // Legal LMULs of a width, from 1/2 to 8
  function automatic int lmul_low(input int unsigned sew);
    return (sew == 64) ? 0 : -1;
  endfunction

  task automatic random_case(input int unsigned jitter_max);
    case_t c;
    xlane_op_e op;
    int unsigned sew;
    int lmul_log2;
    longint unsigned offsets[$];
    op = Ops[$urandom_range(NumOps-1, 0)];
    sew = (is_sha2(op) && $urandom_range(1, 0) == 1) ? 64 : 32;
    lmul_log2 = $urandom_range(3, 0) - ((sew == 64) ? 0 : $urandom_range(1, 0));
    read_min = 2;
    read_max = 2 + $urandom_range(3, 0);
    write_jitter = $urandom_range(jitter_max, 0);
    if (draw_case(op, sew, lmul_log2, c)) begin
      run_case(c, offsets);
    end else begin
      note(0, $sformatf("no legal registers for %s e%0d lmul_log2 %0d", op.name(), sew, lmul_log2));
    end
  endtask

  // Time vaesem.vs at LMUL 8, twice with other data
  task automatic rate_check();
    case_t c;
    longint unsigned first[$];
    longint unsigned second[$];
    real rate;
    int unsigned span;
    c = '{
        op: XLN_AESEM_VS,
        sew: 32,
        lmul_log2: 3,
        vl: 128,
        vstart: 0,
        vd: 16,
        vs2: 1,
        vs1: 0,
        uimm: 0
    };
    read_min = 2;
    read_max = 2;
    write_jitter = 0;
    run_case(c, first);
    span = int'(first[first.size()-2] - first[0]) + 1;
    rate = real'(first.size() - 1) / real'(span);
    $display(
        "rate: vaesem.vs LMUL 8 wrote %0d EGs in %0d cycles from first to last write (%0.1f%%)",
        first.size() - 1, span, 100.0 * rate);
    note(rate >= RateTarget, $sformatf("vaesem.vs rate %0.3f below %0.2f", rate, RateTarget));
    run_case(c, second);
    note(first == second, "vaesem.vs timing changed with the data");
  endtask

  // Every operation twice at fixed lane timing, which must not change with the data
  task automatic timing_check();
    case_t c;
    longint unsigned first[$];
    longint unsigned second[$];
    read_min = 3;
    read_max = 3;
    write_jitter = 0;
    foreach (Ops[i]) begin
      if (!draw_case(Ops[i], is_sha2(Ops[i]) ? 64 : 32, 3, c)) begin
        note(0, {"no legal registers for ", Ops[i].name()});
        continue;
      end
      c.vl = vlmax_of(c);
      c.vstart = 0;
      run_case(c, first);
      $display("timing: %s e%0d LMUL 8 wrote %0d EGs in %0d cycles from first to last write",
               c.op.name(), c.sew, first.size() - 1, first[first.size()-2] - first[0] + 1);
      run_case(c, second);
      note(first == second, {"timing changed with the data: ", describe(c)});
    end
  endtask

  // Reset in mid-instruction, then start the next one in the first cycle allowed
  task automatic reset_check();
    case_t c;
    longint unsigned offsets[$];
    if (!draw_case(XLN_SHA2CH, 32, 3, c)) begin
      note(0, "no legal registers for the reset case");
      return;
    end
    c.vl = 128;
    c.vstart = 0;
    issue(c);
    repeat ($urandom_range(30, 1)) @(negedge clk);
    reset_unit($urandom_range(3, 1));
    note(!rd_valid && !wr_valid && !done && !data_pop,
         "unit active in the first cycle after reset");
    random_case(4);
  endtask

  int unsigned count;

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    insn = '0;
    case_active = 1'b0;
    cycle = 0;
    next_iid = '0;
    monitor_errors = 0;
    eg_latency_max = 0;
    credit_stall = 1'b0;
    passed = 0;
    failed = 0;
    read_min = 2;
    read_max = 2;
    write_jitter = 0;
    stop_on_fail = $test$plusargs("stop_on_fail");
    if (!$value$plusargs("count=%d", count)) begin
      count = 600;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("crypto_unit: rate of vaesem.vs at LMUL 8");
    rate_check();

    $display("crypto_unit: timing of every operation against its data");
    timing_check();

    $display("crypto_unit: every operation at every legal SEW and LMUL");
    foreach (Ops[i]) begin
      for (int sew = 32; sew <= 64; sew += 32) begin
        if (sew == 64 && !is_sha2(Ops[i])) begin
          continue;
        end
        for (int lmul_log2 = lmul_low(sew); lmul_log2 <= 3; lmul_log2++) begin
          for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
            case_t c;
            longint unsigned offsets[$];
            read_min = 2;
            read_max = 5;
            write_jitter = 2 * repeat_index;
            if (draw_case(Ops[i], sew, lmul_log2, c)) begin
              run_case(c, offsets);
            end else begin
              note(0, $sformatf(
                   "no legal registers for %s e%0d lmul_log2 %0d", Ops[i].name(), sew, lmul_log2));
            end
          end
        end
      end
    end
    $display("crypto_unit: %0d passed, %0d failed so far", passed, failed);

    $display("crypto_unit: %0d random instructions with write backpressure", count);
    for (int i = 0; i < count; i++) begin
      random_case((i % 3 == 0) ? 24 : 4);
      if (i % 100 == 99) begin
        $display("crypto_unit: %0d random instructions done, %0d failed", i + 1, failed);
      end
    end

    $display("crypto_unit: reset in mid-instruction, 20 times");
    for (int i = 0; i < 20; i++) begin
      reset_check();
    end

    $display(
        "crypto_unit: without credit stalls, an EG was written at most %0d cycles after its last operand word",
        eg_latency_max);
    note(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
