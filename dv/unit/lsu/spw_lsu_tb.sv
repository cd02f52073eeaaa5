// Load-store unit testbench

module spw_lsu_tb;

  import spw_pkg::*;
  import spw_if_pkg::*;

  localparam int unsigned MaxWindow = 32;
  localparam longint unsigned RegionBase = 64'h0001_0000;
  localparam int unsigned RegionPages = 4;
  localparam int unsigned Timeout = 200000;
  int unsigned timeout_cycles = Timeout;

  // ---------------------------------------------------------------------------
  // Clock, reset and the units under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic mem_valid;
  logic mem_ready;
  mem_insn_t mem_insn;
  logic lsu_report_valid;
  mem_report_t lsu_report;
  logic report_valid;
  mem_report_t report;
  iid_mask_t permit;
  iid_mask_t discard;
  logic tlb_req_valid;
  logic tlb_req_ready;
  tlb_req_t tlb_req;
  logic tlb_resp_valid;
  tlb_resp_t tlb_resp;
  axi_req_t axi_req;
  axi_resp_t axi_resp;
  ldw_count_t [WINDOW_DEPTH-1:0] ldw_count;
  logic ldw_valid;
  logic ldw_ready;
  ldw_grant_t ldw;
  logic rd_valid;
  logic rd_ready;
  lsu_rd_req_t rd;
  logic lane_rd_valid;
  raw_rd_t lane_rd;
  logic [NUM_LANES-1:0] lane_rd_data_valid;
  lane_word_t [NUM_LANES-1:0] lane_rd_data;
  logic lane_wr_valid;
  raw_wr_t [NUM_LANES-1:0] lane_wr;
  lane_report_t [NUM_LANES-1:0] lane_report;
  logic store_done_valid;
  iid_t store_done_iid;
  logic err_valid;
  err_record_t err;
  logic lsu_idle;
  logic [5:0] lsu_store_count;
  err_record_t err_record;
  logic err_clear;
  logic err_irq;
  logic drain_req;
  logic drain_ack;
  logic [5:0] store_count;
  logic mem_in_dispatch;
  logic [1:0] stores_in_dispatch;

  spw_lsu u_lsu (
      .clk_i(clk),
      .rst_ni(rst_n),
      .mem_valid_i(mem_valid),
      .mem_ready_o(mem_ready),
      .mem_i(mem_insn),
      .report_valid_o(lsu_report_valid),
      .report_o(lsu_report),
      .permit_i(permit),
      .discard_i(discard),
      .tlb_req_valid_o(tlb_req_valid),
      .tlb_req_ready_i(tlb_req_ready),
      .tlb_req_o(tlb_req),
      .tlb_resp_valid_i(tlb_resp_valid),
      .tlb_resp_i(tlb_resp),
      .axi_req_o(axi_req),
      .axi_resp_i(axi_resp),
      .ldw_count_o(ldw_count),
      .ldw_valid_i(ldw_valid),
      .ldw_ready_o(ldw_ready),
      .ldw_i(ldw),
      .rd_valid_i(rd_valid),
      .rd_ready_o(rd_ready),
      .rd_i(rd),
      .lane_rd_valid_o(lane_rd_valid),
      .lane_rd_o(lane_rd),
      .lane_rd_data_valid_i(lane_rd_data_valid),
      .lane_rd_data_i(lane_rd_data),
      .lane_wr_valid_o(lane_wr_valid),
      .lane_wr_o(lane_wr),
      .lane_report_i(lane_report),
      .store_done_valid_o(store_done_valid),
      .store_done_iid_o(store_done_iid),
      .err_valid_o(err_valid),
      .err_o(err),
      .idle_o(lsu_idle),
      .store_count_o(lsu_store_count)
  );

  spw_trap_ctrl u_trap_ctrl (
      .clk_i(clk),
      .rst_ni(rst_n),
      .lsu_report_valid_i(lsu_report_valid),
      .lsu_report_i(lsu_report),
      .report_valid_o(report_valid),
      .report_o(report),
      .err_valid_i(err_valid),
      .err_i(err),
      .err_record_o(err_record),
      .err_clear_i(err_clear),
      .err_irq_o(err_irq),
      .lsu_idle_i(lsu_idle),
      .mem_in_dispatch_i(mem_in_dispatch),
      .stores_in_dispatch_i(stores_in_dispatch),
      .drain_req_i(drain_req),
      .drain_ack_o(drain_ack),
      .store_count_i(lsu_store_count),
      .store_count_o(store_count)
  );

  spw_axi_mem_bfm #(
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_req_i(axi_req),
      .axi_resp_o(axi_resp)
  );

  spw_tlb_bfm #(
      .req_t (tlb_req_t),
      .resp_t(tlb_resp_t)
  ) u_tlb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(tlb_req_valid),
      .req_ready_o(tlb_req_ready),
      .req_i(tlb_req),
      .resp_valid_o(tlb_resp_valid),
      .resp_o(tlb_resp)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  string known_reason[string];
  // Known failures that stop the simulation are skipped in a full run, and still run under +test
  bit known_stops[string];
  int test_errors = 0;
  string test_name = "";

  // Errors printed per test, more with +show_errors=<n>
  int unsigned show_errors = 10;

  function automatic void fail(input string msg);
    test_errors = test_errors + 1;
    if (test_errors <= show_errors) begin
      $display("  error in %s: %s", test_name, msg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Independent layout model: element i of EEW e sits in lane i mod 4
  // ---------------------------------------------------------------------------

  // Architectural byte b of register r lives at (lane, word, bit offset)
  function automatic void place(input layout_e layout, input int unsigned reg_num,
                                input int unsigned arch_bit, output int unsigned lane,
                                output int unsigned word, output int unsigned bit_pos);
    /* verilator no_inline_task */
    int unsigned eg;
    int unsigned in_eg;
    eg = arch_bit / 256;
    in_eg = arch_bit % 256;
    word = reg_num * 2 + eg;
    if (layout == LAYOUT_MASK) begin
      lane = in_eg % 4;
      bit_pos = in_eg / 4;
    end else begin
      int unsigned ebytes;
      int unsigned byte_in_eg;
      int unsigned elem;
      ebytes = 1 << int'(layout);
      byte_in_eg = in_eg / 8;
      elem = byte_in_eg / ebytes;
      lane = elem % 4;
      bit_pos = ((elem / 4) * ebytes + byte_in_eg % ebytes) * 8 + in_eg % 8;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lane model
  // ---------------------------------------------------------------------------

  lane_word_t lane_regs[NUM_LANES][NUM_WORDS];
  layout_e reg_tag[NUM_VREGS];

  typedef struct {
    lane_word_t data;
    longint unsigned due;
  } lane_read_t;

  lane_read_t lane_reads[NUM_LANES][$];
  longint unsigned lane_write_due[NUM_LANES][$];
  longint unsigned lane_read_last[NUM_LANES];
  longint unsigned lane_write_last[NUM_LANES];
  int unsigned lane_latency_max = 3;

  function automatic logic get_bit(input int unsigned reg_num, input int unsigned arch_bit);
    int unsigned lane;
    int unsigned word;
    int unsigned bit_pos;
    place(reg_tag[reg_num], reg_num, arch_bit, lane, word, bit_pos);
    return lane_regs[lane][word][bit_pos];
  endfunction

  function automatic byte unsigned get_byte(input int unsigned reg_num, input int unsigned index);
    byte unsigned value;
    for (int b = 0; b < 8; b++) value[b] = get_bit(reg_num, index * 8 + b);
    return value;
  endfunction

  function automatic void set_byte(input int unsigned reg_num, input int unsigned index,
                                   input byte unsigned value);
    int unsigned lane;
    int unsigned word;
    int unsigned bit_pos;
    for (int b = 0; b < 8; b++) begin
      place(reg_tag[reg_num], reg_num, index * 8 + b, lane, word, bit_pos);
      lane_regs[lane][word][bit_pos] = value[b];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  byte unsigned ref_mem[longint unsigned];
  logic [255:0] ref_alt[longint unsigned];
  byte unsigned ref_reg[NUM_VREGS][VLENB];
  longint unsigned touched[$];

  function automatic longint unsigned physical(input longint unsigned vaddr);
    longint unsigned paddr;
    void'(u_tlb.translate(vaddr, 1'b0, paddr));
    return paddr;
  endfunction

  function automatic byte unsigned ref_read(input longint unsigned paddr);
    if (ref_mem.exists(paddr)) return ref_mem[paddr];
    return u_mem.fill_byte(paddr);
  endfunction

  // ---------------------------------------------------------------------------
  // Instructions
  // ---------------------------------------------------------------------------

  typedef struct {
    mem_insn_t m;
    int unsigned lmul;
    bit fof;
    int unsigned label;
  } spec_t;

  typedef enum int {
    ST_QUEUED,
    ST_ISSUED,
    ST_DISCARDED,
    ST_RETIRED
  } state_e;

  typedef struct {
    spec_t spec;
    state_e state;
    int unsigned iid;
    bit reported;
    bit trapped;
    int unsigned fault_elem;
    int unsigned grants_total;
    int unsigned next_grant;
    int unsigned granted;
    int unsigned next_read;
    int unsigned reads_total;
    int unsigned reads_sent;
    bit store_done;
    bit trap_handled;
    bit [NUM_WORDS-1:0] written;
    bit [NUM_WORDS-1:0] read_done;
    longint unsigned accept_cycle;
    longint unsigned issue_cycle;
  } insn_t;

  insn_t insns[$];
  spec_t pending[$];
  int window[$];
  int iid_owner[WINDOW_DEPTH];
  int unsigned next_iid;
  longint unsigned cycle;
  int unsigned trap_wait;
  int unsigned resume_wait;
  bit issue_stop;
  int unsigned seq_tag;

  // Counters
  int unsigned reports_seen;
  int unsigned traps_seen;
  int unsigned err_events;
  longint unsigned errors_before;
  int unsigned store_dones;
  longint unsigned bytes_stored;
  longint unsigned first_store_cycle;
  longint unsigned last_store_cycle;

  // Sequencer drive state
  bit grant_busy;
  int grant_insn;
  bit read_busy;
  int read_insn;

  // Access shape
  function automatic bit is_indexed(input spec_t s);
    /* verilator no_inline_task */
    return s.m.mode == MEM_INDEXED || s.m.mode == MEM_INDEXED_ORD;
  endfunction

  function automatic bit is_segment(input spec_t s);
    /* verilator no_inline_task */
    return s.m.nf != 0 && s.m.mode != MEM_WHOLE && s.m.mode != MEM_MASK;
  endfunction

  function automatic bit is_elem(input spec_t s);
    /* verilator no_inline_task */
    return s.m.mode == MEM_STRIDED || is_indexed(s) || is_segment(s);
  endfunction

  // Data width in bytes, which is SEW for indexed accesses
  function automatic int unsigned ebytes(input spec_t s);
    /* verilator no_inline_task */
    return 1 << int'(is_indexed(s) ? s.m.sew : s.m.eew);
  endfunction

  function automatic int unsigned ibytes(input spec_t s);
    /* verilator no_inline_task */
    return 1 << int'(s.m.eew);
  endfunction

  function automatic int unsigned fields(input spec_t s);
    /* verilator no_inline_task */
    return is_segment(s) ? int'(s.m.nf) + 1 : 1;
  endfunction

  // Element groups of one field, two for a fractional group
  function automatic int unsigned field_egs(input spec_t s);
    /* verilator no_inline_task */
    return 2 << int'(s.m.emul_log2);
  endfunction

  function automatic bit is_masked(input spec_t s);
    /* verilator no_inline_task */
    return !s.m.vm && (s.m.mode != MEM_WHOLE) && (s.m.mode != MEM_MASK);
  endfunction

  // Mask bit of element i from the reference v0
  function automatic bit ref_active(input spec_t s, input int unsigned i);
    if (!is_masked(s)) return 1'b1;
    return ref_reg[0][i/8][i%8];
  endfunction

  // Index element i from the reference vs2 group, zero-extended
  function automatic longint unsigned index_of(input spec_t s, input int unsigned i);
    longint unsigned value;
    int unsigned width;
    value = 0;
    width = ibytes(s);
    for (int unsigned b = 0; b < width; b++) begin
      int unsigned reg_byte;
      reg_byte = i * width + b;
      value[b*8+:8] = ref_reg[s.m.vs2+reg_byte/VLENB][reg_byte%VLENB];
    end
    return value;
  endfunction

  // Virtual address of field f of element (segment) i
  function automatic longint unsigned elem_vaddr(input spec_t s, input int unsigned i,
                                                 input int unsigned f);
    longint unsigned e;
    e = ebytes(s);
    if (s.m.mode == MEM_STRIDED) return s.m.base + 64'(i) * s.m.stride + 64'(f) * e;
    if (is_indexed(s)) return s.m.base + index_of(s, i) + 64'(f) * e;
    return s.m.base + (64'(i) * fields(s) + 64'(f)) * e;
  endfunction

  // Register and byte that hold byte b of field f of element i
  function automatic void elem_reg(input spec_t s, input int unsigned i, input int unsigned f,
                                   input int unsigned b, output int unsigned reg_num,
                                   output int unsigned reg_byte);
    int unsigned offset;
    offset = i * ebytes(s) + b;
    reg_num = s.m.vd + f * (field_egs(s) / 2) + offset / VLENB;
    reg_byte = offset % VLENB;
  endfunction

  // Expected outcome of one instruction, in pending order
  function automatic void expect_outcome(input spec_t s, output bit trap, output logic [5:0] cause,
                                         output int unsigned k, output longint unsigned tval);
    int unsigned e;
    longint unsigned paddr;
    int kind;
    e = ebytes(s);
    trap = 1'b0;
    cause = '0;
    k = s.m.evl;
    tval = 0;
    if (s.m.vstart >= s.m.evl) return;
    for (int unsigned i = s.m.vstart; i < s.m.evl; i++) begin
      if (!ref_active(s, i)) continue;
      for (int unsigned f = 0; f < fields(s); f++) begin
        longint unsigned vaddr;
        vaddr = elem_vaddr(s, i, f);
        if ((vaddr % e) != 0) begin
          trap = 1'b1;
          cause = s.m.is_store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
          k = i;
          tval = vaddr;
          return;
        end
        kind = u_tlb.translate(vaddr, s.m.is_store, paddr);
        if (kind != 0) begin
          trap = 1'b1;
          if (kind == 1) cause = s.m.is_store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
          else cause = s.m.is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
          k = i;
          tval = vaddr;
          return;
        end
      end
    end
  endfunction

  // Store one byte of the reference memory. Overlapping element writes of one unordered store may
  // land in any order, so every value they write stays acceptable.
  bit wrote_now[longint unsigned];

  function automatic void ref_store(input spec_t s, input longint unsigned paddr,
                                    input byte unsigned value);
    if (wrote_now.exists(paddr) && s.m.mode != MEM_INDEXED_ORD) begin
      if (!ref_alt.exists(paddr)) begin
        ref_alt[paddr] = '0;
        ref_alt[paddr][ref_mem[paddr]] = 1'b1;
      end
      ref_alt[paddr][value] = 1'b1;
    end else begin
      ref_alt.delete(paddr);
    end
    wrote_now[paddr] = 1'b1;
    ref_mem[paddr] = value;
    touched.push_back(paddr);
  endfunction

  // Apply the elements below the fault to the reference state
  function automatic void apply_ref(input spec_t s, input int unsigned limit);
    int unsigned e;
    longint unsigned paddr;
    int kind;
    e = ebytes(s);
    wrote_now.delete();
    for (int unsigned i = s.m.vstart; i < limit; i++) begin
      if (!ref_active(s, i)) continue;
      for (int unsigned f = 0; f < fields(s); f++) begin
        for (int unsigned b = 0; b < e; b++) begin
          int unsigned reg_byte;
          int unsigned reg_num;
          elem_reg(s, i, f, b, reg_num, reg_byte);
          kind = u_tlb.translate(elem_vaddr(s, i, f) + 64'(b), s.m.is_store, paddr);
          if (kind != 0) fail($sformatf("reference applied a faulting element %0d", i));
          if (u_mem.byte_error(paddr)) continue;
          if (s.m.is_store) begin
            ref_store(s, paddr, ref_reg[reg_num][reg_byte]);
          end else begin
            if (ref_alt.exists(paddr)) begin
              fail($sformatf("test reads byte %h, which an unordered store left open", paddr));
            end
            ref_reg[reg_num][reg_byte] = ref_read(paddr);
          end
        end
      end
    end
  endfunction

  // Element groups of the data and the index, from the group of vstart to that of evl - 1
  function automatic int unsigned data_eg_first(input spec_t s);
    /* verilator no_inline_task */
    return (s.m.vstart * ebytes(s)) / EG_BYTES;
  endfunction

  function automatic int unsigned data_eg_count(input spec_t s);
    /* verilator no_inline_task */
    if (s.m.vstart >= s.m.evl) return 0;
    return ((s.m.evl - 1) * ebytes(s)) / EG_BYTES + 1 - data_eg_first(s);
  endfunction

  function automatic int unsigned index_eg_first(input spec_t s);
    /* verilator no_inline_task */
    return (s.m.vstart * ibytes(s)) / EG_BYTES;
  endfunction

  function automatic int unsigned index_eg_count(input spec_t s);
    /* verilator no_inline_task */
    if (!is_indexed(s) || s.m.vstart >= s.m.evl) return 0;
    return ((s.m.evl - 1) * ibytes(s)) / EG_BYTES + 1 - index_eg_first(s);
  endfunction

  function automatic int unsigned grant_count(input spec_t s);
    /* verilator no_inline_task */
    return data_eg_count(s) * fields(s);
  endfunction

  // Data group n in grant order: group j of field 0, of field 1 and so on, then group j + 1
  function automatic int unsigned grant_eg(input spec_t s, input int unsigned n);
    /* verilator no_inline_task */
    return (n % fields(s)) * field_egs(s) + data_eg_first(s) + n / fields(s);
  endfunction

  // Whether a data group of the access is one of its words
  function automatic bit data_word(input spec_t s, input int unsigned word);
    /* verilator no_inline_task */
    int unsigned rel;
    int unsigned group;
    if (data_eg_count(s) == 0 || word < s.m.vd * 2) return 1'b0;
    rel = word - s.m.vd * 2;
    group = rel;
    if (is_segment(s)) begin
      if (rel / field_egs(s) >= fields(s)) return 1'b0;
      group = rel % field_egs(s);
    end
    return group >= data_eg_first(s) && group < data_eg_first(s) + data_eg_count(s);
  endfunction

  function automatic bit writes_word(input spec_t s, input int unsigned word);
    /* verilator no_inline_task */
    return !s.m.is_store && data_word(s, word);
  endfunction

  function automatic bit reads_word(input spec_t s, input int unsigned word);
    /* verilator no_inline_task */
    if (is_masked(s) && word < 2) return 1'b1;
    if (index_eg_count(s) != 0 && word >= s.m.vs2 * 2 + index_eg_first(s)
        && word < s.m.vs2 * 2 + index_eg_first(s) + index_eg_count(s))
      return 1'b1;
    return s.m.is_store && data_word(s, word);
  endfunction

  function automatic bit older_writes_done(input int pos, input int unsigned word);
    for (int w = 0; w < pos; w++) begin
      insn_t j;
      j = insns[window[w]];
      if (j.state != ST_ISSUED) continue;
      if (writes_word(j.spec, word) && !j.written[word]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit older_reads_done(input int pos, input int unsigned word);
    for (int w = 0; w < pos; w++) begin
      insn_t j;
      j = insns[window[w]];
      if (j.state != ST_ISSUED || j.store_done) continue;
      if (reads_word(j.spec, word) && !j.read_done[word]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit permitted(input int pos);
    for (int w = 0; w < pos; w++) begin
      insn_t j;
      j = insns[window[w]];
      if (!j.reported || (j.trapped && !j.trap_handled)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int window_pos(input int index);
    foreach (window[w]) if (window[w] == index) return w;
    return -1;
  endfunction

  // Register read number n of an instruction: two mask words, the index words, then data words
  function automatic void read_at(input insn_t i, input int unsigned n, output lsu_rd_req_t req);
    /* verilator no_inline_task */
    int unsigned mask_reads;
    int unsigned index_reads;
    mask_reads = is_masked(i.spec) ? 2 : 0;
    index_reads = index_eg_count(i.spec);
    req = '0;
    req.iid = iid_t'(i.iid);
    if (n < mask_reads) begin
      req.kind = LSU_RD_MASK;
      req.eg   = eg_idx_t'(n);
      req.word = word_idx_t'(n);
    end else if (n < mask_reads + index_reads) begin
      req.kind = LSU_RD_INDEX;
      req.eg   = eg_idx_t'(index_eg_first(i.spec) + n - mask_reads);
      req.word = word_idx_t'(i.spec.m.vs2 * 2 + index_eg_first(i.spec) + n - mask_reads);
    end else begin
      int unsigned eg;
      eg = grant_eg(i.spec, n - mask_reads - index_reads);
      req.kind = LSU_RD_DATA;
      req.eg   = eg_idx_t'(eg);
      req.word = word_idx_t'(i.spec.m.vd * 2 + eg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model of the core, dispatch, sequencer and lanes
  // ---------------------------------------------------------------------------

  int unsigned rd_stall_pct = 0;
  int unsigned grant_stall_pct = 0;
  int unsigned discard_delay = 1;

  // Dispatch holds an accepted instruction for dispatch_delay cycles before the LSU sees it
  int unsigned dispatch_delay = 0;
  int unsigned dispatch_wait;
  bit dispatch_held;
  mem_insn_t dispatch_insn;
  logic dispatch_busy;
  logic dispatch_store;

  assign mem_in_dispatch = dispatch_busy || mem_valid;
  assign stores_in_dispatch = 2'(dispatch_busy && dispatch_store) + 2'(mem_valid && mem_insn.is_store);

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_valid <= 1'b0;
      ldw_valid <= 1'b0;
      rd_valid <= 1'b0;
      discard <= '0;
      lane_rd_data_valid <= '0;
      lane_report <= '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_reads[l].delete();
        lane_write_due[l].delete();
        lane_read_last[l]  = 0;
        lane_write_last[l] = 0;
      end
      grant_busy = 1'b0;
      read_busy = 1'b0;
      dispatch_held = 1'b0;
      dispatch_wait = 0;
      dispatch_busy  <= 1'b0;
      dispatch_store <= 1'b0;
    end else begin
      lane_report_t [NUM_LANES-1:0] next_report;
      iid_mask_t next_permit;
      iid_mask_t next_discard;
      cycle++;
      next_report  = '0;
      next_discard = '0;

      // Issue handshake
      if (mem_valid && mem_ready) begin
        int index;
        index = iid_owner[mem_insn.iid];
        if ($test$plusargs("trace")) begin
          $display(
              "  [%0d] issue iid %0d store %0d mode %0d eew %0d sew %0d nf %0d vd %0d vs2 %0d vm %0d base %h stride %h evl %0d vstart %0d",
              cycle, mem_insn.iid, mem_insn.is_store, mem_insn.mode, mem_insn.eew, mem_insn.sew,
              mem_insn.nf, mem_insn.vd, mem_insn.vs2, mem_insn.vm, mem_insn.base, mem_insn.stride,
              mem_insn.evl, mem_insn.vstart);
        end
        insns[index].state = ST_ISSUED;
        insns[index].issue_cycle = cycle;
        window.push_back(index);
      end

      // Reports, in pending order
      if (report_valid && $test$plusargs("trace")) begin
        $display("  [%0d] report iid %0d trap %0d cause %0d vstart %0d", cycle, report.iid,
                 report.trap, report.cause, report.vstart);
      end
      if (discard != '0 && $test$plusargs("trace")) $display("  [%0d] discard %b", cycle, discard);
      if (store_done_valid && $test$plusargs("trace"))
        $display("  [%0d] store_done iid %0d", cycle, store_done_iid);
      if (report_valid) begin
        int index;
        int pos;
        bit older_trapped;
        index = iid_owner[report.iid];
        pos   = (index < 0) ? -1 : window_pos(index);
        reports_seen++;
        older_trapped = 1'b0;
        for (int w = 0; w < pos; w++) begin
          if (insns[window[w]].trapped && !insns[window[w]].trap_handled) older_trapped = 1'b1;
        end
        if (pos < 0 || older_trapped) begin
          // Dispatch drops reports of instructions it is about to discard
        end else if (insns[index].reported) begin
          fail($sformatf("second report for iid %0d", report.iid));
        end else begin
          spec_t s;
          bit exp_trap;
          logic [5:0] exp_cause;
          int unsigned k;
          longint unsigned exp_tval;
          s = insns[index].spec;
          expect_outcome(s, exp_trap, exp_cause, k, exp_tval);
          insns[index].reported = 1'b1;
          if (s.fof && exp_trap && k > 0) begin
            if (report.trap || !report.trim || report.new_vl != vl_t'(k)) begin
              fail($sformatf(
                   "fault-only-first iid %0d: trap %0d trim %0d new_vl %0d, expected vl trimmed to %0d",
                   report.iid,
                   report.trap,
                   report.trim,
                   report.new_vl,
                   k
                   ));
            end
          end else if (report.trap != exp_trap || (exp_trap && (report.cause != exp_cause
                       || report.vstart != vl_t'(k) || report.tval != exp_tval))) begin
            fail($sformatf(
                 "report of iid %0d (%s mode %0d nf %0d base %h vstart %0d evl %0d eew %0d vm %0d) in cycle %0d: trap %0d cause %0d vstart %0d tval %h, expected trap %0d cause %0d vstart %0d tval %h",
                 report.iid,
                 s.m.is_store ? "store" : "load",
                 s.m.mode,
                 s.m.nf,
                 s.m.base,
                 s.m.vstart,
                 s.m.evl,
                 ebytes(
                     s
                 ),
                 s.m.vm,
                 cycle,
                 report.trap,
                 report.cause,
                 report.vstart,
                 report.tval,
                 exp_trap,
                 exp_cause,
                 k,
                 exp_tval
                 ));
          end
          apply_ref(s, exp_trap ? k : s.m.evl);
          if (report.trap) begin
            insns[index].trapped = 1'b1;
            insns[index].fault_elem = k;
            traps_seen++;
            trap_wait  = discard_delay;
            issue_stop = 1'b1;
            // An issue still waiting is withdrawn and goes back behind the younger ones
            if (mem_valid && !mem_ready) begin
              int waiting;
              waiting = iid_owner[mem_insn.iid];
              pending.push_front(insns[waiting].spec);
              insns[waiting].state = ST_DISCARDED;
              iid_owner[mem_insn.iid] = -1;
              next_iid = (next_iid + WINDOW_DEPTH - 1) % WINDOW_DEPTH;
              mem_valid <= 1'b0;
            end
            if (dispatch_held) begin
              int waiting;
              waiting = iid_owner[dispatch_insn.iid];
              pending.push_front(insns[waiting].spec);
              insns[waiting].state = ST_DISCARDED;
              iid_owner[dispatch_insn.iid] = -1;
              next_iid = (next_iid + WINDOW_DEPTH - 1) % WINDOW_DEPTH;
              dispatch_held = 1'b0;
              dispatch_wait = 0;
            end
            for (int w = window.size() - 1; w > pos; w--) begin
              pending.push_front(insns[window[w]].spec);
            end
            // The handler maps a faulting page and retries, and skips any other trap
            if (exp_cause == CAUSE_LOAD_PAGE_FAULT || exp_cause == CAUSE_STORE_PAGE_FAULT) begin
              spec_t resume;
              resume = s;
              resume.m.vstart = vl_t'(k);
              u_tlb.set_fault(exp_tval >> 12, 0);
              pending.push_front(resume);
            end
          end
        end
      end

      // Discard every younger instruction after the trap report
      if (trap_wait != 0) begin
        trap_wait--;
        if (trap_wait == 0) begin
          int trap_pos;
          trap_pos = -1;
          foreach (window[w]) begin
            if (insns[window[w]].trapped && !insns[window[w]].trap_handled) trap_pos = w;
          end
          insns[window[trap_pos]].trap_handled = 1'b1;
          resume_wait = 3;
          for (int w = window.size() - 1; w > trap_pos; w--) begin
            next_discard[insns[window[w]].iid] = 1'b1;
            insns[window[w]].state = ST_DISCARDED;
            iid_owner[insns[window[w]].iid] = -1;
            window.delete(w);
          end
        end
      end else if (resume_wait != 0) begin
        resume_wait--;
        if (resume_wait == 0) issue_stop = 1'b0;
      end

      // Store completion
      if (store_done_valid) begin
        int index;
        index = iid_owner[store_done_iid];
        store_dones++;
        if (index < 0 || !insns[index].spec.m.is_store || insns[index].store_done) begin
          fail($sformatf(
               "unexpected store_done for iid %0d (index %0d cycle %0d)",
               store_done_iid,
               index,
               cycle
               ));
        end else begin
          if (!insns[index].reported)
            fail($sformatf("store_done before report, iid %0d", store_done_iid));
          insns[index].store_done = 1'b1;
        end
      end

      // A merged event carries a read and a write error
      if (err_valid) err_events += err.overflow ? 2 : 1;

      // Grant handshake and lane writes
      if (ldw_valid && ldw_ready) begin
        insns[grant_insn].next_grant++;
        grant_busy = 1'b0;
      end
      if (lane_wr_valid) begin
        int index;
        index = iid_owner[lane_wr[0].iid];
        if (index < 0) begin
          fail($sformatf("lane write for unknown iid %0d", lane_wr[0].iid));
        end else begin
          insns[index].written[lane_wr[0].word] = 1'b1;
          insns[index].granted++;
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          for (int b = 0; b < LANE_WORD_BYTES; b++) begin
            if (lane_wr[l].be[b]) lane_regs[l][lane_wr[l].word][b*8+:8] = lane_wr[l].data[b*8+:8];
          end
          begin
            longint unsigned due;
            due = cycle + 1 + $urandom_range(lane_latency_max - 1);
            if (due <= lane_write_last[l]) due = lane_write_last[l] + 1;
            lane_write_last[l] = due;
            lane_write_due[l].push_back(due);
          end
        end
      end

      // Register read handshake and lane reads
      if (rd_valid && rd_ready) begin
        insns[read_insn].next_read++;
        read_busy = 1'b0;
      end
      if (lane_rd_valid) begin
        int index;
        index = iid_owner[lane_rd.iid];
        if (index >= 0) begin
          insns[index].read_done[lane_rd.word] = 1'b1;
          insns[index].reads_sent++;
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          lane_read_t entry;
          entry.data = lane_regs[l][lane_rd.word];
          entry.due  = cycle + 1 + $urandom_range(lane_latency_max - 1);
          if (entry.due <= lane_read_last[l]) entry.due = lane_read_last[l] + 1;
          lane_read_last[l] = entry.due;
          lane_reads[l].push_back(entry);
        end
      end

      // Lane returns
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_rd_data_valid[l] <= 1'b0;
        if (lane_reads[l].size() > 0 && lane_reads[l][0].due <= cycle) begin
          lane_rd_data_valid[l] <= 1'b1;
          lane_rd_data[l] <= lane_reads[l][0].data;
          next_report[l].read_done[PORT_LSU_RD] = 1'b1;
          void'(lane_reads[l].pop_front());
        end
        if (lane_write_due[l].size() > 0 && lane_write_due[l][0] <= cycle) begin
          next_report[l].write_done[PORT_LSU_WR] = 1'b1;
          void'(lane_write_due[l].pop_front());
        end
      end

      // Retire finished instructions from the front of the window
      while (window.size() > 0) begin
        insn_t head;
        head = insns[window[0]];
        if (!head.reported) break;
        // Keep a trapping instruction until its younger ones are discarded, because permission
        // must stay low for every instruction behind a trap
        if (head.trapped && !head.trap_handled) break;
        if (head.spec.m.is_store && !head.store_done) break;
        if (!head.spec.m.is_store && head.granted < head.grants_total) break;
        insns[window[0]].state = ST_RETIRED;
        iid_owner[head.iid] = -1;
        void'(window.pop_front());
      end

      // Permission
      next_permit = '0;
      foreach (window[w]) begin
        if (permitted(w)) next_permit[insns[window[w]].iid] = 1'b1;
      end

      // Next grant: the oldest load with groups left, in pending order
      if (!grant_busy) begin
        ldw_valid <= 1'b0;
        foreach (window[w]) begin
          insn_t i;
          i = insns[window[w]];
          if (i.spec.m.is_store || i.next_grant >= i.grants_total) continue;
          // Grant only element groups that the LSU counts as ready, from the cycle after the
          // handshake as in the sequencer, and only once the load's own mask and index words
          // are read, because an indexed load may overwrite its index register
          if (next_permit[i.iid] && (cycle > i.issue_cycle)
              && (i.next_grant < 32'(ldw_count[i.iid])) && (i.reads_sent >= i.reads_total)
              && ($urandom_range(99) >= grant_stall_pct)) begin
            int unsigned word;
            int unsigned eg;
            eg   = grant_eg(i.spec, i.next_grant);
            word = i.spec.m.vd * 2 + eg;
            if (older_reads_done(w, word) && older_writes_done(w, word)) begin
              ldw_valid <= 1'b1;
              ldw.iid <= iid_t'(i.iid);
              ldw.eg <= eg_idx_t'(eg);
              ldw.word <= word_idx_t'(word);
              grant_busy = 1'b1;
              grant_insn = window[w];
            end
          end
          break;
        end
      end

      // Next register read, in pending order over all instructions
      if (!read_busy) begin
        rd_valid <= 1'b0;
        foreach (window[w]) begin
          insn_t i;
          lsu_rd_req_t req;
          i = insns[window[w]];
          if (i.next_read >= i.reads_total || i.store_done) continue;
          read_at(i, i.next_read, req);
          if (older_writes_done(w, req.word) && ($urandom_range(99) >= rd_stall_pct)) begin
            rd_valid <= 1'b1;
            rd <= req;
            read_busy = 1'b1;
            read_insn = window[w];
          end
          break;
        end
      end

      // Issue the next instruction of the pending
      if (mem_valid && mem_ready) begin
        mem_valid <= 1'b0;
      end
      if (!(mem_valid && !mem_ready)) begin
        if (dispatch_held) begin
          if (dispatch_wait > 1) begin
            dispatch_wait--;
          end else begin
            dispatch_held = 1'b0;
            dispatch_wait = 0;
            mem_valid <= 1'b1;
            mem_insn  <= dispatch_insn;
          end
        end else if (!issue_stop && trap_wait == 0 && pending.size() > 0 && window.size() < MaxWindow
            && iid_owner[next_iid] < 0) begin
          insn_t fresh;
          fresh.spec = pending.pop_front();
          fresh.state = ST_QUEUED;
          fresh.reported = 1'b0;
          fresh.trapped = 1'b0;
          fresh.fault_elem = 0;
          fresh.granted = 0;
          fresh.next_read = 0;
          fresh.reads_sent = 0;
          fresh.store_done = 1'b0;
          fresh.trap_handled = 1'b0;
          fresh.written = '0;
          fresh.read_done = '0;
          fresh.accept_cycle = cycle;
          fresh.iid = next_iid;
          fresh.spec.m.iid = iid_t'(next_iid);
          fresh.spec.m.tag = tag_t'(seq_tag++);
          fresh.grants_total = grant_count(fresh.spec);
          fresh.next_grant = 0;
          fresh.reads_total = (is_masked(fresh.spec) ? 2 : 0) + index_eg_count(fresh.spec) +
              (fresh.spec.m.is_store ? fresh.grants_total : 0);
          insns.push_back(fresh);
          iid_owner[next_iid] = insns.size() - 1;
          next_iid = (next_iid + 1) % WINDOW_DEPTH;
          if (dispatch_delay == 0) begin
            mem_valid <= 1'b1;
            mem_insn  <= fresh.spec.m;
          end else begin
            dispatch_held = 1'b1;
            dispatch_wait = dispatch_delay;
            dispatch_insn = fresh.spec.m;
          end
        end
      end
      dispatch_busy <= dispatch_held;
      dispatch_store <= dispatch_held && dispatch_insn.is_store;

      permit <= next_permit;
      discard <= next_discard;
      lane_report <= next_report;

      // Store bandwidth
      if (axi_req.w_valid && axi_resp.w_ready) begin
        bytes_stored += $countones(axi_req.w.strb);
        if (first_store_cycle == 0) first_store_cycle = cycle;
        last_store_cycle = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bus checks
  // ---------------------------------------------------------------------------

  longint unsigned ar_block[READ_SLOTS];
  longint unsigned aw_block[WRITE_SLOTS];
  bit [READ_SLOTS-1:0] ar_busy;
  int unsigned reads_out;
  int unsigned writes_out;
  int unsigned max_reads;
  int unsigned max_writes;

  // Stall statistics
  int unsigned stall_queue;
  int unsigned stall_slots;
  int unsigned stall_grant;
  int unsigned stall_read;
  int unsigned ar_busy_cycles;
  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_valid && !mem_ready) stall_queue++;
      if (reads_out == READ_SLOTS) stall_slots++;
      if (ldw_valid && !ldw_ready) stall_grant++;
      if (rd_valid && !rd_ready) stall_read++;
      if (axi_req.ar_valid) ar_busy_cycles++;
    end
  end

  // Error responses as seen on the bus, with the cycle they arrived in
  typedef struct {
    longint unsigned cycle;
    bit is_write;
    logic [1:0] resp;
    longint unsigned addr;
  } bus_error_t;

  bus_error_t bus_errors[$];

  // Element loads may read one block for several elements at once, so their tests drop this check
  bit same_block_check = 1'b1;
  longint unsigned bus_cycle;
  int unsigned both_error_cycles;
  logic in_dispatch_q;

  // Every request gets exactly one response, and same-block reads never overlap
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_busy = '0;
      reads_out = 0;
      writes_out = 0;
      in_dispatch_q <= 1'b0;
    end else begin
      // Check that a drain acknowledge finds nothing issued still pending
      if (drain_ack && (in_dispatch_q || reads_out != 0 || writes_out != 0)) begin
        fail($sformatf(
             "drain acknowledged in cycle %0d with %0d reads and %0d writes outstanding%s",
             bus_cycle,
             reads_out,
             writes_out,
             in_dispatch_q ? " and an instruction in dispatch" : ""
             ));
      end
      in_dispatch_q <= mem_in_dispatch;

      // Log error responses, the read first when both arrive together
      if (axi_resp.r_valid && axi_req.r_ready && axi_resp.r.resp[1]) begin
        bus_errors.push_back('{bus_cycle, 1'b0, axi_resp.r.resp, ar_block[axi_resp.r.id] << 5});
      end
      if (axi_resp.b_valid && axi_req.b_ready && axi_resp.b.resp[1]) begin
        bus_errors.push_back('{bus_cycle, 1'b1, axi_resp.b.resp, aw_block[axi_resp.b.id] << 5});
        if (axi_resp.r_valid && axi_req.r_ready && axi_resp.r.resp[1]) both_error_cycles++;
      end
      bus_cycle++;

      if (axi_resp.r_valid && axi_req.r_ready) begin
        if (!ar_busy[axi_resp.r.id]) fail($sformatf("read data for idle ID %0d", axi_resp.r.id));
        ar_busy[axi_resp.r.id] = 1'b0;
        reads_out--;
      end
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        longint unsigned block;
        block = longint'(axi_req.ar.addr) >> 5;
        if (ar_busy[axi_req.ar.id]) fail($sformatf("read ID %0d reused while busy", axi_req.ar.id));
        foreach (ar_busy[i]) begin
          if (same_block_check && ar_busy[i] && ar_block[i] == block) begin
            fail($sformatf("two reads of block %h outstanding", block << 5));
          end
        end
        ar_busy[axi_req.ar.id]  = 1'b1;
        ar_block[axi_req.ar.id] = block;
        reads_out++;
        if (axi_req.ar.len != 0 || axi_req.ar.size != 5) fail("read is not a single 32-byte beat");
        if (axi_req.ar.addr[4:0] != 0) fail($sformatf("read address %h is not 32-byte aligned", axi_req.ar.addr));
      end
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        aw_block[axi_req.aw.id] = longint'(axi_req.aw.addr) >> 5;
        writes_out++;
      end
      if (axi_resp.b_valid && axi_req.b_ready) writes_out--;
      if (reads_out > max_reads) max_reads = reads_out;
      if (writes_out > max_writes) max_writes = writes_out;
      if (reads_out > READ_SLOTS) fail("more than 32 reads outstanding");
      if (writes_out > WRITE_SLOTS) fail("more than 16 writes outstanding");
    end
  end

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------

  task automatic reset_all();
    rst_n = 1'b0;
    mem_valid = 1'b0;
    ldw_valid = 1'b0;
    rd_valid = 1'b0;
    permit = '0;
    discard = '0;
    drain_req = 1'b0;
    err_clear = 1'b0;
    lane_rd_data_valid = '0;
    lane_report = '0;
    repeat (3) @(posedge clk);
    insns.delete();
    pending.delete();
    window.delete();
    for (int i = 0; i < WINDOW_DEPTH; i++) iid_owner[i] = -1;
    next_iid = 0;
    trap_wait = 0;
    resume_wait = 0;
    issue_stop = 1'b0;
    reports_seen = 0;
    traps_seen = 0;
    err_events = 0;
    store_dones = 0;
    bytes_stored = 0;
    first_store_cycle = 0;
    last_store_cycle = 0;
    max_reads = 0;
    max_writes = 0;
    bus_errors.delete();
    both_error_cycles = 0;
    cycle = 0;
    errors_before = u_mem.error_count;
    stall_queue = 0;
    stall_slots = 0;
    stall_grant = 0;
    stall_read = 0;
    ar_busy_cycles = 0;
    u_mem.clear_memory();
    u_mem.clear_error_ranges();
    u_tlb.clear_faults();
    ref_mem.delete();
    ref_alt.delete();
    touched.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Random register contents, the same in the lanes and in the reference
  task automatic init_registers();
    for (int r = 0; r < NUM_VREGS; r++) begin
      for (int b = 0; b < VLENB; b++) begin
        byte unsigned value;
        value = byte'($urandom);
        ref_reg[r][b] = value;
        set_byte(r, b, value);
      end
    end
  endtask

  task automatic start_test(input string name);
    test_name   = name;
    test_errors = 0;
    $display("test %s: start", name);
  endtask

  task automatic finish_test();
    if (test_errors == 0) begin
      passed++;
      if (known_reason.exists(test_name)) begin
        $display("test %s: pass, listed as a known failure that can now be removed", test_name);
      end else begin
        $display("test %s: pass", test_name);
      end
    end else if (known_reason.exists(test_name)) begin
      known_failed++;
      $display("test %s: KNOWN FAIL (%0d errors): %s", test_name, test_errors,
               known_reason[test_name]);
    end else begin
      failed++;
      $display("test %s: FAIL (%0d errors)", test_name, test_errors);
    end
  endtask

  // Run the pending to the end and compare the state with the reference
  task automatic run_and_check(input bit check_state = 1'b1);
    int unsigned waited;
    waited = 0;
    while ((pending.size() > 0 || window.size() > 0 || trap_wait != 0) && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end
    while (!lsu_idle && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (waited >= timeout_cycles) begin
      fail($sformatf(
           "timeout with %0d instructions left and %0d in the window", pending.size(), window.size()
           ));
      foreach (window[w]) begin
        insn_t h;
        h = insns[window[w]];
        $display(
            "  window %0d: iid %0d store %0d mode %0d nf %0d vm %0d base %h evl %0d vstart %0d reported %0d trapped %0d grants %0d/%0d granted %0d ldw_count %0d reads %0d/%0d done %0d",
            w, h.iid, h.spec.m.is_store, h.spec.m.mode, h.spec.m.nf, h.spec.m.vm, h.spec.m.base,
            h.spec.m.evl, h.spec.m.vstart, h.reported, h.trapped, h.next_grant, h.grants_total,
            h.granted, ldw_count[h.iid], h.next_read, h.reads_total, h.store_done);
      end
      $display("  ldw_valid %0d ldw_ready %0d rd_valid %0d rd_ready %0d, %0d reads and %0d writes outstanding",
               ldw_valid, ldw_ready, rd_valid, rd_ready, reads_out, writes_out);
      return;
    end
    if (!u_mem.idle()) fail("memory model still has requests");
    if (reads_out != 0 || writes_out != 0)
      fail($sformatf("%0d reads and %0d writes outstanding at the end", reads_out, writes_out));
    if (err_events != u_mem.error_count - errors_before) begin
      fail($sformatf(
           "%0d error events for %0d error responses", err_events, u_mem.error_count - errors_before
           ));
    end
    if (store_count != 0) fail($sformatf("store count %0d at the end", store_count));
    if (!check_state) return;
    foreach (touched[i]) begin
      if (ref_alt.exists(touched[i]) && ref_alt[touched[i]][u_mem.read_byte(touched[i])]) continue;
      if (u_mem.read_byte(touched[i]) != ref_mem[touched[i]]) begin
        fail($sformatf(
             "memory byte %h is %h, expected %h",
             touched[i],
             u_mem.read_byte(
                 touched[i]
             ),
             ref_mem[touched[i]]
             ));
        if (test_errors <= 3 && $test$plusargs("trace")) begin
          foreach (insns[n]) begin
            longint unsigned lo;
            longint unsigned hi;
            longint unsigned pa;
            void'(u_tlb.translate(insns[n].spec.m.base, 1'b1, pa));
            lo = pa + insns[n].spec.m.vstart * ebytes(insns[n].spec);
            hi = pa + insns[n].spec.m.evl * ebytes(insns[n].spec);
            if (touched[i] + 64 >= lo && touched[i] < hi + 64) begin
              $display(
                  "    insn %0d iid %0d %s mode %0d eew %0d vm %0d vd %0d base %h vstart %0d evl %0d state %0d trapped %0d",
                  n, insns[n].iid, insns[n].spec.m.is_store ? "store" : "load",
                  insns[n].spec.m.mode, ebytes(insns[n].spec), insns[n].spec.m.vm,
                  insns[n].spec.m.vd, insns[n].spec.m.base, insns[n].spec.m.vstart,
                  insns[n].spec.m.evl, insns[n].state, insns[n].trapped);
            end
          end
        end
      end
    end
    for (int r = 0; r < NUM_VREGS; r++) begin
      for (int b = 0; b < VLENB; b++) begin
        if (get_byte(r, b) != ref_reg[r][b]) begin
          fail($sformatf("v%0d byte %0d is %h, expected %h", r, b, get_byte(r, b), ref_reg[r][b]));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Instruction builders
  // ---------------------------------------------------------------------------

  // Registers keep one layout each, so loads need no reshuffle
  function automatic layout_e tag_of(input int unsigned r);
    /* verilator no_inline_task */
    if (r == 0) return LAYOUT_MASK;
    if (r < 8) return LAYOUT_E64;
    if (r < 16) return LAYOUT_E8;
    if (r < 24) return LAYOUT_E16;
    return LAYOUT_E32;
  endfunction

  function automatic spec_t make(input bit is_store, input mem_mode_e mode, input ew_e eew,
                                 input int unsigned vd, input int unsigned lmul,
                                 input longint unsigned base, input int unsigned vl,
                                 input int unsigned vstart = 0, input bit vm = 1'b1);
    /* verilator no_inline_task */
    spec_t s;
    s = '{default: '0};
    s.m.is_store = is_store;
    s.m.mode = mode;
    s.m.eew = eew;
    s.m.sew = eew;
    s.m.vm = vm;
    s.m.vd = vreg_t'(vd);
    s.m.base = base;
    s.m.data_layout = tag_of(vd);
    s.m.mask_layout = tag_of(0);
    s.m.index_layout = LAYOUT_E8;
    s.m.emul_log2 = 2'($clog2(lmul));
    s.lmul = lmul;
    s.fof = (mode == MEM_FOF);
    if (mode == MEM_WHOLE) begin
      s.m.nf  = 3'(lmul - 1);
      s.m.evl = vl_t'(lmul * VLENB >> int'(eew));
    end else if (mode == MEM_MASK) begin
      s.m.eew = EW8;
      s.m.evl = vl_t'((vl + 7) / 8);
    end else begin
      s.m.evl = vl_t'(vl);
    end
    s.m.vstart = vl_t'(vstart);
    return s;
  endfunction

  // Random instruction mix on a small region so that accesses collide
  function automatic spec_t random_insn(input int unsigned mix);
    spec_t s;
    bit is_store;
    int unsigned pick;
    int unsigned vd;
    int unsigned lmul;
    ew_e eew;
    mem_mode_e mode;
    longint unsigned base;
    int unsigned vl;
    int unsigned vlmax;
    int unsigned vstart;
    bit vm;
    is_store = $urandom_range(99) < 45;
    pick = $urandom_range(99);
    mode = MEM_UNIT;
    if (pick < 10) mode = MEM_WHOLE;
    else if (pick < 16) mode = MEM_MASK;
    else if (pick < 24 && !is_store) mode = MEM_FOF;
    lmul = 1 << $urandom_range(3);
    // Destination group and its width
    if (mode == MEM_MASK && !is_store) begin
      vd   = 0;
      lmul = 1;
      eew  = EW8;
    end else begin
      int unsigned group;
      group = 1 + $urandom_range(2);
      vd = group * 8 + (($urandom_range(7) / lmul) * lmul);
      if ($urandom_range(9) == 0 && lmul <= 4) begin
        vd = 4 + (lmul < 4 ? ($urandom_range(3) / lmul) * lmul : 0);
        if (lmul == 4) vd = 4;
      end
      eew = ew_e'(int'(tag_of(vd)));
      if (is_store && mode != MEM_WHOLE) eew = ew_e'($urandom_range(3));
    end
    if (mode == MEM_WHOLE) begin
      lmul = 1 << $urandom_range(3);
      vd   = (vd / lmul) * lmul;
      if (vd == 0) vd = lmul < 8 ? 8 : 8;
      if (!is_store) eew = ew_e'(int'(tag_of(vd)));
    end
    vlmax = lmul * VLENB >> int'(eew);
    if (mode == MEM_MASK) vlmax = VLEN;
    vl = $urandom_range(vlmax);
    if ($urandom_range(3) == 0) vl = vlmax;
    if (mode == MEM_MASK) vl = (vl / 32) * 32;
    vstart = 0;
    if ($urandom_range(9) == 0) vstart = $urandom_range(vl + 2);
    if (mode == MEM_MASK) vstart = (vstart / 32) * 32;
    vm = 1'b1;
    if ((mode == MEM_UNIT || mode == MEM_FOF) && $urandom_range(3) == 0 && vd != 0) vm = 1'b0;
    // Base: element aligned, often not block aligned, rarely misaligned
    base = RegionBase + $urandom_range(RegionPages * 4096 - 1);
    base = base & ~longint'((1 << int'(eew)) - 1);
    if (mode == MEM_MASK) base = base & ~longint'(3);
    if (mix > 0 && $urandom_range(49) == 0 && eew != EW8 && mode != MEM_MASK) base = base | 1;
    if (base + vlmax * (1 << int'(eew)) > RegionBase + RegionPages * 4096) begin
      base = RegionBase + $urandom_range(1023) * 4 & ~longint'((1 << int'(eew)) - 1);
    end
    s = make(is_store, mode, eew, vd, lmul, base, vl, vstart, vm);
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_basic();
    start_test("unit_stride_basic");
    reset_all();
    init_registers();
    for (int e = 0; e < 4; e++) begin
      for (int off = 0; off < 3; off++) begin
        longint unsigned base;
        int unsigned vd;
        base = RegionBase + 64'(off * 40 * (1 << e)) + 64'(e * 1024);
        vd   = (e == 3) ? 4 : 8 + 8 * e;
        if (e == 0) vd = 8;
        else if (e == 1) vd = 16;
        else if (e == 2) vd = 24;
        pending.push_back(make(1'b0, MEM_UNIT, ew_e'(e), vd, 2, base, 2 * VLENB >> e));
        pending.push_back(make(1'b1, MEM_UNIT, ew_e'(e), vd, 2, base + 64'h2000, 2 * VLENB >> e));
      end
    end
    run_and_check();
    finish_test();
  endtask

  // Stores of every width from registers of every layout, at unaligned bases
  task automatic test_store_layouts();
    start_test("store_layouts");
    reset_all();
    init_registers();
    for (int e = 0; e < 4; e++) begin
      for (int g = 0; g < 4; g++) begin
        int unsigned vd;
        vd = (g == 0) ? 4 : g * 8;
        pending.push_back(make(
                          1'b1,
                          MEM_UNIT,
                          ew_e'(e),
                          vd,
                          2,
                          RegionBase + 64'h1000 + 64'(e * 1024 + g * 256 + 6 * (1 << e)),
                          (2 * VLENB >> e) - 3
                          ));
      end
    end
    run_and_check();
    finish_test();
  endtask

  task automatic test_model_cases();
    // Same-block loads stay ordered when the memory reorders across IDs
    start_test("model_same_block_loads");
    reset_all();
    init_registers();
    u_mem.set_latency(5, 40);
    u_mem.set_reorder(1'b1);
    for (int i = 0; i < 8; i++) begin
      pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 1, RegionBase + 64'h40, 64));
      pending.push_back(make(1'b0, MEM_UNIT, EW16, 16, 1, RegionBase + 64'h50, 32));
    end
    run_and_check();
    finish_test();

    // A load after an overlapping store waits for its write response
    start_test("model_store_then_load");
    reset_all();
    init_registers();
    // Reads answer fast and store data comes slowly, so an early read would see old data
    u_mem.set_latency(1, 4);
    rd_stall_pct = 90;
    for (int i = 0; i < 6; i++) begin
      pending.push_back(
          make(1'b1, MEM_UNIT, EW32, 24 + (i % 2) * 4, 2, RegionBase + 64'h100 + 64'(i * 8), 32));
      pending.push_back(make(1'b0, MEM_UNIT, EW8, 8 + (i % 2) * 2, 2, RegionBase + 64'h100, 128));
    end
    run_and_check();
    rd_stall_pct = 0;
    finish_test();

    // A store after an overlapping load waits for the load's data
    start_test("model_load_then_store");
    reset_all();
    init_registers();
    u_mem.set_latency(30, 60);
    for (int i = 0; i < 6; i++) begin
      pending.push_back(make(1'b0, MEM_UNIT, EW16, 16 + (i % 4) * 2, 2, RegionBase + 64'h300, 64));
      pending.push_back(make(1'b1, MEM_UNIT, EW64, 4, 2, RegionBase + 64'h300 + 64'(i * 8), 16));
    end
    run_and_check();
    finish_test();

    // A discarded load's reads drain before their IDs are reused
    start_test("model_discard_drains_reads");
    reset_all();
    init_registers();
    // Dispatch discards late, so the younger loads have reads in flight when they go
    u_mem.set_latency(40, 80);
    u_tlb.set_latency(1);
    discard_delay = 12;
    u_tlb.set_fault((RegionBase >> 12) + 1, 1);
    pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 2, RegionBase + 64'hfc0, 128));
    for (int i = 0; i < 4; i++) begin
      pending.push_back(make(1'b0, MEM_UNIT, EW8, 16, 8, RegionBase + 64'h2000 + 64'(i * 512), 512
                        ));
    end
    pending.push_back(make(1'b0, MEM_UNIT, EW32, 24, 8, RegionBase + 64'h2100, 128));
    run_and_check();
    discard_delay = 1;
    finish_test();

    // More masked accesses than mask slots, so dispatch waits for a free slot
    start_test("mask_slots_full");
    reset_all();
    init_registers();
    u_mem.set_latency(30, 60);
    u_mem.set_reorder(1'b1);
    for (int i = 0; i < 12; i++) begin
      pending.push_back(make(i % 3 == 2, MEM_UNIT, ew_e'(i % 4), 8 + (i % 3) * 8, 2,
                             RegionBase + 64'h4000 + 64'(i * 128), 256 >> (i % 4), 0, 1'b0));
    end
    run_and_check();
    finish_test();

    // A fault-only-first load writes nothing at or past the element it trims vl to
    start_test("model_fof_stops_at_fault");
    reset_all();
    init_registers();
    u_mem.set_latency(5, 40);
    u_mem.set_reorder(1'b1);
    u_tlb.set_fault((RegionBase >> 12) + 1, 1);
    for (int e = 0; e < 4; e++) begin
      // Fault past element 0, at several elements and widths
      pending.push_back(make(1'b0, MEM_FOF, ew_e'(e), 8, 8,
                             RegionBase + 64'h1000 - 64'((e + 1) * 40), 200 >> e));
      // Fault at element 0 traps
      pending.push_back(make(1'b0, MEM_FOF, ew_e'(e), 16, 4, RegionBase + 64'h1000, 16));
      // Masked, with the trimmed element inactive
      pending.push_back(make(1'b0, MEM_FOF, ew_e'(e), 24, 4,
                             RegionBase + 64'h0fc0 + 64'(e * 8), 96 >> e, 0, 1'b0));
    end
    run_and_check();
    finish_test();
  endtask

  task automatic test_traps();
    start_test("traps_and_faults");
    reset_all();
    init_registers();
    // Page fault on the second page of a load and of a store
    u_tlb.set_fault((RegionBase >> 12) + 1, 1);
    u_tlb.set_fault((RegionBase >> 12) + 3, 2, 1'b1);
    pending.push_back(make(1'b0, MEM_UNIT, EW32, 24, 4, RegionBase + 64'h0f80, 128));
    pending.push_back(make(1'b1, MEM_UNIT, EW8, 8, 2, RegionBase + 64'h1fd0, 128));
    pending.push_back(make(1'b1, MEM_UNIT, EW16, 16, 2, RegionBase + 64'h3fe0, 64));
    // Misaligned load and store
    pending.push_back(make(1'b0, MEM_UNIT, EW32, 24, 1, RegionBase + 64'h0402, 8));
    pending.push_back(make(1'b1, MEM_UNIT, EW64, 4, 1, RegionBase + 64'h0404, 8));
    // Fault-only-first past element 0 and at element 0
    u_tlb.set_fault((RegionBase >> 12) + 2, 1);
    pending.push_back(make(1'b0, MEM_FOF, EW16, 16, 2, RegionBase + 64'h1f80, 64));
    pending.push_back(make(1'b0, MEM_FOF, EW16, 18, 2, RegionBase + 64'h2000, 64));
    // vstart at or past evl, and vl = 0
    pending.push_back(make(1'b0, MEM_UNIT, EW8, 10, 1, RegionBase + 64'h800, 16, 20));
    pending.push_back(make(1'b1, MEM_UNIT, EW8, 10, 1, RegionBase + 64'h800, 0));
    pending.push_back(make(1'b0, MEM_UNIT, EW8, 12, 2, RegionBase + 64'h810, 100, 37));
    run_and_check();
    finish_test();

    // Masked access whose faulting page holds only inactive elements
    start_test("masked_fault_skip");
    reset_all();
    init_registers();
    for (int b = 0; b < VLENB; b++) begin
      ref_reg[0][b] = (b < 4) ? 8'hff : 8'h00;
      set_byte(0, b, ref_reg[0][b]);
    end
    u_tlb.set_fault((RegionBase >> 12) + 1, 1);
    pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 2, RegionBase + 64'h0ff0, 100, 0, 1'b0));
    pending.push_back(make(1'b1, MEM_UNIT, EW8, 10, 2, RegionBase + 64'h0fe8, 100, 0, 1'b0));
    // Misaligned accesses whose elements are all inactive touch nothing and report clean
    pending.push_back(make(1'b0, MEM_UNIT, EW16, 16, 8, RegionBase + 64'h0a1, 50, 40, 1'b0));
    pending.push_back(make(1'b1, MEM_UNIT, EW32, 24, 8, RegionBase + 64'h0a2, 60, 40, 1'b0));
    run_and_check();
    finish_test();
  endtask

  // Mask loads that dispatch sends in the e8 layout because a boundary splits a lane byte
  task automatic test_mask_load_bytes();
    start_test("mask_load_bytes");
    reset_all();
    init_registers();
    u_mem.set_latency(1, 20);
    u_mem.add_error_range(physical(RegionBase + 64'h0540), physical(RegionBase + 64'h0540), 2'b10);

    // Tail, prestart and error boundaries inside one lane byte of the mask layout
    pending.push_back(make(1'b0, MEM_MASK, EW8, 9, 1, RegionBase + 64'h0100, 20));
    pending.push_back(make(1'b0, MEM_MASK, EW8, 10, 1, RegionBase + 64'h0204, 200, 5));
    pending.push_back(make(1'b0, MEM_MASK, EW8, 11, 1, RegionBase + 64'h053e, 77, 1));
    pending.push_back(make(1'b0, MEM_MASK, EW8, 12, 1, RegionBase + 64'h051f, 512));

    // Page fault after three bytes, then the resumed load
    u_tlb.set_fault((RegionBase >> 12) + 1, 1);
    pending.push_back(make(1'b0, MEM_MASK, EW8, 13, 1, RegionBase + 64'h0ffd, 90));
    run_and_check();
    finish_test();
  endtask

  task automatic test_axi_errors();
    start_test("axi_errors");
    reset_all();
    init_registers();
    u_mem.set_latency(1, 20);
    u_mem.add_error_range(physical(RegionBase + 64'h0120), physical(RegionBase + 64'h0120), 2'b10);
    u_mem.add_error_range(physical(RegionBase + 64'h2200), physical(RegionBase + 64'h223f), 2'b11);
    pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 1, RegionBase + 64'h0100, 64));
    pending.push_back(make(1'b1, MEM_UNIT, EW32, 24, 1, RegionBase + 64'h2200, 16));
    pending.push_back(make(1'b0, MEM_UNIT, EW16, 16, 2, RegionBase + 64'h0110, 64));
    pending.push_back(make(1'b1, MEM_UNIT, EW8, 10, 2, RegionBase + 64'h21f0, 128));
    run_and_check();
    if (!err_irq || !err_record.valid) fail("error interrupt not raised");
    if (!err_record.overflow) fail("later errors did not set the overflow bit");
    if ((longint'(err_record.addr) & ~longint'(31)) != physical(
            RegionBase + 64'h0120
        ) && (longint'(err_record.addr) & ~longint'(31)) != physical(
            RegionBase + 64'h2200
        ) && (longint'(err_record.addr) & ~longint'(31)) != physical(
            RegionBase + 64'h2220
        )) begin
      fail($sformatf("error address %h is not an error block", err_record.addr));
    end
    @(negedge clk);
    err_clear = 1'b1;
    @(negedge clk);
    err_clear = 1'b0;
    @(negedge clk);
    if (err_irq) fail("error interrupt still high after the clear");
    finish_test();
  endtask

  task automatic test_drain();
    start_test("drain_handshake");
    reset_all();
    init_registers();
    u_mem.set_latency(20, 30);
    for (int i = 0; i < 4; i++) begin
      pending.push_back(make(1'b1, MEM_UNIT, EW32, 24, 2, RegionBase + 64'(i * 256), 32));
    end
    repeat (20) @(posedge clk);
    @(negedge clk);
    drain_req = 1'b1;
    if (store_count == 0) fail("store count is zero with stores in flight");
    begin
      int unsigned waited;
      waited = 0;
      while (!drain_ack && waited < 2000) begin
        @(posedge clk);
        waited++;
        if (drain_ack && !lsu_idle) fail("drain acknowledged while busy");
      end
      if (!drain_ack) fail("drain never acknowledged");
    end
    @(negedge clk);
    drain_req = 1'b0;
    run_and_check();
    finish_test();
  endtask

  // Wait for the drain acknowledge with the request held
  task automatic wait_drain_ack(input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while (!drain_ack && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!drain_ack) fail(what);
  endtask

  // Check that a load or store in dispatch holds off the drain and that a store is counted
  task automatic test_drain_dispatch();
    start_test("drain_dispatch");
    reset_all();
    init_registers();
    u_mem.set_fixed_latency(20);
    dispatch_delay = 3;
    @(negedge clk);
    drain_req = 1'b1;
    wait_drain_ack(10, "idle block did not acknowledge the drain");

    for (int n = 0; n < 4; n++) begin
      int index;
      int unsigned waited;
      bit is_store;
      string kind;
      is_store = (n % 2 == 0);
      kind = is_store ? "store" : "load";
      index = insns.size();
      if (is_store) begin
        pending.push_back(make(1'b1, MEM_UNIT, EW32, 24, 2, RegionBase + 64'h0400 + 64'(n * 256), 32
                          ));
      end else begin
        pending.push_back(make(1'b0, MEM_UNIT, EW16, 16, 2, RegionBase + 64'h0800 + 64'(n * 256), 64
                          ));
      end

      // Find the cycle of the issue handshake, in which the acknowledge may still be high
      while (insns.size() == index) @(negedge clk);
      $display("  %s accepted in cycle %0d with drain_ack %0d", kind, insns[index].accept_cycle,
               drain_ack);

      // Check every later cycle up to the end of the instruction
      waited = 0;
      forever begin
        @(negedge clk);
        waited++;
        if (insns[index].state == ST_RETIRED && reads_out == 0 && writes_out == 0) break;
        if (drain_ack) begin
          fail($sformatf("drain acknowledged %0d cycles after the %s was accepted", waited, kind));
        end
        if (is_store && store_count == 0) begin
          fail($sformatf("store count is zero %0d cycles after the store was accepted", waited));
        end
        if (waited > 2000) begin
          fail("instruction did not finish");
          break;
        end
      end
      $display("  finished after %0d cycles", waited);
      wait_drain_ack(20, "drain not acknowledged again after the instruction finished");
      if (store_count != 0) fail($sformatf("store count %0d with the block drained", store_count));
    end

    drain_req = 1'b0;
    dispatch_delay = 0;
    run_and_check();
    finish_test();
  endtask

  // Errors the record must reflect after a clear in cycle first_cycle, up to last_cycle
  function automatic void expect_record(input longint unsigned first_cycle,
                                        input longint unsigned last_cycle,
                                        output int unsigned count, output bus_error_t first);
    count = 0;
    first = '{0, 1'b0, 2'b00, 0};
    foreach (bus_errors[i]) begin
      if (bus_errors[i].cycle + 1 >= first_cycle && bus_errors[i].cycle <= last_cycle) begin
        if (count == 0) first = bus_errors[i];
        count++;
      end
    end
  endfunction

  // Tag of the instruction that touches a block
  function automatic int tag_of_block(input longint unsigned block_addr, input bit is_write);
    foreach (insns[n]) begin
      spec_t s;
      s = insns[n].spec;
      if (s.m.is_store != is_write) continue;
      for (int unsigned i = s.m.vstart; i < s.m.evl; i++) begin
        if ((physical(s.m.base + 64'(i * ebytes(s))) & ~longint'(31)) == block_addr) begin
          return int'(s.m.tag);
        end
      end
    end
    return -1;
  endfunction

  task automatic check_record(input longint unsigned first_cycle, input longint unsigned last_cycle,
                              input string when);
    int unsigned count;
    bus_error_t  first;
    expect_record(first_cycle, last_cycle, count, first);
    if (err_record.valid != (count != 0) || err_irq != (count != 0)) begin
      fail($sformatf("%s: record valid %0d, expected %0d", when, err_record.valid, count != 0));
      return;
    end
    if (count == 0) return;
    if (err_record.overflow != (count > 1)) begin
      fail($sformatf("%s: overflow %0d after %0d errors", when, err_record.overflow, count));
    end
    if (err_record.is_write != first.is_write || err_record.resp != first.resp
        || longint'(err_record.addr) != first.addr) begin
      fail($sformatf(
           "%s: record holds %s %0d at %h, expected %s %0d at %h from cycle %0d",
           when,
           err_record.is_write ? "write" : "read",
           err_record.resp,
           err_record.addr,
           first.is_write ? "write" : "read",
           first.resp,
           first.addr,
           first.cycle
           ));
    end
    if (int'(err_record.tag) != tag_of_block(first.addr, first.is_write)) begin
      fail($sformatf(
           "%s: record tag %0d, expected %0d",
           when,
           err_record.tag,
           tag_of_block(
               first.addr, first.is_write
           )
           ));
    end
  endtask

  // Read and write errors in the same cycles, with a clear in the middle
  task automatic test_error_burst();
    longint unsigned clear_cycle;
    int unsigned waited;
    start_test("axi_error_burst");
    reset_all();
    init_registers();
    u_mem.set_fixed_latency(30);
    u_mem.add_error_range(physical(RegionBase), physical(RegionBase + 64'h0fff), 2'b10);
    u_mem.add_error_range(physical(RegionBase + 64'h2000), physical(RegionBase + 64'h2fff), 2'b11);

    // Single-beat stores between long loads, so that B and R errors keep arriving together
    for (int i = 0; i < 4; i++) begin
      pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 8, RegionBase + 64'(i * 512), 512));
      for (int j = 0; j < 3; j++) begin
        pending.push_back(
            make(1'b1, MEM_UNIT, EW32, 24 + j, 1, RegionBase + 64'h2000 + 64'((i * 3 + j) * 32), 8
            ));
      end
    end

    // Clear the record once several cycles have carried both errors
    waited = 0;
    while (both_error_cycles < 3 && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (both_error_cycles < 3) fail("read and write errors never arrived in the same cycle");
    clear_cycle = bus_cycle;
    check_record(0, clear_cycle - 2, "before the clear");
    err_clear = 1'b1;
    @(negedge clk);
    err_clear = 1'b0;

    run_and_check();
    $display("  %0d error responses, %0d cycles with both a read and a write error",
             bus_errors.size(), both_error_cycles);
    if (both_error_cycles < 6) begin
      fail($sformatf("only %0d cycles with both errors", both_error_cycles));
    end
    check_record(clear_cycle, bus_cycle, "after the clear");
    @(negedge clk);
    err_clear = 1'b1;
    @(negedge clk);
    err_clear = 1'b0;
    @(negedge clk);
    if (err_irq || err_record.valid) fail("error record still valid after the last clear");
    finish_test();
  endtask

  task automatic test_random(input string name, input int unsigned count, input int unsigned seed,
                             input bit stress);
    start_test(name);
    reset_all();
    seed = seed + seed_offset;
    void'($urandom(seed));
    u_mem.set_seed(seed);
    u_tlb.set_seed(seed + 1);
    init_registers();
    if (stress) begin
      u_mem.set_latency(1, 50);
      u_mem.set_backpressure(30, 30, 30, 20, 20);
      u_mem.set_reorder(1'b1);
      u_tlb.set_latency(1 + seed % 4);
      u_tlb.set_backpressure(20);
      rd_stall_pct = 20;
      grant_stall_pct = 20;
      lane_latency_max = 4;
      u_mem.add_error_range(physical(RegionBase + 64'h1040), physical(RegionBase + 64'h105f),
                            2'b10);
      u_tlb.set_fault((RegionBase >> 12) + 2, 1);
      u_tlb.set_fault((RegionBase >> 12) + 3, 2, 1'b1);
    end
    for (int i = 0; i < count; i++) pending.push_back(random_insn(stress));
    run_and_check();
    $display(
        "  %0d instructions, %0d traps, %0d error responses, peak %0d reads and %0d writes outstanding",
        insns.size(), traps_seen, u_mem.error_count - errors_before, max_reads, max_writes);
    rd_stall_pct = 0;
    grant_stall_pct = 0;
    lane_latency_max = 3;
    finish_test();
  endtask

  task automatic test_reset_mid_traffic();
    start_test("reset_mid_traffic");
    reset_all();
    init_registers();
    u_mem.set_latency(10, 40);
    for (int i = 0; i < 40; i++) pending.push_back(random_insn(0));
    repeat (300) @(posedge clk);
    // Reset everything in mid-traffic, then check that the units come back clean
    rst_n = 1'b0;
    @(posedge clk);
    if (mem_ready || rd_ready || ldw_ready) fail("a port is ready in reset");
    reset_all();
    // An access in the first cycle after reset must wait
    if (mem_ready || rd_ready || ldw_ready) fail("a port is ready in the first cycle after reset");
    @(negedge clk);
    if (!mem_ready) fail("instruction port not ready one cycle after reset");
    init_registers();
    for (int i = 0; i < 20; i++) pending.push_back(random_insn(0));
    run_and_check();
    finish_test();
  endtask

  // LMUL=8 vle32/vse32 copy at a fixed 30-cycle latency
  task automatic test_copy_rate();
    real rate;
    start_test("copy_rate");
    reset_all();
    init_registers();
    u_mem.set_fixed_latency(30);
    u_tlb.set_latency(2);
    for (int i = 0; i < 64; i++) begin
      pending.push_back(make(1'b0, MEM_UNIT, EW32, 24, 8, RegionBase + 64'(i * 512), 128));
      pending.push_back(make(
                        1'b1, MEM_UNIT, EW32, 24, 8, RegionBase + 64'h10_0000 + 64'(i * 512), 128));
    end
    run_and_check();
    rate = real'(bytes_stored) / real'(last_store_cycle - first_store_cycle + 1) / 32.0;
    $display("  copy rate: %0d bytes in %0d cycles, %.1f%% of 32 bytes per cycle (target 80%%)",
             bytes_stored, last_store_cycle - first_store_cycle + 1, rate * 100.0);
    $display(
        "  stalls: queue full %0d, 32 reads outstanding %0d, grant waits %0d, read waits %0d, read requests %0d",
        stall_queue, stall_slots, stall_grant, stall_read, ar_busy_cycles);
    if (rate < 0.80) fail($sformatf("copy rate %.3f below 0.80", rate));
    finish_test();
  endtask

  // Stop at the first failure under +stop_on_fail
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(posedge clk) begin
    if (stop_on_fail && ((test_errors != 0 && !known_reason.exists(test_name)) || failed != 0)) begin
      $display("test %s: FAIL (%0d errors)", test_name, test_errors);
      $display("%0d passed, %0d failed", passed, failed + (test_errors != 0 ? 1 : 0));
      $fatal(1, "spw_lsu_tb: stopped at the first failure");
    end
  end

  // Stores discarded with their data already buffered, followed by enough stores to reuse every
  // queue entry. Dispatch discards late, so the younger stores read their data before they go.
  task automatic test_discarded_store_data();
    longint unsigned seeds[4] = '{64'h2545_f491_4f6c_dd1d, 64'd1, 64'd2, 64'd3};
    foreach (seeds[run]) begin
      start_test($sformatf("discarded_store_data_%0d", run));
      reset_all();
      init_registers();
      u_mem.set_seed(seeds[run]);
      u_mem.set_latency(1, 12);
      u_mem.set_backpressure(0, 0, 0, 0, 0);
      u_mem.set_reorder(1'b1);
      u_tlb.set_seed(seeds[run] + 1);
      u_tlb.set_latency(1);
      u_tlb.set_backpressure(20);
      discard_delay = 12;
      u_tlb.set_fault((RegionBase >> 12) + 1, 1);
      pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 2, RegionBase + 64'hfc0, 128));
      for (int i = 0; i < 24; i++) begin
        pending.push_back(
            make(1'b1, MEM_UNIT, EW8, 16 + 2 * (i % 8), 2, RegionBase + 64'h2000 + 64'(i * 128), 128
            ));
      end
      run_and_check();
      discard_delay = 1;
      u_tlb.set_backpressure(0);
      finish_test();
    end
  endtask

  // Masked accesses whose faulting page holds only inactive elements. Element groups that straddle
  // the page boundary take one block from a sent read slot and one from a skip slot.
  task automatic test_masked_skip_pages();
    for (int run = 0; run < 2; run++) begin
      start_test($sformatf("masked_skip_pages_%0d", run));
      reset_all();
      init_registers();
      u_mem.set_latency(1, 16);
      u_mem.set_reorder(1'b1);

      // Select elements 0 to 3, or elements 16 and up
      for (int b = 0; b < VLENB; b++) begin
        if (run == 0) ref_reg[0][b] = (b == 0) ? 8'h0f : 8'h00;
        else ref_reg[0][b] = (b < 2) ? 8'h00 : 8'hff;
        set_byte(0, b, ref_reg[0][b]);
      end

      // Fault the second page, then the first
      if (run == 0) begin
        u_tlb.set_fault((RegionBase >> 12) + 1, 1);
        pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 2, RegionBase + 64'h0ff0, 100, 0, 1'b0));
        pending.push_back(make(1'b0, MEM_UNIT, EW16, 16, 2, RegionBase + 64'h0ff4, 40, 0, 1'b0));
        pending.push_back(make(1'b1, MEM_UNIT, EW32, 24, 2, RegionBase + 64'h0fe8, 30, 0, 1'b0));
        pending.push_back(make(1'b0, MEM_UNIT, EW8, 12, 2, RegionBase + 64'h0fe0, 64, 0, 1'b0));
      end else begin
        u_tlb.set_fault(RegionBase >> 12, 1);
        pending.push_back(make(1'b0, MEM_UNIT, EW8, 8, 2, RegionBase + 64'h0ff0, 100, 0, 1'b0));
        pending.push_back(make(1'b0, MEM_UNIT, EW16, 16, 2, RegionBase + 64'h0fe8, 50, 0, 1'b0));
        pending.push_back(make(1'b1, MEM_UNIT, EW32, 24, 4, RegionBase + 64'h0fc8, 40, 0, 1'b0));
        pending.push_back(make(1'b0, MEM_UNIT, EW8, 12, 2, RegionBase + 64'h0ff0, 100, 0, 1'b0));
      end
      run_and_check();
      finish_test();
    end
  endtask

  string only = "";
  string only_test = "";
  int unsigned seed_offset = 0;

  // A group runs under +only=<group>, or under +test=<name> when it holds that case
  function automatic bit selected(input string name, input string first_case = "");
    if (only_test != "") return only_test == name || only_test == first_case;
    return only == "" || only == name;
  endfunction

  function automatic bit wanted(input string name);
    if (only_test != "") return only_test == name;
    if (only != "" && only != "elem") return 1'b0;
    if (known_stops.exists(name)) begin
      known_failed++;
      $display("test %s: KNOWN FAIL, not run because it stops the simulation: %s", name,
               known_reason[name]);
      return 1'b0;
    end
    return 1'b1;
  endfunction

`include "spw_lsu_elem_cases.svh"

  initial begin
    $display("spw_lsu_tb: load-store unit and trap control");
    void'($value$plusargs("only=%s", only));
    void'($value$plusargs("test=%s", only_test));
    void'($value$plusargs("show_errors=%d", show_errors));
    list_known();
    void'($value$plusargs("seed_offset=%d", seed_offset));
    for (int i = 0; i < NUM_VREGS; i++) reg_tag[i] = tag_of(i);
    if (selected("basic", "unit_stride_basic")) test_basic();
    if (selected("layouts", "store_layouts")) test_store_layouts();
    if (selected("model")) test_model_cases();
    if (selected("traps", "traps_and_faults")) test_traps();
    if (selected("errors", "axi_errors")) test_axi_errors();
    if (selected("mask_bytes", "mask_load_bytes")) test_mask_load_bytes();
    if (selected("drain", "drain_handshake")) test_drain();
    if (selected("drain_dispatch")) test_drain_dispatch();
    if (selected("error_burst", "axi_error_burst")) test_error_burst();
    if (selected("random", "random_gentle")) test_random("random_gentle", 300, 11, 1'b0);
    if (selected("random", "random_stress_a")) test_random("random_stress_a", 300, 23, 1'b1);
    if (selected("random", "random_stress_b")) test_random("random_stress_b", 300, 37, 1'b1);
    if (selected("reset", "reset_mid_traffic")) test_reset_mid_traffic();
    if (selected("rate", "copy_rate")) test_copy_rate();
    if (selected("discarded_store_data")) test_discarded_store_data();
    if (selected("masked_skip_pages")) test_masked_skip_pages();
    run_elem_cases();
    if (only_test != "" && passed + failed + known_failed == 0) begin
      $fatal(1, "spw_lsu_tb: no case is named %s", only_test);
    end
    $display("%0d passed, %0d failed, %0d known failures", passed, failed, known_failed);
    if (failed != 0) $fatal(1, "spw_lsu_tb: failures");
    $finish;
  end

endmodule
