// Element-wise access cases

  // ---------------------------------------------------------------------------
  // Known failures
  // ---------------------------------------------------------------------------

  // Cases that fail against the current design, each with its reason in known_reason, and
  // known_stops set for those that stop the simulation. None fail at present.
  function automatic void list_known();
  endfunction

  function automatic string direction(input bit is_store);
    if (is_store) return "store";
    return "load";
  endfunction

  // ---------------------------------------------------------------------------
  // Register plan
  // ---------------------------------------------------------------------------

  // Data groups of the element cases, by data width
  function automatic int unsigned data_group(input int unsigned width);
    /* verilator no_inline_task */
    case (width)
      0: return 8;
      1: return 16;
      2: return 24;
      default: return 4;
    endcase
  endfunction

  localparam int unsigned IndexGroup = 28;

  function automatic void set_tags(input int unsigned first, input int unsigned count,
                                   input layout_e layout);
    for (int unsigned r = first; r < first + count; r++) reg_tag[r] = layout;
  endfunction

  // v0 mask, v4 E64, v8 E8, v16 E16, v24 E32, indices from v28
  function automatic void plan_standard();
    for (int r = 0; r < NUM_VREGS; r++) reg_tag[r] = tag_of(r);
    set_tags(24, 4, LAYOUT_E32);
    set_tags(IndexGroup, 4, LAYOUT_E8);
  endfunction

  // Eight registers per width for segments, unmasked: v0 E64, v8 E8, v16 E16, v24 E32
  function automatic void plan_segments();
    plan_standard();
    set_tags(0, 8, LAYOUT_E64);
    set_tags(24, 8, LAYOUT_E32);
  endfunction

  function automatic int unsigned seg_group(input int unsigned width);
    /* verilator no_inline_task */
    return (width == 3) ? 0 : data_group(width);
  endfunction

  function automatic void restore_tags();
    for (int r = 0; r < NUM_VREGS; r++) reg_tag[r] = tag_of(r);
  endfunction

  // The reference reads indices and masks when an instruction reports, so a case must not change
  // a register that a queued instruction still reads
  function automatic void guard_register(input int unsigned reg_num);
    foreach (pending[n]) begin
      if (reads_word(pending[n], reg_num * 2) || reads_word(pending[n], reg_num * 2 + 1)) begin
        $display("  error in the test: v%0d changes under a queued instruction", reg_num);
        test_errors++;
        return;
      end
    end
  endfunction

  function automatic longint unsigned index_of_reg(input int unsigned vs2, input int unsigned width,
                                                   input int unsigned i);
    spec_t probe;
    probe = '{default: '0};
    probe.m.vs2 = vreg_t'(vs2);
    probe.m.eew = ew_e'(width);
    return index_of(probe, i);
  endfunction

  // Write one index element into the lanes and the reference
  function automatic void set_index(input int unsigned vs2, input int unsigned width,
                                    input int unsigned i, input longint unsigned value);
    int unsigned size;
    size = 1 << width;
    if (width < 3) value = value & ((64'd1 << (8 * size)) - 1);
    if (index_of_reg(vs2, width, i) == value) return;
    guard_register(vs2 + i * size / VLENB);
    for (int unsigned b = 0; b < size; b++) begin
      int unsigned reg_byte;
      reg_byte = i * size + b;
      ref_reg[vs2+reg_byte/VLENB][reg_byte%VLENB] = value[b*8+:8];
      set_byte(vs2 + reg_byte / VLENB, reg_byte % VLENB, value[b*8+:8]);
    end
  endfunction

  // Index elements 0 to count - 1 as a shuffled set of slots
  function automatic void shuffled_index(input int unsigned vs2, input int unsigned width,
                                         input int unsigned count, input longint unsigned slot);
    int unsigned order[$];
    for (int unsigned i = 0; i < count; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) set_index(vs2, width, i, 64'(order[i]) * slot);
  endfunction

  function automatic void set_mask(input int unsigned i, input bit value);
    if (ref_reg[0][i/8][i%8] == value) return;
    guard_register(0);
    ref_reg[0][i/8][i%8] = value;
    set_byte(0, i / 8, ref_reg[0][i/8]);
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction builder
  // ---------------------------------------------------------------------------

  function automatic int unsigned group_regs(input int unsigned bytes);
    /* verilator no_inline_task */
    int unsigned regs;
    regs = 1;
    while (regs * VLENB < bytes) regs = regs * 2;
    return regs;
  endfunction

  // Indexed accesses carry the index width in eew and the data width in sew
  function automatic spec_t make_elem(input bit is_store, input mem_mode_e mode,
                                      input int unsigned width, input int unsigned vd,
                                      input longint unsigned base, input int unsigned vl,
                                      input longint stride = 0, input int unsigned nf = 0,
                                      input int unsigned index_width = 0,
                                      input int unsigned vs2 = IndexGroup,
                                      input int unsigned vstart = 0, input bit vm = 1'b1);
    spec_t s;
    int unsigned regs;
    s = '{default: '0};
    regs = group_regs(vl * (1 << width));
    s.m.is_store = is_store;
    s.m.mode = mode;
    if (mode == MEM_INDEXED || mode == MEM_INDEXED_ORD) begin
      s.m.eew = ew_e'(index_width);
      s.m.sew = ew_e'(width);
      s.m.vs2 = vreg_t'(vs2);
      s.m.index_layout = reg_tag[vs2];
    end else begin
      s.m.eew = ew_e'(width);
      s.m.sew = ew_e'(width);
      s.m.index_layout = LAYOUT_E8;
    end
    s.m.nf = 3'(nf);
    s.m.emul_log2 = 2'($clog2(regs));
    s.m.vm = vm;
    s.m.vd = vreg_t'(vd);
    s.m.data_layout = reg_tag[vd];
    s.m.mask_layout = reg_tag[0];
    s.m.base = base;
    s.m.stride = stride;
    s.m.evl = vl_t'(vl);
    s.m.vstart = vl_t'(vstart);
    s.lmul = regs;
    s.fof = (mode == MEM_FOF);
    if (!is_store) begin
      for (int unsigned r = vd; r < vd + regs * (nf + 1); r++) begin
        if (reg_tag[r] != layout_e'(width)) begin
          $display("  error in the test: load destination v%0d has another layout", r);
          test_errors++;
        end
      end
    end
    if (!vm && reg_tag[0] != LAYOUT_MASK) begin
      $display("  error in the test: v0 is not in the mask layout");
      test_errors++;
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Access monitor
  // ---------------------------------------------------------------------------

  // Blocks and bytes that some active element of the case may touch
  bit check_access = 1'b0;
  bit single_beat_writes = 1'b0;
  bit allowed_block[longint unsigned];
  bit allowed_byte[longint unsigned];
  int unsigned access_errors;

  function automatic void allow(input spec_t s);
    longint unsigned paddr;
    for (int unsigned i = s.m.vstart; i < s.m.evl; i++) begin
      // Page-mode accesses read every block of their range, whatever the mask
      if (is_elem(s) && !ref_active(s, i)) continue;
      for (int unsigned f = 0; f < fields(s); f++) begin
        for (int unsigned b = 0; b < ebytes(s); b++) begin
          void'(u_tlb.translate(elem_vaddr(s, i, f) + 64'(b), s.m.is_store, paddr));
          allowed_byte[paddr] = 1'b1;
          allowed_block[paddr>>5] = 1'b1;
        end
      end
    end
  endfunction

  // Ordered accesses, told apart by the blocks they own
  localparam int unsigned OrderLabels = 16;
  int ord_label_of[longint unsigned];
  longint unsigned ord_seq[OrderLabels][$];
  int unsigned ord_next[OrderLabels];
  int unsigned ord_out[OrderLabels];
  int ar_label[READ_SLOTS];
  int aw_label[WRITE_SLOTS];

  function automatic void expect_order(input spec_t s);
    longint unsigned paddr;
    bit trap;
    logic [5:0] cause;
    int unsigned k;
    longint unsigned tval;
    expect_outcome(s, trap, cause, k, tval);
    for (int unsigned i = s.m.vstart; i < k; i++) begin
      if (!ref_active(s, i)) continue;
      for (int unsigned f = 0; f < fields(s); f++) begin
        void'(u_tlb.translate(elem_vaddr(s, i, f), s.m.is_store, paddr));
        if (ord_label_of.exists(paddr >> 5) && ord_label_of[paddr>>5] != int'(s.label)) begin
          $display("  error in the test: block %h belongs to two ordered accesses", paddr);
          test_errors++;
        end
        ord_label_of[paddr>>5] = s.label;
        ord_seq[s.label].push_back(paddr >> 5);
      end
    end
  endfunction

  function automatic void drop_order_tracking();
    ord_label_of.delete();
    for (int l = 0; l < OrderLabels; l++) ord_seq[l].delete();
  endfunction

  function automatic void clear_monitor();
    allowed_block.delete();
    allowed_byte.delete();
    ord_label_of.delete();
    for (int l = 0; l < OrderLabels; l++) begin
      ord_seq[l].delete();
      ord_next[l] = 0;
      ord_out[l]  = 0;
    end
    access_errors = 0;
  endfunction

  // Queue an instruction and record what it may touch
  function automatic void push(input spec_t s);
    allow(s);
    // Unit-stride stores, segments included, may use bursts
    if (s.m.is_store && s.m.mode != MEM_STRIDED && !is_indexed(s)) single_beat_writes = 1'b0;
    if (s.m.mode == MEM_INDEXED_ORD) expect_order(s);
    pending.push_back(s);
  endfunction

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
  } aw_entry_t;

  aw_entry_t aw_queue[$];
  logic [31:0] w_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      for (int i = 0; i < READ_SLOTS; i++) ar_label[i] = -1;
      for (int i = 0; i < WRITE_SLOTS; i++) aw_label[i] = -1;
    end else begin
      // Responses first, since a new request may reuse the ID in the same cycle
      if (axi_resp.r_valid && axi_req.r_ready && ar_label[axi_resp.r.id] >= 0) begin
        ord_out[ar_label[axi_resp.r.id]]--;
        ar_label[axi_resp.r.id] = -1;
      end
      if (axi_resp.b_valid && axi_req.b_ready && aw_label[axi_resp.b.id] >= 0) begin
        ord_out[aw_label[axi_resp.b.id]]--;
        aw_label[axi_resp.b.id] = -1;
      end

      // Read requests
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        longint unsigned block;
        block = longint'(axi_req.ar.addr) >> 5;
        if (check_access && !allowed_block.exists(block)) begin
          fail($sformatf("cycle %0d: read of block %h, which no active element holds", cycle,
                         block << 5));
          access_errors++;
        end
        if (ord_label_of.exists(block)) begin
          int label;
          label = ord_label_of[block];
          if (ord_out[label] != 0) begin
            fail($sformatf(
                 "cycle %0d: ordered access %0d sends a read of %h with a request outstanding",
                 cycle, label, block << 5));
          end
          if (ord_next[label] >= ord_seq[label].size()
              || ord_seq[label][ord_next[label]] != block) begin
            fail($sformatf("cycle %0d: ordered access %0d reads %h as its request %0d, expected %h",
                           cycle, label, block << 5, ord_next[label],
                           ord_next[label] < ord_seq[label].size() ?
                           ord_seq[label][ord_next[label]] << 5 : 0));
          end
          ord_next[label]++;
          ord_out[label]++;
          ar_label[axi_req.ar.id] = label;
        end
      end

      // Write requests
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        longint unsigned block;
        aw_entry_t entry;
        block = longint'(axi_req.aw.addr) >> 5;
        entry.addr = longint'(axi_req.aw.addr);
        entry.len = axi_req.aw.len;
        entry.beat = 0;
        aw_queue.push_back(entry);
        if (single_beat_writes && (axi_req.aw.len != 0 || axi_req.aw.size != 5)) begin
          fail($sformatf("cycle %0d: element write at %h has AWLEN %0d AWSIZE %0d", cycle,
                         entry.addr, axi_req.aw.len, axi_req.aw.size));
        end
        if (ord_label_of.exists(block)) begin
          int label;
          label = ord_label_of[block];
          if (ord_out[label] != 0) begin
            fail($sformatf(
                 "cycle %0d: ordered access %0d sends a write of %h with a request outstanding",
                 cycle, label, block << 5));
          end
          if (ord_next[label] >= ord_seq[label].size()
              || ord_seq[label][ord_next[label]] != block) begin
            fail($sformatf("cycle %0d: ordered access %0d writes %h as its request %0d, expected %h",
                           cycle, label, block << 5, ord_next[label],
                           ord_next[label] < ord_seq[label].size() ?
                           ord_seq[label][ord_next[label]] << 5 : 0));
          end
          ord_next[label]++;
          ord_out[label]++;
          aw_label[axi_req.aw.id] = label;
        end
      end

      // Write beats follow the address order, and a beat may come before its address
      if (axi_req.w_valid && axi_resp.w_ready) w_queue.push_back(axi_req.w.strb);
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        longint unsigned block_addr;
        logic [31:0] strb;
        strb = w_queue.pop_front();
        block_addr = (aw_queue[0].addr & ~longint'(31)) + 64'(aw_queue[0].beat * 32);
        if (check_access) begin
          for (int b = 0; b < 32; b++) begin
            if (strb[b] && !allowed_byte.exists(block_addr + 64'(b))) begin
              fail($sformatf("cycle %0d: write of byte %h, which no active element holds", cycle,
                             block_addr + 64'(b)));
              access_errors++;
              break;
            end
          end
        end
        if (aw_queue[0].beat == aw_queue[0].len) void'(aw_queue.pop_front());
        else aw_queue[0].beat++;
      end
    end
  end

  // Check the fault-only-first trim flag on the LSU's own reports
  bit check_trim = 1'b0;

  always @(posedge clk) begin
    if (rst_n && check_trim && lsu_report_valid) begin
      int index;
      index = iid_owner[lsu_report.iid];
      if (index >= 0 && insns[index].spec.fof && !lsu_report.trim) begin
        fail($sformatf("cycle %0d: fault-only-first report of iid %0d without trim", cycle,
                       lsu_report.iid));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Case frame
  // ---------------------------------------------------------------------------

  longint unsigned overlaps_before;
  int unsigned case_seed;
  longint unsigned reads_before;
  longint unsigned writes_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_before  = u_mem.read_count;
      writes_before = u_mem.write_count;
    end
  end

  task automatic elem_begin(input string name, input int unsigned seed, input bit segments = 1'b0);
    start_test(name);
    reset_all();
    case_seed = seed;
    void'($urandom(seed));
    u_mem.set_seed(64'(seed));
    u_mem.set_latency(1, 12);
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    u_mem.set_reorder(1'b1);
    u_tlb.set_seed(64'(seed) + 1);
    u_tlb.set_latency(2);
    u_tlb.set_backpressure(0);
    rd_stall_pct = 0;
    grant_stall_pct = 0;
    discard_delay = 1;
    lane_latency_max = 3;
    if (segments) plan_segments();
    else plan_standard();
    init_registers();
    clear_monitor();
    same_block_check = 1'b0;
    check_access = 1'b1;
    single_beat_writes = 1'b1;
    check_trim = 1'b1;
    overlaps_before = u_mem.overlap_count;
    $display("  seed %0d", seed);
  endtask

  task automatic elem_end();
    run_and_check();
    if (!u_mem.idle()) begin
      $display("  memory model: %0d bursts wait for data, %0d beats for an address, %0d responses queued",
               u_mem.writes.size(), u_mem.wdata.size(), u_mem.bresps.size());
      $display("  BVALID %0d BREADY %0d RREADY %0d", axi_resp.b_valid, axi_req.b_ready,
               axi_req.r_ready);
      foreach (u_mem.bresps[n]) begin
        $display("    response %0d: id %0d due %0d, model cycle %0d", n, u_mem.bresps[n].id,
                 u_mem.bresps[n].due, u_mem.cycle);
      end
    end
    if (aw_queue.size() != 0 || w_queue.size() != 0) begin
      fail($sformatf("%0d write addresses wait for data and %0d write beats for an address",
                     aw_queue.size(), w_queue.size()));
    end
    if (u_mem.overlap_count != overlaps_before) begin
      fail($sformatf("%0d writes overlapped an outstanding write", u_mem.overlap_count - overlaps_before));
    end
    for (int l = 0; l < OrderLabels; l++) begin
      if (ord_next[l] != ord_seq[l].size()) begin
        fail($sformatf("ordered access %0d sent %0d of its %0d requests", l, ord_next[l],
                       ord_seq[l].size()));
      end
    end
    $display("  %0d instructions, %0d traps, %0d reads, %0d writes", insns.size(), traps_seen,
             u_mem.read_count - reads_before, u_mem.write_count - writes_before);
    same_block_check = 1'b1;
    check_access = 1'b0;
    single_beat_writes = 1'b0;
    check_trim = 1'b0;
    timeout_cycles = Timeout;
    clear_monitor();
    restore_tags();
    rd_stall_pct = 0;
    grant_stall_pct = 0;
    discard_delay = 1;
    lane_latency_max = 3;
    u_tlb.set_backpressure(0);
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    finish_test();
  endtask

  // ---------------------------------------------------------------------------
  // Strided accesses
  // ---------------------------------------------------------------------------

  // Strides in bytes of each kind, where page strides cross a page at every element
  function automatic longint stride_of(input string kind, input int unsigned width,
                                       input int unsigned n);
    longint size;
    size = 1 << width;
    case (kind)
      "pos": return (n == 0) ? size * 3 : size * 9 + 32;
      "zero": return 0;
      "neg": return (n == 0) ? -size * 5 : -(size * 13 + 64);
      default: return (n == 0) ? 4096 + size * 8 : -(4096 + size * 24);
    endcase
  endfunction

  task automatic case_strided(input bit is_store, input string kind, input int unsigned seed);
    elem_begin({"strided_", direction(is_store), "_", kind}, seed);
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned n = 0; n < 2; n++) begin
        longint stride;
        longint unsigned base;
        int unsigned vl;
        int unsigned vd;
        stride = stride_of(kind, width, n);
        vl = (n == 0) ? 37 : 19;
        if (width == 3) vl = (n == 0) ? 29 : 19;
        base = RegionBase + 64'h4000 * (width * 2 + n) + 64'h2000;
        if (stride < 0) base = base + 64'(-stride * (vl - 1));
        base = base & ~longint'((1 << width) - 1);
        vd = data_group(width);
        // Store some of the widths from registers of another layout
        if (is_store && n == 1) vd = data_group((width + 1) % 4);
        push(make_elem(is_store, MEM_STRIDED, width, vd, base, vl, stride));
      end
    end
    elem_end();
  endtask

  // ---------------------------------------------------------------------------
  // Indexed accesses
  // ---------------------------------------------------------------------------

  // Slot between shuffled index values, so that every index width reaches a few pages
  function automatic longint unsigned index_slot(input int unsigned index_width);
    /* verilator no_inline_task */
    case (index_width)
      0: return 8;
      1: return 264;
      2: return 4104;
      default: return 64'h1_0000_0008;
    endcase
  endfunction

  task automatic case_indexed(input bit is_store, input bit ordered, input int unsigned seed);
    int unsigned label;
    elem_begin({"indexed_", ordered ? "ordered_" : "", direction(is_store)}, seed);
    if (ordered) u_mem.set_latency(5, 40);
    label = 0;
    for (int unsigned index_width = 0; index_width < 4; index_width++) begin
      int unsigned vs2;
      int unsigned vl;
      vs2 = IndexGroup + index_width;
      // One index register per width, so at most 64 bytes of indices
      vl  = 64 >> index_width;
      if (vl > 24) vl = 24;
      shuffled_index(vs2, index_width, vl, index_slot(index_width));
      // Two equal indices, where a load reads twice and an ordered store writes the later one
      if (!is_store || ordered) set_index(vs2, index_width, vl - 1, 0);
      for (int unsigned width = 0; width < 4; width++) begin
        spec_t s;
        longint unsigned base;
        base = RegionBase + 64'h10_0000 * (index_width * 4 + width + 1);
        s = make_elem(is_store, ordered ? MEM_INDEXED_ORD : MEM_INDEXED, width, data_group(width),
                      base, vl, 0, 0, index_width, vs2);
        s.label = label;
        label++;
        push(s);
      end
    end
    elem_end();
  endtask

  // ---------------------------------------------------------------------------
  // Segment accesses
  // ---------------------------------------------------------------------------

  task automatic case_segment_unit(input bit is_store, input int unsigned seed);
    elem_begin({"segment_unit_", direction(is_store)}, seed, 1'b1);
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned nf = 1; nf < 8; nf++) begin
        int unsigned vl;
        longint unsigned base;
        // One register per field, with a tail on odd field counts
        vl = (64 >> width) - ((nf % 2) ? 3 : 0);
        base = RegionBase + 64'h1000 * (width * 8 + nf) + 64'(((nf * 40) % 96) & ~((1 << width) - 1));
        push(make_elem(is_store, MEM_UNIT, width, seg_group(width), base, vl, 0, nf));
      end
      // Two registers per field
      push(make_elem(is_store, MEM_UNIT, width, seg_group(width),
                     RegionBase + 64'h1000 * (width * 8 + 40) + 64'h18, (128 >> width) - 1, 0, 3));
    end
    elem_end();
  endtask

  task automatic case_segment_strided(input bit is_store, input int unsigned seed);
    elem_begin({"segment_strided_", direction(is_store)}, seed, 1'b1);
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned nf = 1; nf < 8; nf++) begin
        int unsigned vl;
        longint stride;
        longint unsigned base;
        longint size;
        size = 1 << width;
        vl = (nf > 4) ? 7 : (64 >> width);
        if (vl > 20) vl = 20;
        case (nf % 4)
          0: stride = size * (nf + 1) + 32;
          1: stride = -(size * (nf + 1) * 2);
          2: stride = 4096 + size * 16;
          default: stride = is_store ? size * (nf + 1) * 3 : 0;
        endcase
        base = RegionBase + 64'h10_0000 * (width * 8 + nf + 1);
        if (stride < 0) base = base + 64'(-stride * vl);
        push(make_elem(is_store, MEM_STRIDED, width, seg_group(width), base, vl, stride, nf));
      end
    end
    elem_end();
  endtask

  task automatic case_segment_indexed(input bit is_store, input int unsigned seed);
    int unsigned label;
    elem_begin({"segment_indexed_", direction(is_store)}, seed, 1'b1);
    // Data v0 E64, v8 E8, v16 E16, v24 E32 in four registers, indices from v28
    set_tags(IndexGroup, 4, LAYOUT_E8);
    init_registers();
    u_mem.set_latency(3, 30);
    label = 0;
    for (int unsigned index_width = 0; index_width < 4; index_width++) begin
      int unsigned vs2;
      int unsigned count;
      vs2 = IndexGroup + index_width;
      // Slots of 64 bytes or more hold a whole segment of up to eight 8-byte fields
      count = (index_width == 0) ? 4 : 64 >> index_width;
      shuffled_index(vs2, index_width, count,
                     (index_width == 0) ? 64 : (index_width == 1) ? 1040 : 4160);
      for (int unsigned width = 0; width < 4; width++) begin
        for (int unsigned ordered = 0; ordered < 2; ordered++) begin
          spec_t s;
          int unsigned nf;
          int unsigned vl;
          nf = (width == 2) ? 1 + (index_width + ordered) % 3 : 1 + (index_width * 2 + ordered * 3) % 7;
          vl = count;
          if (vl > 4 * (64 >> width) / (nf + 1)) vl = 4 * (64 >> width) / (nf + 1);
          if (vl > 12) vl = 12;
          s = make_elem(is_store, ordered ? MEM_INDEXED_ORD : MEM_INDEXED, width, seg_group(width),
                        RegionBase + 64'h100_0000 * (index_width * 8 + width * 2 + ordered + 1), vl,
                        0, nf, index_width, vs2);
          s.label = label;
          if (ordered) label++;
          push(s);
        end
      end
    end
    elem_end();
  endtask

  // ---------------------------------------------------------------------------
  // Masks, misalignment, faults and errors
  // ---------------------------------------------------------------------------

  // Masked-off elements on faulting pages, at misaligned addresses and on error blocks
  task automatic case_masked(input int unsigned seed);
    elem_begin("elem_masked", seed);
    for (int i = 0; i < VLEN; i++) set_mask(i, (i < 100 || i >= 120) && $urandom_range(2) != 0);

    // Strided, one page per element, with the pages of inactive elements faulting
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned is_store = 0; is_store < 2; is_store++) begin
        longint unsigned base;
        spec_t s;
        base = RegionBase + 64'h100_0000 * (width * 2 + is_store + 1);
        s = make_elem(is_store, MEM_STRIDED, width, data_group(width), base, 24, 4096 + 64, 0, 0,
                      IndexGroup, 0, 1'b0);
        for (int unsigned i = 0; i < 24; i++) begin
          if (!ref_active(s, i)) u_tlb.set_fault((base + 64'(i) * 64'(4096 + 64)) >> 12, 1 + i % 2);
        end
        push(s);
      end
    end

    // Indexed, with misaligned offsets for the inactive elements only
    for (int unsigned width = 1; width < 4; width++) begin
      for (int unsigned is_store = 0; is_store < 2; is_store++) begin
        spec_t s;
        int unsigned vs2;
        vs2 = IndexGroup + 1 + is_store;
        s = make_elem(is_store, MEM_INDEXED, width, data_group(width),
                      RegionBase + 64'h200_0000 * (width * 2 + is_store + 1), 24, 0, 0, 1, vs2, 0,
                      1'b0);
        for (int unsigned i = 0; i < 24; i++) begin
          set_index(vs2, 1, i, 64'(i) * 96 + (ref_active(s, i) ? 0 : 1));
        end
        s = make_elem(is_store, MEM_INDEXED, width, data_group(width),
                      RegionBase + 64'h200_0000 * (width * 2 + is_store + 1), 24, 0, 0, 1, vs2, 0,
                      1'b0);
        push(s);
      end
    end

    // Segments, masked, unit-stride and strided
    push(make_elem(1'b0, MEM_UNIT, 0, 8, RegionBase + 64'h0300, 40, 0, 3, 0, IndexGroup, 0, 1'b0));
    push(make_elem(1'b1, MEM_UNIT, 1, 16, RegionBase + 64'h5300, 20, 0, 2, 0, IndexGroup, 0, 1'b0));
    push(make_elem(1'b0, MEM_STRIDED, 1, 16, RegionBase + 64'h9000, 30, 200, 1, 0, IndexGroup, 0,
                   1'b0));
    push(make_elem(1'b1, MEM_STRIDED, 0, 8, RegionBase + 64'hb000, 30, 100, 4, 0, IndexGroup, 0,
                   1'b0));

    // No active element from 100 to 119, on faulting pages or misaligned
    begin
      longint unsigned base;
      base = RegionBase + 64'h300_0000;
      for (int unsigned i = 100; i < 120; i++) u_tlb.set_fault((base + 64'(i) * 4097) >> 12, 1);
      push(make_elem(1'b0, MEM_STRIDED, 0, 8, base, 120, 4097, 0, 0, IndexGroup, 100, 1'b0));
      push(make_elem(1'b1, MEM_STRIDED, 1, 16, base + 64'h10_0001, 120, 9, 0, 0, IndexGroup, 100,
                     1'b0));
    end
    elem_end();
  endtask

  // An element that is misaligned traps at that element, ahead of a later page fault
  task automatic case_misaligned(input int unsigned seed);
    elem_begin("elem_misaligned", seed);

    // Index element 5 misaligned, and a faulting element 1 ahead of a misaligned element 2
    for (int unsigned i = 0; i < 8; i++) set_index(IndexGroup + 3, 3, i, 64'(i) * 320);
    set_index(IndexGroup + 3, 3, 5, 64'(5 * 320 + 1));
    set_index(IndexGroup + 2, 2, 0, 0);
    set_index(IndexGroup + 2, 2, 1, 64'h1000);
    for (int unsigned i = 2; i < 8; i++) set_index(IndexGroup + 2, 2, i, 64'(i) * 64 + 1);

    for (int unsigned width = 1; width < 4; width++) begin
      for (int unsigned is_store = 0; is_store < 2; is_store++) begin
        longint unsigned base;
        longint size;
        size = 1 << width;
        base = RegionBase + 64'h10_0000 * (width * 2 + is_store + 1);
        // Misaligned from element 0
        push(make_elem(is_store, MEM_STRIDED, width, data_group(width), base + 1, 8, size));
        // Element 1 misaligned, element 2 on a faulting page
        u_tlb.set_fault((base + 64'h8000 + 64'(size * 2) + 64'h1000) >> 12, 1);
        push(make_elem(is_store, MEM_STRIDED, width, data_group(width), base + 64'h8000,
                       8, size + 2048 + 1));
        // Element 1 on a faulting page, element 2 misaligned, so the page fault comes first
        u_tlb.set_fault((base + 64'h4_1000) >> 12, 2);
        push(make_elem(is_store, MEM_INDEXED, width, data_group(width), base + 64'h4_0000, 8, 0, 0,
                       2, IndexGroup + 2));
        // Indexed, element 5 misaligned
        push(make_elem(is_store, MEM_INDEXED, width, data_group(width), base + 64'h2_0000, 8, 0, 0,
                       3, IndexGroup + 3));
        // Segment, misaligned base
        push(make_elem(is_store, MEM_UNIT, width, data_group(width), base + 64'h3_0001, 6, 0, 2));
      end
    end
    elem_end();
  endtask

  // Page faults at elements 0, 3 and the last resume from the faulting element, access faults
  // leave the higher elements untouched
  task automatic case_page_fault(input int unsigned seed);
    elem_begin("elem_page_fault", seed);
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned is_store = 0; is_store < 2; is_store++) begin
        longint unsigned base;
        longint stride;
        int unsigned vl;
        vl = 12;
        stride = 4096 + 8 * (1 << width);
        base = RegionBase + 64'h100_0000 * (width * 2 + is_store + 1);
        for (int n = 0; n < 3; n++) begin
          int unsigned k;
          longint unsigned start;
          k = (n == 0) ? 0 : (n == 1) ? 3 : 11;
          start = base + 64'h10_0000 * n;
          u_tlb.set_fault((start + 64'(k) * 64'(stride)) >> 12, 1);
          push(make_elem(is_store, MEM_STRIDED, width, data_group(width), start, vl, stride));
        end
        // Access fault at element 6, not resumed
        u_tlb.set_fault((base + 64'h40_0000 + 64'(6) * 64'(stride)) >> 12, 2);
        push(make_elem(is_store, MEM_STRIDED, width, data_group(width), base + 64'h40_0000, vl,
                       stride));
        // Indexed, page fault at element 4 and access fault at element 9
        for (int unsigned i = 0; i < 12; i++) set_index(IndexGroup + 2, 3, i, 64'(i) * 8200);
        u_tlb.set_fault((base + 64'h80_0000 + 64'(4 * 8200)) >> 12, 1);
        u_tlb.set_fault((base + 64'h80_0000 + 64'(9 * 8200)) >> 12, 2);
        push(make_elem(is_store, MEM_INDEXED, width, data_group(width), base + 64'h80_0000, vl, 0, 0,
                       3, IndexGroup + 2));
      end
    end
    elem_end();
  endtask

  // A fault in field f of segment k leaves every field of segment k unwritten
  task automatic case_segment_fault(input int unsigned seed);
    elem_begin("segment_fault", seed, 1'b1);
    for (int unsigned nf = 1; nf < 8; nf++) begin
      for (int unsigned is_store = 0; is_store < 2; is_store++) begin
        int unsigned width;
        int unsigned k;
        int unsigned f;
        longint size;
        longint unsigned page;
        longint unsigned base;
        width = nf % 4;
        size = 1 << width;
        k = 1 + nf % 3;
        f = 1 + (nf + is_store) % nf;
        if (f > nf) f = nf;
        // Field f of segment k is the first byte of the faulting page
        page = RegionBase + 64'h10_0000 * (nf * 2 + is_store + 1);
        base = page - 64'(k * (nf + 1) + f) * 64'(size);
        u_tlb.set_fault(page >> 12, 2);
        push(make_elem(is_store, MEM_UNIT, width, seg_group(width), base, 6, 0, nf));
        // The same with a stride, page fault, resumed
        page = page + 64'h8_0000;
        u_tlb.set_fault(page >> 12, 1);
        push(make_elem(is_store, MEM_STRIDED, width, seg_group(width),
                       page - 64'(k) * 64'h300 - 64'(f) * 64'(size), 6, 64'h300, nf));
      end
    end
    elem_end();
  endtask

  // An eight-field segment load faults in field 5 of segment 3 and resumes there
  task automatic case_segment_resume(input int unsigned seed);
    longint unsigned page;
    elem_begin("segment_resume_nf8", seed, 1'b1);
    page = RegionBase + 64'h2_0000;
    for (int unsigned width = 0; width < 4; width++) begin
      page = page + 64'h10_0000;
      u_tlb.set_fault(page >> 12, 1);
      push(make_elem(1'b0, MEM_UNIT, width, seg_group(width), page - 64'(3 * 8 + 5) * 64'(1 << width),
                     (64 >> width) - 1, 0, 7));
      push(make_elem(1'b1, MEM_UNIT, width, seg_group(width),
                     page + 64'h1_0000 - 64'(3 * 8 + 5) * 64'(1 << width), (64 >> width) - 1, 0, 7));
      u_tlb.set_fault((page + 64'h1_0000) >> 12, 1);
    end
    elem_end();
  endtask

  // A fault-only-first segment load traps on a fault in segment 0 and trims vl on a later one
  task automatic case_fof(input int unsigned seed);
    elem_begin("elem_fof", seed, 1'b1);
    u_mem.set_latency(5, 40);
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned nf = 0; nf < 8; nf += 3) begin
        longint unsigned page;
        longint size;
        int unsigned vl;
        size = 1 << width;
        page = RegionBase + 64'h10_0000 * (width * 8 + nf + 1);
        vl = (width == 3) ? 8 : 12;
        u_tlb.set_fault(page >> 12, 1);
        // Fault in the last field of segment 4
        push(make_elem(1'b0, MEM_FOF, width, seg_group(width),
                       page - 64'(4 * (nf + 1) + nf) * 64'(size), vl, 0, nf));
        // Fault in segment 0
        push(make_elem(1'b0, MEM_FOF, width, seg_group(width), page - 64'(nf) * 64'(size), vl, 0,
                       nf));
      end
    end
    elem_end();
  endtask

  task automatic case_axi_errors(input int unsigned seed);
    elem_begin("elem_axi_errors", seed);
    u_mem.set_latency(1, 20);
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned is_store = 0; is_store < 2; is_store++) begin
        longint unsigned base;
        base = RegionBase + 64'h10_0000 * (width * 2 + is_store + 1);
        // Every third element on an error block
        for (int unsigned i = 0; i < 16; i += 3) begin
          u_mem.add_error_range(physical(base + 64'(i * 96)), physical(base + 64'(i * 96)),
                                (i % 2) ? 2'b11 : 2'b10);
        end
        push(make_elem(is_store, MEM_STRIDED, width, data_group(width), base, 16, 96));
        for (int unsigned i = 0; i < 16; i++) set_index(IndexGroup + 2, 2, i, 64'(i) * 96);
        push(make_elem(is_store, MEM_INDEXED, width, data_group(width), base, 16, 0, 0, 2,
                       IndexGroup + 2));
        push(make_elem(is_store, MEM_INDEXED_ORD, width, data_group(width), base, 16, 0, 0, 2,
                       IndexGroup + 2));
      end
    end
    // The ordered accesses share their blocks with the unordered ones here
    drop_order_tracking();
    elem_end();
  endtask

  // An older load faults while younger element accesses have reads in flight
  task automatic case_discard(input int unsigned seed);
    elem_begin("elem_discard", seed);
    u_mem.set_latency(40, 80);
    u_tlb.set_latency(1);
    discard_delay = 12;
    for (int round = 0; round < 3; round++) begin
      longint unsigned base;
      base = RegionBase + 64'h100_0000 * (round + 1);
      u_tlb.set_fault((base >> 12) + 1, 1);
      push(make(1'b0, MEM_UNIT, EW8, 8, 2, base + 64'hfc0, 128));
      push(make_elem(1'b0, MEM_STRIDED, 1, 16, base + 64'h2_0000, 32, 72));
      for (int unsigned i = 0; i < 16; i++) set_index(IndexGroup + 2, 2, i, 64'(i) * 4104);
      push(make_elem(1'b0, MEM_INDEXED, 2, 24, base + 64'h4_0000, 16, 0, 0, 2, IndexGroup + 2));
      push(make_elem(1'b1, MEM_STRIDED, 3, 4, base + 64'h6_0000, 16, -40));
      push(make_elem(1'b0, MEM_INDEXED_ORD, 3, 4, base + 64'h8_0000, 8, 0, 0, 2, IndexGroup + 2));
      push(make_elem(1'b0, MEM_UNIT, 0, 8, base + 64'ha_0000, 20, 0, 2));
    end
    // Discarded ordered accesses start again, so their request order is not tracked here
    drop_order_tracking();
    elem_end();
  endtask

  // vstart above zero, inside an element group, and at or past evl
  task automatic case_vstart(input int unsigned seed);
    elem_begin("elem_vstart", seed);
    for (int unsigned width = 0; width < 4; width++) begin
      for (int unsigned is_store = 0; is_store < 2; is_store++) begin
        longint unsigned base;
        int unsigned vl;
        base = RegionBase + 64'h10_0000 * (width * 2 + is_store + 1);
        vl = (width == 3) ? 28 : 40;
        push(make_elem(is_store, MEM_STRIDED, width, data_group(width), base, vl, 24, 0, 0,
                       IndexGroup, 5 + width * 3));
        for (int unsigned i = 0; i < 40; i++) set_index(IndexGroup, 1, i, 64'(39 - i) * 16);
        push(make_elem(is_store, MEM_INDEXED, width, data_group(width), base + 64'h1_0000, vl, 0, 0,
                       1, IndexGroup, 17));
        push(make_elem(is_store, MEM_UNIT, width, data_group(width), base + 64'h2_0000,
                       (width == 3) ? 7 : 9, 0, 2, 0, IndexGroup, 4));
        push(make_elem(is_store, MEM_STRIDED, width, data_group(width), base + 64'h3_0000, 10, -8,
                       0, 0, IndexGroup, 10));
        push(make_elem(is_store, MEM_INDEXED, width, data_group(width), base + 64'h4_0000, 6, 0, 0,
                       1, IndexGroup, 9));
      end
    end
    elem_end();
  endtask

  // ---------------------------------------------------------------------------
  // Random mixes
  // ---------------------------------------------------------------------------

  // Give each index width its own register of distinct slots, so that no two elements of a store
  // overlap. The upper half of the 8-bit indices repeats the lower half, misaligned for 8-byte
  // data when traps are wanted.
  function automatic void random_indices(input bit traps);
    shuffled_index(IndexGroup, 0, 32, 8);
    for (int unsigned i = 32; i < 64; i++) begin
      set_index(IndexGroup, 0, i, 64'(i - 32) * 8 + (traps ? 4 : 0));
    end
    shuffled_index(IndexGroup + 1, 1, 32, 72);
    shuffled_index(IndexGroup + 2, 2, 16, 4168);
    shuffled_index(IndexGroup + 3, 3, 8, 64'h2_0048);
  endfunction

  function automatic spec_t random_elem(input bit stress);
    bit is_store;
    int unsigned pick;
    int unsigned width;
    int unsigned nf;
    int unsigned vl;
    int unsigned vstart;
    int unsigned index_width;
    int unsigned regs;
    longint stride;
    longint unsigned base;
    bit vm;
    mem_mode_e mode;
    spec_t s;
    is_store = $urandom_range(99) < 45;
    pick = $urandom_range(99);
    width = $urandom_range(3);
    nf = ($urandom_range(2) == 0) ? $urandom_range(7) : 0;
    index_width = $urandom_range(3);
    stride = 0;
    if (pick < 15) mode = MEM_UNIT;
    else if (pick < 45) mode = MEM_STRIDED;
    else if (pick < 70) mode = MEM_INDEXED;
    else if (pick < 85) mode = MEM_INDEXED_ORD;
    else mode = is_store ? MEM_STRIDED : MEM_FOF;

    // Data group of at most four registers, shared by the fields
    regs = 4 / (nf + 1);
    if (regs == 0) begin
      regs = 1;
      if (width >= 2 && nf > 3) nf = 3;
    end
    if (width == 3 || width == 2) begin
      if ((nf + 1) * regs > 4) nf = 4 / regs - 1;
    end
    vl = 1 + $urandom_range(regs * (64 >> width) - 1);
    if (mode == MEM_INDEXED || mode == MEM_INDEXED_ORD) begin
      int unsigned limit;
      limit = (index_width == 0) ? (is_store ? 32 : 64) : (64 >> index_width);
      if (vl > limit) vl = limit;
      // Index slots of 8 bytes hold one 8-byte field
      if (index_width == 0 && is_store && (nf + 1) * (1 << width) > 8) nf = 8 / (1 << width) - 1;
    end
    if (mode == MEM_STRIDED) begin
      int unsigned kind;
      longint size;
      size = (nf + 1) * (1 << width);
      kind = $urandom_range(4);
      case (kind)
        0: stride = size;
        1: stride = size + 8 * $urandom_range(20);
        2: stride = -(size + 8 * $urandom_range(20));
        3: stride = 4096 + size * $urandom_range(3);
        default: stride = is_store ? size * 2 : 0;
      endcase
      stride = stride & ~longint'((1 << width) - 1);
      if (stride != 0 && (stride < size && stride > -size)) stride = size;
    end
    vstart = ($urandom_range(7) == 0) ? $urandom_range(vl) : 0;
    vm = ($urandom_range(3) != 0);
    base = RegionBase + 64'($urandom_range(RegionPages * 4096 - 1));
    base = base & ~longint'((1 << width) - 1);
    if (stride < 0) base = base + 64'(-stride * vl);
    if (stress && $urandom_range(39) == 0 && width != 0) base = base | 1;
    s = make_elem(is_store, mode, width, data_group(width), base, vl, stride, nf, index_width,
                  IndexGroup + index_width, vstart, vm);
    return s;
  endfunction

  // A stress mix adds backpressure, and traps unless traps is clear
  task automatic case_random(input string name, input int unsigned count, input int unsigned seed,
                             input bit stress, input bit traps = 1'b1);
    elem_begin(name, seed + seed_offset);
    for (int i = 0; i < VLEN; i++) set_mask(i, $urandom_range(3) != 0);
    random_indices(traps);
    if (stress) begin
      u_mem.set_latency(1, 50);
      u_mem.set_backpressure(30, 30, 30, 20, 20);
      u_tlb.set_latency(1 + seed % 4);
      u_tlb.set_backpressure(20);
      rd_stall_pct = 20;
      grant_stall_pct = 20;
      lane_latency_max = 4;
      discard_delay = 1 + seed % 8;
      u_mem.add_error_range(physical(RegionBase + 64'h1040), physical(RegionBase + 64'h109f),
                            2'b10);
      u_mem.add_error_range(physical(RegionBase + 64'h2200), physical(RegionBase + 64'h221f),
                            2'b11);
      if (traps) begin
        u_tlb.set_fault((RegionBase >> 12) + 2, 1);
        u_tlb.set_fault((RegionBase >> 12) + 3, 2, 1'b1);
      end
    end
    // Random indices reach far outside the region, so only the region pages may fault
    for (int i = 0; i < count; i++) begin
      spec_t s;
      // Page-mode accesses keep away from the index registers and never load v0
      if ($urandom_range(5) == 0) begin
        s = random_insn(stress && traps);
        while (s.m.vd + s.lmul > IndexGroup || (s.m.vd == 0 && !s.m.is_store)) begin
          s = random_insn(stress && traps);
        end
      end else begin
        s = random_elem(stress && traps);
      end
      push(s);
    end
    // Ordered accesses share blocks with others and start again after discards
    drop_order_tracking();
    single_beat_writes = 1'b0;
    elem_end();
  endtask

  // Reset with element accesses in flight, then a fresh mix
  task automatic case_reset(input int unsigned seed);
    elem_begin("elem_reset_mid_traffic", seed);
    u_mem.set_latency(10, 40);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < VLEN; i++) set_mask(i, $urandom_range(3) != 0);
      random_indices(1'b0);
      for (int i = 0; i < 40; i++) push(random_elem(1'b0));
      drop_order_tracking();
      if (round == 1) break;

      // Reset in mid-traffic, and check that no port takes a transfer in reset or just after it
      repeat (120) @(posedge clk);
      $display("  reset with %0d reads, %0d writes and %0d instructions in flight", reads_out,
               writes_out, window.size());
      if (reads_out + writes_out == 0) fail("no AXI traffic in flight at the reset");
      rst_n = 1'b0;
      @(posedge clk);
      if (mem_ready || rd_ready || ldw_ready) fail("a port is ready in reset");
      reset_all();
      if (mem_ready || rd_ready || ldw_ready) fail("a port is ready in the first cycle after reset");
      @(negedge clk);
      if (!mem_ready) fail("instruction port not ready one cycle after reset");
      init_registers();
      clear_monitor();
      u_mem.set_latency(10, 40);
    end
    elem_end();
  endtask

  // ---------------------------------------------------------------------------
  // Element rates at a fixed 30-cycle latency
  // ---------------------------------------------------------------------------

  longint unsigned first_ar_cycle;
  longint unsigned last_r_cycle;
  longint unsigned first_aw_cycle;
  longint unsigned last_w_cycle;
  longint unsigned rate_reads;
  longint unsigned rate_writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_ar_cycle = 0;
      last_r_cycle   = 0;
      first_aw_cycle = 0;
      last_w_cycle   = 0;
      rate_reads     = 0;
      rate_writes    = 0;
    end else begin
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        if (rate_reads == 0) first_ar_cycle = cycle;
        rate_reads++;
      end
      if (axi_resp.r_valid && axi_req.r_ready) last_r_cycle = cycle;
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        if (rate_writes == 0) first_aw_cycle = cycle;
        rate_writes++;
      end
      if (axi_req.w_valid && axi_resp.w_ready) last_w_cycle = cycle;
    end
  end

  task automatic case_rate(input bit is_store, input bit indexed, input real target,
                           input int unsigned seed);
    real rate;
    longint unsigned span;
    longint unsigned elements;
    elem_begin({"rate_", indexed ? "indexed_" : "strided_", direction(is_store)}, seed);
    u_mem.set_fixed_latency(30);
    u_tlb.set_latency(2);
    // Data in v16 to v23 as E32, indices in v8 to v15
    set_tags(16, 8, LAYOUT_E32);
    set_tags(8, 8, LAYOUT_E8);
    init_registers();
    if (indexed) shuffled_index(8, 2, 128, 72);
    for (int n = 0; n < 8; n++) begin
      longint unsigned base;
      base = RegionBase + 64'h10_0000 * (n + 1);
      if (indexed) push(make_elem(is_store, MEM_INDEXED, 2, 16, base, 128, 0, 0, 2, 8));
      else push(make_elem(is_store, MEM_STRIDED, 2, 16, base, 128, 40));
    end
    run_and_check();
    elements = is_store ? rate_writes : rate_reads;
    span = is_store ? last_w_cycle - first_aw_cycle + 1 : last_r_cycle - first_ar_cycle + 1;
    rate = real'(elements) / real'(span);
    $display("  %s rate: %0d elements in %0d cycles, %.2f%% of one element per cycle (target %.0f%%)",
             direction(is_store), elements, span, rate * 100.0, target * 100.0);
    if (elements != 8 * 128) fail($sformatf("%0d element requests, expected 1024", elements));
    if (rate < target) fail($sformatf("rate %.4f below %.2f", rate, target));
    // The checks of elem_end without a second run
    if (u_mem.overlap_count != overlaps_before) fail("writes overlapped an outstanding write");
    check_access = 1'b0;
    single_beat_writes = 1'b0;
    same_block_check = 1'b1;
    check_trim = 1'b0;
    timeout_cycles = Timeout;
    clear_monitor();
    restore_tags();
    finish_test();
  endtask

  // ---------------------------------------------------------------------------
  // Case list
  // ---------------------------------------------------------------------------

  task automatic run_elem_cases();
    for (int n = 0; n < 4; n++) begin
      string kind;
      kind = (n == 0) ? "pos" : (n == 1) ? "zero" : (n == 2) ? "neg" : "page";
      if (wanted($sformatf("strided_load_%s", kind))) case_strided(1'b0, kind, 101 + n);
      if (wanted($sformatf("strided_store_%s", kind))) case_strided(1'b1, kind, 111 + n);
    end
    if (wanted("indexed_load")) case_indexed(1'b0, 1'b0, 121);
    if (wanted("indexed_store")) case_indexed(1'b1, 1'b0, 122);
    if (wanted("indexed_ordered_load")) case_indexed(1'b0, 1'b1, 123);
    if (wanted("indexed_ordered_store")) case_indexed(1'b1, 1'b1, 124);
    if (wanted("segment_unit_load")) case_segment_unit(1'b0, 131);
    if (wanted("segment_unit_store")) case_segment_unit(1'b1, 132);
    if (wanted("segment_strided_load")) case_segment_strided(1'b0, 133);
    if (wanted("segment_strided_store")) case_segment_strided(1'b1, 134);
    if (wanted("segment_indexed_load")) case_segment_indexed(1'b0, 135);
    if (wanted("segment_indexed_store")) case_segment_indexed(1'b1, 136);
    if (wanted("elem_masked")) case_masked(141);
    if (wanted("elem_misaligned")) case_misaligned(142);
    if (wanted("elem_page_fault")) case_page_fault(143);
    if (wanted("segment_fault")) case_segment_fault(144);
    if (wanted("segment_resume_nf8")) case_segment_resume(145);
    if (wanted("elem_fof")) case_fof(146);
    if (wanted("elem_axi_errors")) case_axi_errors(147);
    if (wanted("elem_discard")) case_discard(148);
    if (wanted("elem_vstart")) case_vstart(149);
    if (wanted("elem_random_gentle")) case_random("elem_random_gentle", 200, 151, 1'b0);
    if (wanted("elem_random_stress_a")) case_random("elem_random_stress_a", 200, 152, 1'b1);
    if (wanted("elem_random_stress_b")) case_random("elem_random_stress_b", 200, 153, 1'b1);
    if (wanted("elem_random_backpressure")) begin
      case_random("elem_random_backpressure", 200, 154, 1'b1, 1'b0);
    end
    if (wanted("elem_reset_mid_traffic")) case_reset(155);
    if (wanted("rate_strided_load")) case_rate(1'b0, 1'b0, 0.85, 161);
    if (wanted("rate_indexed_load")) case_rate(1'b0, 1'b1, 0.85, 162);
    if (wanted("rate_strided_store")) case_rate(1'b1, 1'b0, 0.45, 163);
    if (wanted("rate_indexed_store")) case_rate(1'b1, 1'b1, 0.45, 164);
  endtask
