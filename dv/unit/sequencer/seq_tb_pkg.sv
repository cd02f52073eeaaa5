// Sequencer testbench model

package seq_tb_pkg;

  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;

  localparam int TbWords = NUM_WORDS;
  localparam int TbLanes = NUM_LANES;
  localparam int NoWriter = -1;
  localparam int NumPorts = NUM_PORTS;
  localparam int QueueDepth = LANE_QUEUE_DEPTH;

  // Expected lane micro-op
  typedef struct {
    int eg;
    int vd_word;
    int vs1_word;
    int vs2_word;
    int src_part;
    bit rd_vs1;
    bit rd_vs2;
    bit rd_vd;
    bit mask_first;
    bit mask_last;
    bit masked;
    bit init;
    int acc_writes;
  } exp_uop_t;

  // Expected register read of the LSU
  typedef struct {
    lsu_rd_kind_e kind;
    int eg;
    int word;
  } exp_read_t;

  // One instruction of a test program
  class tb_insn;
    int seq;
    int iid;
    vinsn_t v;
    string name;

    bit sent;
    bit permitted;
    bit discarded;
    bit completed;
    bit freed;
    bit store_done_sent;
    bit store_cut;

    exp_uop_t uops[$];
    int uop_next;
    int grants[$];
    int grant_egs[$];
    int grant_next;
    int ldw_avail;
    exp_read_t reads[$];
    int read_next;
    logic [TbWords-1:0] read_words;
    logic [TbWords-1:0] write_words;
    int xlane_words[$];

    int writes_left;
    int data_reads_left;
    int acc_count[NUM_LANES][2];
    logic [4:0] fflags;
    bit vxsat;
    int first_issue_cycle;
    int last_write_cycle;
    int complete_cycle;

    function new(int seq_number, vinsn_t insn, string label);
      seq = seq_number;
      v = insn;
      name = label;
      iid = -1;
      {sent, permitted, discarded, completed, freed, store_done_sent, store_cut} = '0;
      uop_next = 0;
      grant_next = 0;
      ldw_avail = 0;
      read_next = 0;
      writes_left = 0;
      data_reads_left = 0;
      fflags = '0;
      vxsat = 1'b0;
      first_issue_cycle = -1;
      last_write_cycle = -1;
      complete_cycle = -1;
      foreach (acc_count[l, w]) acc_count[l][w] = 0;
      expand();
    endfunction

    // Element shift of the micro-op EG space
    function int uop_shift();
      if (v.mask_dst && v.vs2.valid && v.vs2.mask_layout) return 8;
      if (v.mask_dst) return 5 - int'(v.sew);
      return 5 - int'(v.vd.eew);
    endfunction

    function int group_words(vopnd_t opnd);
      return 2 * (1 << opnd.emul_log2);
    endfunction

    function void add_group(ref logic [TbWords-1:0] mask, input vopnd_t opnd);
      if (!opnd.valid) return;
      for (int w = 0; w < group_words(opnd); w++) mask[2*int'(opnd.base)+w] = 1'b1;
    endfunction

    // Lane micro-ops of an element-wise instruction
    function void expand_lane(bit empty);
      int first;
      int last;
      int shift;
      shift = uop_shift();
      if (!empty) begin
        first = int'(v.vstart) >> shift;
        last  = (int'(v.evl) - 1) >> shift;
        for (int g = first; g <= last; g++) begin
          exp_uop_t u;
          int mw;
          int mw_prev;
          int mw_next;
          bit logical;
          logical = v.vs2.valid && v.vs2.mask_layout;
          mw = logical ? g : (g >> (3 + int'(v.sew)));
          mw_prev = logical ? g - 1 : ((g - 1) >> (3 + int'(v.sew)));
          mw_next = logical ? g + 1 : ((g + 1) >> (3 + int'(v.sew)));
          u.eg = g;
          u.vd_word = 2 * int'(v.vd.base) + (v.mask_dst ? mw : g);
          u.vs1_word = 2 * int'(v.vs1.base) + (v.wide_dst ? g / 2 : g);
          if (v.narrow) u.vs2_word = 2 * int'(v.vs2.base) + 2 * g;
          else if (v.ext_ratio != 0) u.vs2_word = 2 * int'(v.vs2.base) + (g >> v.ext_ratio);
          else if (v.wide_dst && !v.wide_vs2) u.vs2_word = 2 * int'(v.vs2.base) + g / 2;
          else u.vs2_word = 2 * int'(v.vs2.base) + g;
          if (v.ext_ratio != 0) u.src_part = g % (1 << v.ext_ratio);
          else if (v.wide_dst) u.src_part = g % 2;
          else u.src_part = 0;
          u.rd_vs1 = v.vs1.valid && !v.scalar_op;
          u.rd_vs2 = v.vs2.valid;
          u.mask_first = v.mask_dst && (g == first || mw != mw_prev);
          u.mask_last = v.mask_dst && (g == last || mw != mw_next);
          u.rd_vd = v.vd_is_src || u.mask_first;
          u.masked = !v.vm;
          uops.push_back(u);
          write_words[u.vd_word] = 1'b1;
          if (u.rd_vs1) read_words[u.vs1_word] = 1'b1;
          if (u.rd_vs2) read_words[u.vs2_word] = 1'b1;
          if (u.rd_vs2 && v.narrow) read_words[u.vs2_word+1] = 1'b1;
          if (!v.vm) read_words[1:0] = 2'b11;
        end
      end
      writes_left = uops.size() * TbLanes;
    endfunction

    // Two start micro-ops fill both accumulator words, then fold step g updates word g mod 2
    function void expand_fold(bit empty);
      int last;
      int acc;
      if (!empty) begin
        acc  = 2 * int'(v.vd.base);
        last = (int'(v.evl) - 1) >> uop_shift();
        for (int j = -2; j <= last; j++) begin
          exp_uop_t u;
          int g;
          u = '{default: 0};
          u.init = (j < 0);
          g = u.init ? j + 2 : j;
          u.eg = g;
          u.vd_word = acc + g % 2;
          u.masked = !u.init && !v.vm;
          u.rd_vs1 = !u.init;
          u.rd_vs2 = !u.init;
          u.acc_writes = u.init ? 0 : g / 2 + 1;
          if (v.wide_dst) begin
            u.vs1_word = 2 * int'(v.vs1.base) + g / 2;
            u.vs2_word = acc + g % 2;
            u.src_part = u.init ? 0 : g % 2;
            if (!u.init) read_words[u.vs1_word] = 1'b1;
          end else begin
            u.vs1_word = acc + g % 2;
            u.vs2_word = 2 * int'(v.vs2.base) + g;
            if (!u.init) read_words[u.vs2_word] = 1'b1;
          end
          if (u.masked) read_words[1:0] = 2'b11;
          write_words[u.vd_word] = 1'b1;
          uops.push_back(u);
        end
      end
      writes_left = uops.size() * TbLanes;
    endfunction

    // Work out every micro-op, grant, read and written word
    function void expand();
      int first;
      int last;
      int shift;
      bit empty;
      read_words = '0;
      write_words = '0;
      empty = (int'(v.vstart) >= int'(v.evl));
      unique case (v.unit)
        UNIT_FPU, UNIT_INT: begin
          if (v.fold) expand_fold(empty);
          else expand_lane(empty);
        end
        UNIT_FMA: expand_lane(empty);
        UNIT_LOAD, UNIT_STORE: begin
          shift = 5 - int'(v.vd.eew);
          if (!empty) begin
            first = int'(v.vstart) >> shift;
            last  = (int'(v.evl) - 1) >> shift;
            if (!v.vm) begin
              reads.push_back('{LSU_RD_MASK, 0, 0});
              reads.push_back('{LSU_RD_MASK, 1, 1});
            end
            if (v.vs2.valid) begin
              int index_shift;
              index_shift = 5 - int'(v.vs2.eew);
              for (
                  int g = int'(v.vstart) >> index_shift; g <= (int'(v.evl) - 1) >> index_shift; g++
              ) begin
                reads.push_back('{LSU_RD_INDEX, g, 2 * int'(v.vs2.base) + g});
              end
            end
            // EG j of every field, then EG j + 1, with field f starting f * EMUL registers
            // after vd and eg counted in words from vd
            for (int g = first; g <= last; g++) begin
              for (int f = 0; f <= int'(v.nf); f++) begin
                int eg;
                int word;
                eg   = f * (2 << v.vd.emul_log2) + g;
                word = 2 * int'(v.vd.base) + eg;
                if (v.unit == UNIT_LOAD) begin
                  grants.push_back(word);
                  grant_egs.push_back(eg);
                  write_words[word] = 1'b1;
                end else begin
                  reads.push_back('{LSU_RD_DATA, eg, word});
                end
              end
            end
          end
          writes_left = grants.size() * TbLanes;
          data_reads_left = 0;
          foreach (reads[r]) begin
            if (reads[r].kind == LSU_RD_DATA) data_reads_left += TbLanes;
          end
        end
        UNIT_XLANE: begin
          if (!v.scalar_op) add_group(read_words, v.vs1);
          add_group(read_words, v.vs2);
          if (v.vd_is_src) add_group(read_words, v.vd);
          if (!v.vm) read_words[1:0] = 2'b11;
          add_group(write_words, v.vd);
          if (v.vd.valid) begin
            for (int w = 0; w < group_words(v.vd); w++)
            xlane_words.push_back(2 * int'(v.vd.base) + w);
          end
          writes_left = xlane_words.size() * TbLanes;
        end
        default:  writes_left = 0;
      endcase
    endfunction
  endclass

  // Test knobs
  typedef struct {
    int read_jitter;
    int write_jitter;
    int fma_read_delay;
    int fpu_write_delay;
    int permit_pct;
    int discard_per_mille;
    int lsu_ready_pct;
    int xln_ready_pct;
    int issue_pct;
    int store_cut_pct;
    int ldw_count_pct;
    int timeout;
    int abandon_after;
  } knobs_t;

  // Work item of one lane port
  typedef struct {
    int insn;
    int rd_words[6];
    int num_rd;
    int wr_word;
    bit rd_event;
    bit wr_event;
    bit data_read;
    int ready;
    int due;
    logic [4:0] fflags;
    bit vxsat;
    int acc_word;
    int acc_writes;
  } lane_item_t;

  typedef struct {
    int cycle;
    int insn;
  } timed_t;


  // Lane, load-store, permute and dispatch models around the sequencer
  class seq_model;
    // Values driven into the sequencer
    logic drv_insn_valid;
    vinsn_t drv_insn;
    iid_mask_t drv_permit;
    iid_mask_t drv_discard;
    logic drv_ldw_ready;
    ldw_count_t [WINDOW_DEPTH-1:0] drv_ldw_count;
    logic drv_lsu_rd_ready;
    logic drv_store_done_valid;
    iid_t drv_store_done_iid;
    logic drv_xln_ready;
    logic drv_xln_done_valid;
    iid_t drv_xln_done_iid;
    logic [EG_IDX_W:0] drv_xln_done_words;
    logic [4:0] drv_xln_done_fflags;

    // Testbench state
    knobs_t knobs;
    tb_insn prog[$];
    int outstanding[$];
    int iid_owner[WINDOW_DEPTH];
    int zombie_owner[WINDOW_DEPTH];
    int next_send;
    int next_iid;
    int cyc;
    int errors;

    int version[NUM_LANES][TbWords];
    int write_cycle[int];
    int read_cycle[int];
    lane_item_t read_queue[NUM_LANES][NumPorts][$];
    lane_item_t write_queue[NUM_LANES][NumPorts][$];
    int last_due[NUM_LANES][NumPorts];
    lane_report_t [NUM_LANES-1:0] report_pending;
    lane_report_t [NUM_LANES-1:0] drv_lane_report;
    timed_t store_done_queue[$];
    int trace_iid = -1;
    int fma_uops;
    int fma_first_cycle;
    int fma_last_cycle;
    bit xln_busy;
    int xln_active;
    int xln_done_at;
    int mask_insn;


    function int rand_range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'($urandom % unsigned'(hi - lo + 1));
    endfunction

    function bit chance(int pct);
      return int'($urandom % 100) < pct;
    endfunction

    task fail(string msg);
      errors++;
      if (errors <= 12) $display("  ERROR at cycle %0d: %s", cyc, msg);
    endtask

    // Youngest older writer of a word that is still in the program
    function int expected_writer(int idx, int word);
      for (int j = idx - 1; j >= 0; j--) begin
        if (!prog[j].discarded && prog[j].write_words[word]) return j;
      end
      return NoWriter;
    endfunction

    // Check every lane's copy of a word for an instruction that reads it
    task check_read(int lane, int idx, int word, string what);
      int want;
      if (prog[idx].discarded) return;
      want = expected_writer(idx, word);
      if (want != NoWriter && prog[want].v.fold && prog[want].writes_left != 0) begin
        fail($sformatf(
             "%s #%0d (%s) read word %0d before fold #%0d finished",
             what,
             idx,
             prog[idx].name,
             word,
             want
             ));
      end
      if (version[lane][word] != want) begin
        fail($sformatf(
             "%s #%0d (%s) lane %0d read word %0d from #%0d, expected #%0d",
             what,
             idx,
             prog[idx].name,
             lane,
             word,
             version[lane][word],
             want
             ));
      end
      if (!read_cycle.exists(idx) || read_cycle[idx] < cyc) read_cycle[idx] = cyc;
    endtask

    task do_write(int lane, int idx, int word, string what);
      int want;
      want = expected_writer(idx, word);
      if (prog[idx].discarded) fail($sformatf("%s write by discarded #%0d", what, idx));
      if (prog[idx].v.fold) begin
        if (version[lane][word] == idx) want = idx;
        prog[idx].acc_count[lane][word%2]++;
      end
      if (version[lane][word] != want) begin
        fail($sformatf(
             "%s #%0d (%s) lane %0d overwrote word %0d holding #%0d, expected #%0d",
             what,
             idx,
             prog[idx].name,
             lane,
             word,
             version[lane][word],
             want
             ));
      end
      version[lane][word] = idx;
      write_cycle[idx*TbWords+word] = cyc;
      if (prog[idx].last_write_cycle < cyc) prog[idx].last_write_cycle = cyc;
    endtask

    function int port_latency(lane_port_e port);
      case (port)
        PORT_FMA: return 5;
        PORT_FPU: return 2;
        PORT_INT: return 1;
        default:  return 1;
      endcase
    endfunction

    // Hand one item to every lane
    task push_item(lane_port_e port, lane_item_t item);
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_item_t copy;
        copy = item;
        copy.ready = cyc + 1 + rand_range(0, knobs.read_jitter);
        if (port == PORT_FMA) copy.ready += knobs.fma_read_delay;
        if (port <= PORT_INT && read_queue[l][port].size() >= QueueDepth) begin
          fail($sformatf("lane %0d port %0d queue overflow, credits exceeded", l, port));
        end
        copy.fflags = chance(10) ? 5'($urandom) : 5'b0;
        copy.vxsat  = chance(10);
        read_queue[l][port].push_back(copy);
      end
    endtask

    // Give the cycle of the writeback grant of a word's write, one before its report
    function int grant_cycle(int key);
      return write_cycle[key] - 1;
    endfunction

    // Run the lane model for one cycle. A read is reported in the next cycle. A write is reported
    // in the cycle after its writeback grant, which is also the cycle of its bank write.
    task lane_step();
      drv_lane_report = report_pending;
      report_pending  = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (read_queue[l][p].size() != 0 && read_queue[l][p][0].ready <= cyc) begin
            lane_item_t item;
            item = read_queue[l][p].pop_front();
            for (int r = 0; r < item.num_rd; r++)
            check_read(l, item.insn, item.rd_words[r], "read");
            if (item.acc_writes > 0
                && prog[item.insn].acc_count[l][item.acc_word%2] != item.acc_writes) begin
              fail($sformatf(
                   "fold #%0d lane %0d read accumulator word %0d after %0d writes, expected %0d",
                   item.insn,
                   l,
                   item.acc_word,
                   prog[item.insn].acc_count[l][item.acc_word%2],
                   item.acc_writes
                   ));
            end
            if (item.data_read) begin
              prog[item.insn].data_reads_left--;
              if (prog[item.insn].data_reads_left == 0 && !prog[item.insn].store_cut) begin
                store_done_queue.push_back('{cyc + rand_range(1, 10), item.insn});
              end
            end
            if (item.rd_event) report_pending[l].read_done[p] = 1'b1;
            item.due = cyc + port_latency(lane_port_e'(p)) + rand_range(0, knobs.write_jitter);
            if (p == int'(PORT_FPU)) item.due += knobs.fpu_write_delay;
            if (item.due <= last_due[l][p]) item.due = last_due[l][p] + 1;
            last_due[l][p] = item.due;
            if (item.wr_event) write_queue[l][p].push_back(item);
          end
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (write_queue[l][p].size() != 0 && write_queue[l][p][0].due <= cyc) begin
            lane_item_t item;
            item = write_queue[l][p].pop_front();
            if (item.wr_word >= 0) do_write(l, item.insn, item.wr_word, "write");
            drv_lane_report[l].write_done[p] = 1'b1;
            prog[item.insn].writes_left--;
            if (p == int'(PORT_FMA)) begin
              drv_lane_report[l].fma_fflags = item.fflags;
              prog[item.insn].fflags |= item.fflags;
            end
            if (p == int'(PORT_FPU)) begin
              drv_lane_report[l].fpu_fflags = item.fflags;
              prog[item.insn].fflags |= item.fflags;
            end
            if (p == int'(PORT_INT)) begin
              drv_lane_report[l].int_vxsat = item.vxsat;
              prog[item.insn].vxsat |= item.vxsat;
            end
            if (prog[item.insn].v.mask_dst && prog[item.insn].writes_left == 0) mask_insn = -1;
          end
        end
      end
    endtask

    // Check one lane micro-op against the model
    task take_uop(lane_port_e port, uop_t uop, unit_e unit);
      int idx;
      exp_uop_t want;
      lane_item_t item;
      idx = iid_owner[uop.iid];
      if (idx < 0 || prog[idx].v.unit != unit) begin
        fail($sformatf("uop on port %0d for iid %0d of the wrong unit", port, uop.iid));
        return;
      end
      if (!prog[idx].permitted) fail($sformatf("uop of #%0d without permission", idx));
      if (prog[idx].uop_next >= prog[idx].uops.size()) begin
        fail($sformatf("extra uop for #%0d (%s)", idx, prog[idx].name));
        return;
      end
      if (port == PORT_FMA) begin
        if (fma_uops == 0) fma_first_cycle = cyc - 1;
        fma_uops++;
        fma_last_cycle = cyc - 1;
      end
      if (prog[idx].uop_next == 0) begin
        prog[idx].first_issue_cycle = cyc - 1;
        foreach (outstanding[o]) begin
          int older;
          older = outstanding[o];
          if (older < idx && prog[older].v.unit == unit && !prog[older].discarded
              && prog[older].uop_next < prog[older].uops.size()) begin
            fail($sformatf(
                 "#%0d issued before older #%0d (%s, iid %0d) of its stream",
                 idx,
                 older,
                 prog[older].name,
                 prog[older].iid
                 ));
          end
        end
      end
      want = prog[idx].uops[prog[idx].uop_next];
      prog[idx].uop_next++;
      if (uop.eg != uop_eg_t'(want.eg) || int'(uop.vd_word) != want.vd_word
          || uop.rd_vs1 != want.rd_vs1 || uop.rd_vs2 != want.rd_vs2 || uop.rd_vd != want.rd_vd
          || (want.rd_vs1 && int'(uop.vs1_word) != want.vs1_word)
          || (want.rd_vs2 && int'(uop.vs2_word) != want.vs2_word)
          || int'(uop.src_part) != want.src_part || uop.mask_first != want.mask_first
          || uop.mask_last != want.mask_last || uop.masked != want.masked
          || uop.mask_dst != prog[idx].v.mask_dst) begin
        fail($sformatf(
             "#%0d (%s) uop eg %0d vd %0d vs1 %0d vs2 %0d part %0d mf %0d ml %0d, expected eg %0d vd %0d vs1 %0d vs2 %0d part %0d mf %0d ml %0d",
             idx,
             prog[idx].name,
             uop.eg,
             uop.vd_word,
             uop.vs1_word,
             uop.vs2_word,
             uop.src_part,
             uop.mask_first,
             uop.mask_last,
             want.eg,
             want.vd_word,
             want.vs1_word,
             want.vs2_word,
             want.src_part,
             want.mask_first,
             want.mask_last
             ));
      end
      if (want.init && (!uop.scalar_op || uop.scalar != prog[idx].v.scalar
          || uop.sew != prog[idx].v.vd.eew || uop.wide_dst || uop.vstart != '0
          || int'(uop.vl) != (64 >> int'(prog[idx].v.vd.eew))
          || uop.op != ((unit == UNIT_FPU) ? uop_code_t'(FPU_MV) : uop_code_t'(INT_MV)))) begin
        fail($sformatf(
             "#%0d (%s) start uop eg %0d is no full scalar move of %0h",
             idx,
             prog[idx].name,
             want.eg,
             prog[idx].v.scalar
             ));
      end
      if (prog[idx].v.fold && !want.init && (uop.scalar_op || uop.op != prog[idx].v.op
          || uop.sew != prog[idx].v.sew || uop.wide_dst != prog[idx].v.wide_dst
          || uop.wide_vs2 != prog[idx].v.wide_vs2 || uop.vl != prog[idx].v.vl)) begin
        fail($sformatf(
             "#%0d (%s) fold uop eg %0d has the wrong operation", idx, prog[idx].name, want.eg));
      end
      if (uop.mask_dst) begin
        if (mask_insn >= 0 && mask_insn != idx) begin
          fail($sformatf("#%0d uses the mask accumulator held by #%0d", idx, mask_insn));
        end
        mask_insn = idx;
      end
      item = '{default: 0};
      item.insn = idx;

      // A fold step reads its own accumulator word, written by the micro-op two places before
      if (prog[idx].v.fold && !want.init) begin
        item.acc_word   = want.vd_word;
        item.acc_writes = want.acc_writes;
        if (prog[idx].v.wide_dst) item.rd_words[item.num_rd++] = int'(uop.vs1_word);
        else item.rd_words[item.num_rd++] = int'(uop.vs2_word);
      end
      if (uop.rd_vs1 && !prog[idx].v.fold) item.rd_words[item.num_rd++] = int'(uop.vs1_word);
      if (uop.rd_vs2 && !prog[idx].v.fold) item.rd_words[item.num_rd++] = int'(uop.vs2_word);
      if (uop.rd_vs2 && uop.narrow) item.rd_words[item.num_rd++] = int'(uop.vs2_word) + 1;
      if (uop.rd_vd) item.rd_words[item.num_rd++] = int'(uop.vd_word);
      if (uop.masked) begin
        item.rd_words[item.num_rd++] = 0;
        item.rd_words[item.num_rd++] = 1;
      end
      item.wr_word  = (!uop.mask_dst || uop.mask_last) ? int'(uop.vd_word) : -1;
      item.rd_event = 1'b1;
      item.wr_event = 1'b1;
      push_item(port, item);
    endtask

    // Load-store unit model
    task take_lsu_read(lsu_rd_req_t lsu_rd);
      int idx;
      lane_item_t item;
      exp_read_t want;
      idx = iid_owner[lsu_rd.iid];

      // Forward a read that the port held across the discard of its instruction
      if (idx < 0 && zombie_owner[lsu_rd.iid] >= 0) begin
        item = '{default: 0};
        item.insn = zombie_owner[lsu_rd.iid];
        item.rd_words[0] = int'(lsu_rd.word);
        item.num_rd = 1;
        item.wr_word = -1;
        item.rd_event = 1'b1;
        push_item(PORT_LSU_RD, item);
        return;
      end
      if (idx < 0) begin
        fail("lsu read for an unknown iid");
        return;
      end
      if (prog[idx].read_next >= prog[idx].reads.size()) begin
        fail($sformatf("extra lsu read for #%0d", idx));
        return;
      end
      want = prog[idx].reads[prog[idx].read_next];
      prog[idx].read_next++;
      if (lsu_rd.kind != want.kind || int'(lsu_rd.eg) != want.eg || int'(lsu_rd.word) != want.word) begin
        fail($sformatf(
             "#%0d (%s) lsu read kind %0d eg %0d word %0d, expected %0d %0d %0d",
             idx,
             prog[idx].name,
             lsu_rd.kind,
             lsu_rd.eg,
             lsu_rd.word,
             want.kind,
             want.eg,
             want.word
             ));
      end
      if (prog[idx].first_issue_cycle < 0) prog[idx].first_issue_cycle = cyc - 1;
      item = '{default: 0};
      item.insn = idx;
      item.rd_words[0] = int'(lsu_rd.word);
      item.num_rd = 1;
      item.wr_word = -1;
      item.rd_event = 1'b1;
      item.data_read = (lsu_rd.kind == LSU_RD_DATA);
      push_item(PORT_LSU_RD, item);

      // Cut a store short as a fault would
      if (prog[idx].v.unit == UNIT_STORE && !prog[idx].store_cut && chance(
              knobs.store_cut_pct
          )) begin
        prog[idx].store_cut = 1'b1;
        store_done_queue.push_back('{cyc + rand_range(1, 4), idx});
      end
    endtask

    task take_grant(ldw_grant_t ldw);
      int idx;
      lane_item_t item;
      idx = iid_owner[ldw.iid];
      if (idx < 0 || prog[idx].v.unit != UNIT_LOAD) begin
        fail("grant for an unknown load");
        return;
      end
      if (!prog[idx].permitted) fail($sformatf("grant for #%0d without permission", idx));
      if (knobs.ldw_count_pct > 0 && prog[idx].grant_next >= prog[idx].ldw_avail) begin
        fail($sformatf(
             "grant %0d of #%0d past the published count %0d",
             prog[idx].grant_next,
             idx,
             prog[idx].ldw_avail
             ));
      end
      if (prog[idx].grant_next >= prog[idx].grants.size()) begin
        fail($sformatf("extra grant for #%0d", idx));
        return;
      end
      if (int'(ldw.word) != prog[idx].grants[prog[idx].grant_next]
          || int'(ldw.eg) != prog[idx].grant_egs[prog[idx].grant_next]) begin
        fail($sformatf(
             "#%0d grant eg %0d word %0d, expected %0d %0d",
             idx,
             ldw.eg,
             ldw.word,
             prog[idx].grant_egs[prog[idx].grant_next],
             prog[idx].grants[prog[idx].grant_next]
             ));
      end
      if (prog[idx].grant_next == 0) prog[idx].first_issue_cycle = cyc - 1;
      prog[idx].grant_next++;
      item = '{default: 0};
      item.insn = idx;
      item.wr_word = int'(ldw.word);
      item.wr_event = 1'b1;
      push_item(PORT_LSU_WR, item);
    endtask

    // Permute unit model
    task take_xlane(vinsn_t xln_insn);
      int idx;
      idx = iid_owner[xln_insn.iid];
      if (idx < 0 || prog[idx].v.unit != UNIT_XLANE) begin
        fail("cross-lane instruction with an unknown iid");
        return;
      end
      if (!prog[idx].permitted) fail($sformatf("xlane #%0d without permission", idx));
      prog[idx].first_issue_cycle = cyc - 1;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int w = 0; w < TbWords; w++) begin
          if (prog[idx].read_words[w]) check_read(l, idx, w, "xlane read");
        end
      end
      foreach (prog[idx].xlane_words[k]) begin
        lane_item_t item;
        item = '{default: 0};
        item.insn = idx;
        item.wr_word = prog[idx].xlane_words[k];
        item.wr_event = 1'b1;
        push_item(PORT_XLN_WR, item);
      end
      xln_busy = 1'b1;
      xln_active = idx;
      xln_done_at = cyc + rand_range(1, 12);
    endtask

    // Check a completion
    task take_complete(complete_t complete);
      int idx;
      if (int'(complete.iid) == trace_iid)
        $display(
            "    trace %0d: complete, owner #%0d, discard %b",
            cyc,
            iid_owner[complete.iid],
            drv_discard[complete.iid]
        );
      // A completion may cross the discard of its own entry
      if (drv_discard[complete.iid]) return;
      idx = iid_owner[complete.iid];
      if (idx < 0) begin
        fail($sformatf("completion of unknown iid %0d", complete.iid));
        return;
      end
      if (prog[idx].completed) fail($sformatf("#%0d completed twice", idx));
      if (prog[idx].discarded) fail($sformatf("discarded #%0d completed", idx));
      if (prog[idx].writes_left != 0) begin
        fail($sformatf(
             "#%0d (%s) completed with %0d lane writes left",
             idx,
             prog[idx].name,
             prog[idx].writes_left
             ));
      end
      if (prog[idx].uop_next != prog[idx].uops.size()
          || prog[idx].grant_next != prog[idx].grants.size()
          || (!prog[idx].store_cut && prog[idx].read_next != prog[idx].reads.size())) begin
        fail($sformatf("#%0d (%s) completed before issuing everything", idx, prog[idx].name));
      end
      if (prog[idx].v.unit == UNIT_STORE && !prog[idx].store_done_sent) begin
        fail($sformatf("store #%0d completed before store_done", idx));
      end
      if (complete.fflags != prog[idx].fflags || complete.vxsat != prog[idx].vxsat) begin
        fail($sformatf(
             "#%0d flags %b/%b, expected %b/%b",
             idx,
             complete.fflags,
             complete.vxsat,
             prog[idx].fflags,
             prog[idx].vxsat
             ));
      end
      prog[idx].completed = 1'b1;
      prog[idx].complete_cycle = cyc - 1;
    endtask

    // Dispatch, permission and discard model
    task dispatch_step(logic insn_ready);
      iid_mask_t permit_next;
      bit discarding;
      discarding  = 1'b0;
      drv_discard = '0;
      if (drv_insn_valid && insn_ready) begin
        prog[next_send].sent = 1'b1;
        prog[next_send].iid  = next_iid;
        iid_owner[next_iid]  = next_send;
        outstanding.push_back(next_send);
        if (prog[next_send].v.unit == UNIT_STORE && prog[next_send].data_reads_left == 0) begin
          store_done_queue.push_back('{cyc + rand_range(1, 6), next_send});
        end
        next_send++;
        next_iid = (next_iid + 1) % WINDOW_DEPTH;
      end

      // Free reported and completed instructions in order
      while (outstanding.size() != 0 && prog[outstanding[0]].completed
             && prog[outstanding[0]].permitted) begin
        prog[outstanding[0]].freed = 1'b1;
        if (prog[outstanding[0]].iid == trace_iid)
          $display("    trace %0d: freed #%0d", cyc, outstanding[0]);
        iid_owner[prog[outstanding[0]].iid] = -1;
        void'(outstanding.pop_front());
      end

      // Permit the oldest waiting instruction
      if (chance(knobs.permit_pct)) begin
        foreach (outstanding[o]) begin
          if (!prog[outstanding[o]].permitted) begin
            prog[outstanding[o]].permitted = 1'b1;
            break;
          end
        end
      end

      // Discard from the oldest instruction without permission
      if (!drv_insn_valid && int'($urandom % 1000) < knobs.discard_per_mille) begin
        int first;
        first = -1;
        foreach (outstanding[o]) begin
          if (!prog[outstanding[o]].permitted) begin
            first = o;
            break;
          end
        end
        if (first >= 0) begin
          iid_mask_t mask;
          mask = '0;
          next_iid = prog[outstanding[first]].iid;
          while (outstanding.size() > first) begin
            int idx;
            idx = outstanding.pop_back();
            prog[idx].discarded = 1'b1;
            if (prog[idx].iid == trace_iid) $display("    trace %0d: discarded #%0d", cyc, idx);
            mask[prog[idx].iid] = 1'b1;
            zombie_owner[prog[idx].iid] = idx;
            iid_owner[prog[idx].iid] = -1;
          end
          drv_discard = mask;
          discarding  = 1'b1;
        end
      end

      permit_next = '0;
      foreach (outstanding[o]) begin
        if (prog[outstanding[o]].permitted) permit_next[prog[outstanding[o]].iid] = 1'b1;
      end
      drv_permit = permit_next;

      // Offer the next instruction
      if (drv_insn_valid && !insn_ready) begin
        drv_insn_valid = 1'b1;
      end else if (next_send < prog.size() && outstanding.size() < WINDOW_DEPTH
                   && !discarding && chance(
              knobs.issue_pct
          )) begin
        vinsn_t next;
        next = prog[next_send].v;
        next.iid = iid_t'(next_iid);
        drv_insn = next;
        drv_insn_valid = 1'b1;
      end else begin
        drv_insn_valid = 1'b0;
      end
    endtask

    // Advance every model by one cycle
    task step(logic fma_uop_valid, uop_t fma_uop, logic fpu_uop_valid, uop_t fpu_uop,
              logic int_uop_valid, uop_t int_uop, logic lsu_rd_valid, lsu_rd_req_t lsu_rd,
              logic ldw_valid, ldw_grant_t ldw, logic xln_valid, vinsn_t xln_insn,
              logic complete_valid, complete_t complete, logic insn_ready);
      cyc++;
      if (fma_uop_valid) take_uop(PORT_FMA, fma_uop, UNIT_FMA);
      if (fpu_uop_valid) take_uop(PORT_FPU, fpu_uop, UNIT_FPU);
      if (int_uop_valid) take_uop(PORT_INT, int_uop, UNIT_INT);
      if (lsu_rd_valid && drv_lsu_rd_ready) take_lsu_read(lsu_rd);
      if (ldw_valid && drv_ldw_ready) take_grant(ldw);
      if (xln_valid && drv_xln_ready) take_xlane(xln_insn);
      if (complete_valid) take_complete(complete);
      lane_step();

      // Pulse store_done and the permute unit's done
      drv_store_done_valid = 1'b0;
      foreach (store_done_queue[q]) begin
        if (store_done_queue[q].cycle <= cyc) begin
          int idx;
          idx = store_done_queue[q].insn;
          store_done_queue.delete(q);
          if (!prog[idx].discarded && !prog[idx].store_done_sent) begin
            prog[idx].store_done_sent = 1'b1;
            drv_store_done_valid = 1'b1;
            drv_store_done_iid = iid_t'(prog[idx].iid);
          end
          break;
        end
      end
      drv_xln_done_valid = 1'b0;
      if (xln_busy && cyc >= xln_done_at) begin
        xln_busy = 1'b0;
        drv_xln_done_valid = 1'b1;
        drv_xln_done_fflags = chance(20) ? 5'($urandom) : 5'b0;
        prog[xln_active].fflags |= drv_xln_done_fflags;
        drv_xln_done_iid   = iid_t'(prog[xln_active].iid);
        drv_xln_done_words = (EG_IDX_W + 1)'(prog[xln_active].xlane_words.size());
      end
      drv_xln_ready = !xln_busy && !(xln_valid && drv_xln_ready) && chance(knobs.xln_ready_pct);
      drv_lsu_rd_ready = chance(knobs.lsu_ready_pct);
      drv_ldw_ready = chance(knobs.lsu_ready_pct);

      // Publish how many grants of each load have their data, one more now and then
      for (int i = 0; i < WINDOW_DEPTH; i++) begin
        int idx;
        idx = iid_owner[i];
        drv_ldw_count[i] = LDW_COUNT_ALL;
        if (knobs.ldw_count_pct > 0 && idx >= 0 && prog[idx].v.unit == UNIT_LOAD
            && !prog[idx].discarded && prog[idx].grant_next < prog[idx].grants.size()) begin
          if (prog[idx].ldw_avail < prog[idx].grants.size() && chance(knobs.ldw_count_pct)) begin
            prog[idx].ldw_avail++;
          end
          drv_ldw_count[i] = ldw_count_t'(prog[idx].ldw_avail);
        end
      end
      dispatch_step(insn_ready);
    endtask


    // Clear the models before a test
    task reset_state();
      errors = 0;
      cyc = 0;
      next_send = 0;
      next_iid = 0;
      outstanding.delete();
      store_done_queue.delete();
      write_cycle.delete();
      read_cycle.delete();
      xln_busy = 1'b0;
      xln_active = -1;
      fma_uops = 0;
      fma_first_cycle = 0;
      fma_last_cycle = 0;
      mask_insn = -1;
      for (int i = 0; i < WINDOW_DEPTH; i++) begin
        iid_owner[i] = -1;
        zombie_owner[i] = -1;
      end
      report_pending = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int w = 0; w < TbWords; w++) version[l][w] = NoWriter;
        for (int p = 0; p < NumPorts; p++) begin
          read_queue[l][p].delete();
          write_queue[l][p].delete();
          last_due[l][p] = 0;
        end
      end
      drv_insn_valid = 1'b0;
      drv_insn = '0;
      drv_permit = '0;
      drv_discard = '0;
      drv_lane_report = '0;
      drv_ldw_ready = 1'b0;
      drv_ldw_count = '1;
      drv_lsu_rd_ready = 1'b0;
      drv_store_done_valid = 1'b0;
      drv_store_done_iid = '0;
      drv_xln_ready = 1'b0;
      drv_xln_done_valid = 1'b0;
      drv_xln_done_iid = '0;
      drv_xln_done_words = '0;
      drv_xln_done_fflags = '0;

    endtask


  endclass

endpackage
