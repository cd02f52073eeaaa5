// Sequencer unit testbench

module tb_spw_sequencer;

  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
  import seq_tb_pkg::*;

  // The lane model pulses read_done one cycle after its bank read, so read latencies are counted
  // from the report
  localparam int ReportDelay = 1;

  logic clk;
  logic rst_n;

  logic insn_valid;
  logic insn_ready;
  vinsn_t insn;
  iid_mask_t permit;
  iid_mask_t discard;
  logic complete_valid;
  complete_t complete;
  logic fma_uop_valid;
  uop_t fma_uop;
  logic fpu_uop_valid;
  uop_t fpu_uop;
  logic int_uop_valid;
  uop_t int_uop;
  lane_report_t [NUM_LANES-1:0] lane_report;
  logic ldw_valid;
  logic ldw_ready;
  ldw_count_t [WINDOW_DEPTH-1:0] ldw_count;
  ldw_grant_t ldw;
  logic lsu_rd_valid;
  logic lsu_rd_ready;
  lsu_rd_req_t lsu_rd;
  logic store_done_valid;
  iid_t store_done_iid;
  logic xln_valid;
  logic xln_ready;
  vinsn_t xln_insn;
  logic xln_done_valid;
  iid_t xln_done_iid;
  logic [EG_IDX_W:0] xln_done_words;
  fflags_t xln_done_fflags;

  spw_sequencer dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .insn_valid_i      (insn_valid),
      .insn_ready_o      (insn_ready),
      .insn_i            (insn),
      .permit_i          (permit),
      .discard_i         (discard),
      .complete_valid_o  (complete_valid),
      .complete_o        (complete),
      .fma_uop_valid_o   (fma_uop_valid),
      .fma_uop_o         (fma_uop),
      .fpu_uop_valid_o   (fpu_uop_valid),
      .fpu_uop_o         (fpu_uop),
      .int_uop_valid_o   (int_uop_valid),
      .int_uop_o         (int_uop),
      .lane_report_i     (lane_report),
      .ldw_count_i       (ldw_count),
      .ldw_valid_o       (ldw_valid),
      .ldw_ready_i       (ldw_ready),
      .ldw_o             (ldw),
      .lsu_rd_valid_o    (lsu_rd_valid),
      .lsu_rd_ready_i    (lsu_rd_ready),
      .lsu_rd_o          (lsu_rd),
      .store_done_valid_i(store_done_valid),
      .store_done_iid_i  (store_done_iid),
      .xln_valid_o       (xln_valid),
      .xln_ready_i       (xln_ready),
      .xln_o             (xln_insn),
      .xln_done_valid_i  (xln_done_valid),
      .xln_done_iid_i    (xln_done_iid),
      .xln_done_words_i  (xln_done_words),
      .xln_done_fflags_i (xln_done_fflags)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  seq_model model;
  int seed_offset;
  bit running;
  int tests_passed;
  int tests_failed;

  // Advance every model by one cycle
  always @(posedge clk) begin
    if (running) begin
      model.step(fma_uop_valid, fma_uop, fpu_uop_valid, fpu_uop, int_uop_valid, int_uop,
                 lsu_rd_valid, lsu_rd, ldw_valid, ldw, xln_valid, xln_insn, complete_valid,
                 complete, insn_ready);
      insn_valid <= model.drv_insn_valid;
      insn <= model.drv_insn;
      permit <= model.drv_permit;
      discard <= model.drv_discard;
      lane_report <= model.drv_lane_report;
      ldw_ready <= model.drv_ldw_ready;
      ldw_count <= model.drv_ldw_count;
      lsu_rd_ready <= model.drv_lsu_rd_ready;
      store_done_valid <= model.drv_store_done_valid;
      store_done_iid <= model.drv_store_done_iid;
      xln_ready <= model.drv_xln_ready;
      xln_done_valid <= model.drv_xln_done_valid;
      xln_done_iid <= model.drv_xln_done_iid;
      xln_done_words <= model.drv_xln_done_words;
      xln_done_fflags <= model.drv_xln_done_fflags;
    end
  end

  // Instruction builders
  function automatic vopnd_t opnd(int base, int eew, int emul_log2, bit mask_layout = 0);
    vopnd_t o;
    o.valid = 1'b1;
    o.base = preg_t'(base);
    o.eew = ew_e'(eew);
    o.mask_layout = mask_layout;
    o.emul_log2 = 2'(emul_log2);
    return o;
  endfunction

  function automatic vinsn_t blank(unit_e unit, int sew, int vl);
    vinsn_t v;
    v = '0;
    v.unit = unit;
    v.sew = ew_e'(sew);
    v.vm = 1'b1;
    v.vl = vl_t'(vl);
    v.evl = vl_t'(vl);
    v.frm = RM_RNE;
    return v;
  endfunction

  task automatic add(vinsn_t v, string name);
    tb_insn t;
    t = new(model.prog.size(), v, name);
    model.prog.push_back(t);
  endtask

  // Lane instruction with every group at one LMUL
  function automatic vinsn_t lane_op(unit_e unit, int sew, int emul, int vd, int vs1, int vs2,
                                     int vl, bit vd_src = 0);
    vinsn_t v;
    v = blank(unit, sew, vl);
    v.vd = opnd(vd, sew, emul);
    if (vs1 >= 0) v.vs1 = opnd(vs1, sew, emul);
    else v.scalar_op = 1'b1;
    v.vs2 = opnd(vs2, sew, emul);
    v.vd_is_src = vd_src;
    return v;
  endfunction

  function automatic vinsn_t mem_op(unit_e unit, int eew, int emul, int vd, int vl);
    vinsn_t v;
    v = blank(unit, eew, vl);
    v.vd = opnd(vd, eew, emul);
    v.vd_is_src = (unit == UNIT_STORE);
    return v;
  endfunction

  // Random legal-looking instruction over v0 to v15
  function automatic int aligned(int emul, bit avoid_v0);
    int base;
    do begin
      base = model.rand_range(0, (16 >> emul) - 1) << emul;
    end while (avoid_v0 && base == 0);
    return base;
  endfunction

  function automatic bit overlap(int a, int a_emul, int b, int b_emul);
    return (a < b + (1 << b_emul)) && (b < a + (1 << a_emul));
  endfunction

  // Fold of a split reduction into an accumulator register, and the combine that reads it
  int acc_next;

  function automatic vinsn_t fold_of(vinsn_t red, unit_e unit, bit wide, int acc);
    vinsn_t v;
    vopnd_t acc_opnd;
    acc_opnd = opnd(ACC_VREG_BASE + acc, int'(red.sew) + int'(wide), 0);
    v = blank(unit, int'(red.sew), int'(red.vl));
    v.op = (unit == UNIT_FPU) ? uop_code_t'(FPU_ADD) : uop_code_t'(INT_ADD);
    v.fold = 1'b1;
    v.vm = red.vm;
    v.vd = acc_opnd;
    v.scalar = 64'($urandom);
    if (wide) begin
      v.vs1 = red.vs2;
      v.vs2 = acc_opnd;
      v.wide_dst = 1'b1;
      v.wide_vs2 = 1'b1;
    end else begin
      v.vs1 = acc_opnd;
      v.vs2 = red.vs2;
    end
    return v;
  endfunction

  task automatic add_reduction(vinsn_t red, unit_e unit, bit wide, string name);
    vinsn_t combine;
    add(fold_of(red, unit, wide, acc_next), {name, " fold"});
    combine = red;
    combine.vs2 = opnd(ACC_VREG_BASE + acc_next, int'(red.sew) + int'(wide), 0);
    add(combine, {name, " combine"});
    acc_next = 1 - acc_next;
  endtask

  task automatic add_random();
    bit split;
    bit wide;
    unit_e fold_unit;
    int kind;
    int sew;
    int lmul;
    int emul;
    int vlmax;
    int vl;
    vinsn_t v;
    string name;
    split = 1'b0;
    wide = 1'b0;
    fold_unit = UNIT_INT;
    kind = model.rand_range(0, 99);
    sew = model.rand_range(0, 3);
    lmul = model.rand_range(-3, 3);
    if (kind < 40) begin
      // Plain, widening, narrowing or extending lane operation
      int shape;
      unit_e unit;
      shape = model.rand_range(0, 9);
      unit  = unit_e'(model.rand_range(int'(UNIT_FMA), int'(UNIT_INT)));
      if (shape >= 6 && (sew == 3 || lmul == 3)) shape = 0;
      if (shape == 9 && sew == 0) shape = 0;
      emul  = (lmul < 0) ? 0 : lmul;
      vlmax = (lmul < 0) ? ((512 >> (3 + sew)) >> -lmul) : ((512 >> (3 + sew)) << lmul);
      if (vlmax < 1) vlmax = 1;
      if (shape < 6) begin
        v = lane_op(
            unit,
            sew,
            emul,
            aligned(
                emul, 0
            ),
            model.chance(
                30
            ) ? -1 : aligned(
                emul, 0
            ),
            aligned(
                emul, 0
            ),
            0,
            unit == UNIT_FMA && model.chance(
                60)
        );
        name = "lane";
      end else if (shape < 8) begin
        int vd;
        int vs1;
        int vs2;
        bit wide_vs2;
        wide_vs2 = (shape == 7);
        vd = aligned(emul + 1, 0);
        do vs1 = aligned(emul, 0); while (overlap(vs1, emul, vd, emul + 1));
        do
        vs2 = aligned(wide_vs2 ? emul + 1 : emul, 0);
        while (!wide_vs2 && overlap(
            vs2, emul, vd, emul + 1
        ));
        v = blank(unit, sew, 0);
        v.vd = opnd(vd, sew + 1, emul + 1);
        v.vs1 = opnd(vs1, sew, emul);
        v.vs2 = wide_vs2 ? opnd(vs2, sew + 1, emul + 1) : opnd(vs2, sew, emul);
        v.wide_dst = 1'b1;
        v.wide_vs2 = wide_vs2;
        v.vd_is_src = (unit == UNIT_FMA);
        name = wide_vs2 ? "widen.w" : "widen";
      end else if (shape == 8) begin
        int vd;
        int vs2;
        vs2 = aligned(emul + 1, 0);
        do vd = aligned(emul, 0); while (overlap(vd, emul, vs2, emul + 1));
        v = blank(UNIT_INT, sew, 0);
        v.vd = opnd(vd, sew, emul);
        v.vs1 = opnd(aligned(emul, 0), sew, emul);
        v.vs2 = opnd(vs2, sew + 1, emul + 1);
        v.narrow = 1'b1;
        name = "narrow";
      end else begin
        int ratio;
        int vs2_emul;
        int vd;
        int vs2;
        ratio = model.rand_range(1, sew);
        vs2_emul = (emul - ratio < 0) ? 0 : emul - ratio;
        vd = aligned(emul, 0);
        do vs2 = aligned(vs2_emul, 0); while (overlap(vd, emul, vs2, vs2_emul));
        v = blank(UNIT_INT, sew, 0);
        v.vd = opnd(vd, sew, emul);
        v.vs2 = opnd(vs2, sew - ratio, vs2_emul);
        v.ext_ratio = 2'(ratio);
        name = "ext";
      end
    end else if (kind < 55) begin
      // Compare or mask logical
      emul  = (lmul < 0) ? 0 : lmul;
      vlmax = (lmul < 0) ? ((512 >> (3 + sew)) >> -lmul) : ((512 >> (3 + sew)) << lmul);
      if (vlmax < 1) vlmax = 1;
      if (model.chance(70)) begin
        int vd;
        int vs2;
        vs2 = aligned(emul, 0);
        do vd = model.rand_range(0, 15); while (overlap(vd, 0, vs2, emul));
        v = blank(model.chance(50) ? UNIT_FPU : UNIT_INT, sew, 0);
        v.vd = opnd(vd, sew, 0, 1);
        v.vs2 = opnd(vs2, sew, emul);
        if (model.chance(50)) v.vs1 = opnd(aligned(emul, 0), sew, emul);
        else v.scalar_op = 1'b1;
        while (v.vs1.valid && overlap(
            vd, 0, int'(v.vs1.base), emul
        ))
        v.vs1.base = preg_t'(aligned(emul, 0));
        v.mask_dst = 1'b1;
        name = "compare";
      end else begin
        v = blank(UNIT_INT, sew, 0);
        v.vd = opnd(model.rand_range(0, 15), sew, 0, 1);
        v.vs1 = opnd(model.rand_range(0, 15), sew, 0, 1);
        v.vs2 = opnd(model.rand_range(0, 15), sew, 0, 1);
        v.mask_dst = 1'b1;
        name = "mask logical";
      end
    end else if (kind < 80) begin
      // Load or store
      unit_e unit;
      unit  = model.chance(55) ? UNIT_LOAD : UNIT_STORE;
      emul  = (lmul < 0) ? 0 : lmul;
      vlmax = (lmul < 0) ? ((512 >> (3 + sew)) >> -lmul) : ((512 >> (3 + sew)) << lmul);
      if (vlmax < 1) vlmax = 1;
      if (model.chance(15)) begin
        int nregs_log2;
        nregs_log2 = model.rand_range(0, 3);
        v = mem_op(unit, sew, nregs_log2, aligned(nregs_log2, 0), 0);
        vlmax = -1;
        v.evl = vl_t'((512 >> (3 + sew)) << nregs_log2);
        v.vl = vl_t'(model.rand_range(0, 64));
        v.vstart = model.chance(70) ? '0 : vl_t'(model.rand_range(0, int'(v.evl)));
        name = "whole";
      end else begin
        int fields;
        int span_log2;
        v = mem_op(unit, sew, emul, aligned(emul, 0), 0);
        name = "mem";
        fields = 1;
        span_log2 = emul;

        // Segment access whose fields stay within v0 to v15
        if (emul < 3 && model.chance(20)) begin
          fields = model.rand_range(2, 8 >> emul);
          span_log2 = $clog2(fields << emul);
          v.vd.base = preg_t'(aligned(span_log2, 0));
          v.nf = 3'(fields - 1);
          name = "segment";
        end
        if (model.chance(30)) v.vm = 1'b0;
        if (model.chance(25)) begin
          do v.vs2 = opnd(aligned(emul, 0), sew, emul); while (
              unit == UNIT_LOAD && overlap(int'(v.vs2.base), emul, int'(v.vd.base), span_log2));
        end
        if (unit == UNIT_LOAD && !v.vm && v.vd.base == 0)
          v.vd.base = preg_t'(aligned(span_log2, 1));
      end
      if (unit == UNIT_LOAD && !v.vm && v.vd.base == 0 && v.nf == 0)
        v.vd.base = preg_t'(aligned(emul, 1));
    end else if (kind < 88) begin
      // Cross-lane operation
      emul  = (lmul < 0) ? 0 : lmul;
      vlmax = (lmul < 0) ? ((512 >> (3 + sew)) >> -lmul) : ((512 >> (3 + sew)) << lmul);
      if (vlmax < 1) vlmax = 1;
      v = blank(UNIT_XLANE, sew, 0);
      case (model.rand_range(
          0, 3
      ))
        0: begin
          int vd;
          int vs2;
          vs2 = aligned(emul, 0);
          do vd = aligned(emul, model.chance(30)); while (overlap(vd, emul, vs2, emul));
          v.op = uop_code_t'(XLN_SLIDEUP);
          v.vd = opnd(vd, sew, emul);
          v.vs2 = opnd(vs2, sew, emul);
          v.scalar_op = 1'b1;
          v.vm = (vd == 0) ? 1'b1 : !model.chance(30);
          name = "slide";
        end
        1: begin
          int r;
          r = model.rand_range(0, 15);
          v.op = uop_code_t'(XLN_RESHUFFLE);
          v.vd = opnd(r, sew, 0);
          v.vs2 = opnd(r, sew, 0);
          name = "reshuffle";
          if (model.chance(50)) begin
            v.vd = opnd(NUM_VREGS + model.rand_range(0, NUM_SCRATCH_VREGS - 1), sew, 0);
            name = "copy";
          end
        end
        2: begin
          split = model.chance(70);
          wide = (sew < 3) && model.chance(40);
          fold_unit = model.chance(50) ? UNIT_FPU : UNIT_INT;
          v.op = uop_code_t'(split ? XLN_RED_SUM : XLN_RED_FOSUM);
          v.vd = opnd(model.rand_range(0, 15), sew + int'(wide), 0);
          v.vs1 = opnd(model.rand_range(0, 15), sew + int'(wide), 0);
          v.vs2 = opnd(aligned(emul, 0), sew, emul);
          v.wide_dst = wide;
          v.vm = !model.chance(30);
          name = split ? "reduction" : "ordered sum";
        end
        default: begin
          v.op  = uop_code_t'(XLN_MV_X_S);
          v.vs2 = opnd(model.rand_range(0, 15), sew, 0);
          name  = "mv.x.s";
        end
      endcase
    end else begin
      // Masked lane operation that reads v0
      emul  = (lmul < 0) ? 0 : lmul;
      vlmax = (lmul < 0) ? ((512 >> (3 + sew)) >> -lmul) : ((512 >> (3 + sew)) << lmul);
      if (vlmax < 1) vlmax = 1;
      v = lane_op(
          unit_e'(model.rand_range(
              int'(UNIT_FMA), int'(UNIT_INT)
          )),
          sew,
          emul,
          aligned(
              emul, 1
          ),
          aligned(
              emul, 0
          ),
          aligned(
              emul, 0
          ),
          0
      );
      v.vm = 1'b0;
      name = "masked";
    end

    // Read a scratch group now and then, as after a copy
    if (v.unit inside {UNIT_FMA, UNIT_FPU, UNIT_INT} && v.vs2.valid && !v.narrow
        && v.vs2.emul_log2 == v.vd.emul_log2 && model.chance(
            15
        )) begin
      v.vs2.base = preg_t'(NUM_VREGS + SCRATCH_SLOT_REGS * model.rand_range(0, 1));
    end

    // Pick vl and vstart
    if (vlmax > 0) begin
      if (model.chance(8)) vl = 0;
      else if (model.chance(40)) vl = vlmax;
      else vl = model.rand_range(1, vlmax);
      v.vl  = vl_t'(vl);
      v.evl = vl_t'(vl);
      if (model.chance(12)) v.vstart = vl_t'(model.rand_range(0, vlmax));
      else v.vstart = '0;
    end
    if (v.unit == UNIT_XLANE) v.vstart = '0;
    if (split) add_reduction(v, fold_unit, wide, name);
    else add(v, name);
  endtask

  // Run one program to the end
  task automatic run_program(string test_name, output bit ok);
    int limit;
    model.reset_state();
    insn_valid = 1'b0;
    insn = '0;
    permit = '0;
    discard = '0;
    lane_report = '0;
    ldw_ready = 1'b0;
    ldw_count = '1;
    lsu_rd_ready = 1'b0;
    store_done_valid = 1'b0;
    store_done_iid = '0;
    xln_ready = 1'b0;
    xln_done_valid = 1'b0;
    xln_done_iid = '0;
    xln_done_words = '0;
    xln_done_fflags = '0;

    // Reset the sequencer
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // Offer the first instruction in the first cycle after the reset ends
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    limit   = model.knobs.timeout;
    while (model.cyc < limit) begin
      bit all_done;
      @(posedge clk);
      all_done = (model.next_send == model.prog.size());
      foreach (model.prog[i]) begin
        if (!model.prog[i].discarded && !model.prog[i].completed) all_done = 1'b0;
      end
      if (all_done) break;
      if (model.knobs.abandon_after > 0 && model.cyc >= model.knobs.abandon_after) begin
        $display("  %s: abandoned at cycle %0d with %0d instructions sent", test_name, model.cyc,
                 model.next_send);
        running = 1'b0;
        ok = 1'b1;
        return;
      end
      if (model.cyc > 0 && model.cyc % 5000 == 0)
        $display(
            "  %s: cycle %0d, %0d of %0d sent",
            test_name,
            model.cyc,
            model.next_send,
            model.prog.size()
        );
    end
    repeat (20) @(posedge clk);
    running = 1'b0;

    // Everything kept must have completed with the right final contents
    foreach (model.prog[i]) begin
      if (!model.prog[i].discarded && !model.prog[i].completed) begin
        model.fail($sformatf(
                   "#%0d (%s, unit %0d, iid %0d) never completed: sent %0d permitted %0d uops %0d/%0d grants %0d/%0d reads %0d/%0d writes left %0d store done %0d",
                   i,
                   model.prog[i].name,
                   model.prog[i].v.unit,
                   model.prog[i].iid,
                   model.prog[i].sent,
                   model.prog[i].permitted,
                   model.prog[i].uop_next,
                   model.prog[i].uops.size(),
                   model.prog[i].grant_next,
                   model.prog[i].grants.size(),
                   model.prog[i].read_next,
                   model.prog[i].reads.size(),
                   model.prog[i].writes_left,
                   model.prog[i].store_done_sent
                   ));
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int w = 0; w < TbWords; w++) begin
        if (model.version[l][w] != model.expected_writer(model.prog.size(), w)) begin
          model.fail($sformatf(
                     "lane %0d word %0d ends with #%0d, expected #%0d",
                     l,
                     w,
                     model.version[l][w],
                     model.expected_writer(
                         model.prog.size(), w
                     )
                     ));
        end
      end
    end
    ok = (model.errors == 0);
  endtask

  task automatic report(string test_name, bit ok, string detail);
    if (ok) begin
      tests_passed++;
      $display("PASS %s %s", test_name, detail);
    end else begin
      tests_failed++;
      $display("FAIL %s %s (%0d errors)", test_name, detail, model.errors);
    end
  endtask

  function automatic knobs_t default_knobs();
    knobs_t k;
    k.read_jitter = 3;
    k.write_jitter = 3;
    k.fma_read_delay = 0;
    k.fpu_write_delay = 0;
    k.permit_pct = 60;
    k.discard_per_mille = 0;
    k.lsu_ready_pct = 70;
    k.xln_ready_pct = 60;
    k.issue_pct = 80;
    k.store_cut_pct = 0;
    k.ldw_count_pct = 0;
    k.timeout = 20000;
    k.abandon_after = 0;
    return k;
  endfunction

  function automatic knobs_t quiet_knobs();
    knobs_t k;
    k = default_knobs();
    k.read_jitter = 0;
    k.write_jitter = 0;
    k.permit_pct = 100;
    k.lsu_ready_pct = 100;
    k.xln_ready_pct = 100;
    k.issue_pct = 100;
    return k;
  endfunction

  // Random streams
  task automatic test_random(string test_name, int count, int seed, knobs_t k);
    bit ok;
    int discarded;
    void'($urandom(seed + seed_offset));
    void'($value$plusargs("count=%d", count));
    k.timeout   = 20000 + 30 * count;
    model.knobs = k;
    model.prog.delete();
    acc_next = 0;
    while (model.prog.size() < count) add_random();
    $display("RUN  %s: %0d instructions", test_name, count);
    run_program(test_name, ok);
    discarded = 0;
    foreach (model.prog[i]) if (model.prog[i].discarded) discarded++;
    report(test_name, ok, $sformatf("(%0d cycles, %0d discarded)", model.cyc, discarded));
  endtask

  // Dependent FMA then FP add at LMUL=8
  task automatic test_chaining();
    bit ok;
    int producer;
    int latency;
    model.knobs = quiet_knobs();
    model.prog.delete();
    add(lane_op(UNIT_FMA, 2, 3, 8, 16, 24, 128), "vfmul.vv v8 m8");
    producer = 0;
    add(lane_op(UNIT_FPU, 2, 3, 0, 8, 8, 128), "vfadd.vv v0,v8,v8 m8");
    $display("RUN  chaining");
    run_program("chaining", ok);
    latency = model.prog[1].first_issue_cycle - model.grant_cycle(producer*TbWords+16);
    $display("  chaining latency: first dependent uop %0d cycles after the producer's writeback grant",
             latency);
    // Fewer than two would issue the consumer before the report of the write reached the sequencer
    if (latency != 2) begin
      model.fail($sformatf("chaining latency %0d, expected 2 cycles", latency));
      ok = 1'b0;
    end
    report("chaining", ok, $sformatf("(latency %0d cycles)", latency));
  endtask

  // Reshuffle entry ordered against readers in other streams
  task automatic test_dr01();
    bit ok;
    vinsn_t v;
    model.knobs = default_knobs();
    model.prog.delete();
    add(lane_op(UNIT_INT, 0, 0, 8, 9, 10, 64), "vadd v8 e8");
    add(lane_op(UNIT_FPU, 2, 0, 12, 8, 8, 16), "vfadd reads v8 before reshuffle");
    v = blank(UNIT_XLANE, 2, 16);
    v.op = uop_code_t'(XLN_RESHUFFLE);
    v.vd = opnd(8, 2, 0);
    v.vs2 = opnd(8, 0, 0);
    add(v, "reshuffle v8");
    add(lane_op(UNIT_FMA, 2, 0, 14, 8, 8, 16), "vfmul reads v8 after reshuffle");
    add(mem_op(UNIT_LOAD, 2, 0, 8, 16), "vle32 v8");
    $display("RUN  dr01_reshuffle");
    run_program("dr01_reshuffle", ok);
    if (!(model.prog[3].first_issue_cycle > model.prog[2].last_write_cycle)) begin
      model.fail("younger FMA reader issued before the reshuffle wrote v8");
      ok = 1'b0;
    end
    if (!(model.prog[2].first_issue_cycle > model.read_cycle[1])) begin
      model.fail("reshuffle started before the older reader read v8");
      ok = 1'b0;
    end
    report("dr01_reshuffle", ok, "");
  endtask

  // Load waits for the reader's bank read, not its issue
  // Copies into scratch registers ordered like any other window entry
  task automatic test_scratch_copy();
    bit ok;
    vinsn_t v;
    model.knobs = default_knobs();
    model.prog.delete();
    add(lane_op(UNIT_INT, 0, 0, 8, 9, 10, 64), "vadd v8 e8");
    v = blank(UNIT_XLANE, 2, 16);
    v.op = uop_code_t'(XLN_RESHUFFLE);
    v.vd = opnd(NUM_VREGS, 2, 0);
    v.vs2 = opnd(8, 0, 0);
    add(v, "copy v8 into the first scratch register");
    add(lane_op(UNIT_FPU, 2, 0, 12, NUM_VREGS, NUM_VREGS, 16), "vfadd reads the copy");
    v.vs2 = opnd(9, 0, 0);
    add(v, "copy v9 over the first copy");
    add(lane_op(UNIT_FMA, 2, 0, 14, NUM_VREGS, 4, 16), "vfmul reads the second copy");
    $display("RUN  scratch_copy");
    run_program("scratch_copy", ok);
    if (!(model.prog[1].first_issue_cycle > model.prog[0].last_write_cycle)) begin
      model.fail("copy started before vadd wrote v8");
      ok = 1'b0;
    end
    if (!(model.prog[2].first_issue_cycle > model.prog[1].last_write_cycle)) begin
      model.fail("reader of the copy issued before the copy was written");
      ok = 1'b0;
    end
    if (!(model.prog[3].first_issue_cycle > model.read_cycle[2])) begin
      model.fail("second copy started before the older reader read the first");
      ok = 1'b0;
    end
    if (!(model.prog[4].first_issue_cycle > model.prog[3].last_write_cycle)) begin
      model.fail("reader of the second copy issued before it was written");
      ok = 1'b0;
    end
    report("scratch_copy", ok, "");
  endtask

  // Key register of a .vs form held as one register at LMUL 4
  task automatic test_crypto_key_span();
    bit ok;
    vinsn_t v;
    model.knobs = quiet_knobs();
    model.knobs.fma_read_delay = 25;
    model.prog.delete();
    add(lane_op(UNIT_INT, 2, 0, 1, 3, 4, 16), "vadd.vv v1 (key)");
    add(lane_op(UNIT_FMA, 2, 0, 2, 5, 6, 16), "vfmul.vv v2, slow");
    v = blank(UNIT_XLANE, 2, 64);
    v.op = uop_code_t'(XLN_AESEM_VS);
    v.vd = opnd(16, 2, 2);
    v.vs2 = opnd(1, 2, 0);
    v.vd_is_src = 1'b1;
    add(v, "vaesem.vs v16,v1 m4");
    add(lane_op(UNIT_INT, 2, 0, 1, 7, 8, 16), "vadd.vv v1 after the key read");
    $display("RUN  crypto_key_span");
    run_program("crypto_key_span", ok);
    $display("  key written at %0d, v2 written at %0d, vaesem.vs sent at %0d, next v1 writer at %0d",
             model.prog[0].last_write_cycle, model.prog[1].last_write_cycle,
             model.prog[2].first_issue_cycle, model.prog[3].first_issue_cycle);
    if (!(model.prog[2].first_issue_cycle > model.prog[0].last_write_cycle)) begin
      model.fail("vaesem.vs sent before its key register was written");
      ok = 1'b0;
    end
    if (!(model.prog[2].first_issue_cycle < model.prog[1].last_write_cycle)) begin
      model.fail("vaesem.vs waited for a writer of v2, outside its one-register key");
      ok = 1'b0;
    end
    if (!(model.prog[3].first_issue_cycle > model.prog[2].first_issue_cycle)) begin
      model.fail("younger writer of the key register issued before vaesem.vs was sent");
      ok = 1'b0;
    end
    report("crypto_key_span", ok, "");
  endtask

  task automatic test_dr02();
    bit ok;
    model.knobs = quiet_knobs();
    model.knobs.fma_read_delay = 25;
    model.prog.delete();
    add(lane_op(UNIT_FMA, 2, 0, 16, -1, 8, 16, 1), "vfmacc.vf v16,f,v8");
    add(mem_op(UNIT_LOAD, 2, 0, 8, 16), "vle32 v8");
    $display("RUN  dr02_read_progress");
    run_program("dr02_read_progress", ok);
    $display("  reader issued at %0d, read v8 at %0d, load granted at %0d",
             model.prog[0].first_issue_cycle, model.read_cycle[0], model.prog[1].first_issue_cycle);
    if (!(model.prog[1].first_issue_cycle > model.read_cycle[0])) begin
      model.fail("load granted before the older reader's bank read");
      ok = 1'b0;
    end
    report("dr02_read_progress", ok, "");
  endtask

  // LMUL=8 producer, LMUL=4 consumer of its upper half
  task automatic test_dr03();
    bit ok;
    int gap;
    model.knobs = quiet_knobs();
    model.prog.delete();
    add(lane_op(UNIT_FMA, 2, 3, 8, 16, 24, 128), "vfmacc v8 m8");
    add(lane_op(UNIT_FPU, 2, 2, 0, 12, 12, 64), "vfadd v0,v12,v12 m4");
    $display("RUN  dr03_word_offset");
    run_program("dr03_word_offset", ok);
    gap = model.prog[1].first_issue_cycle - model.grant_cycle(24);
    $display("  consumer of word 24 issued %0d cycles after its writeback grant", gap);
    if (gap != 2) begin
      model.fail($sformatf("consumer issued %0d cycles after word 24 was granted", gap));
      ok = 1'b0;
    end
    report("dr03_word_offset", ok, "");
  endtask

  // Mask destination written once, consumers wait for all of it
  task automatic test_dr04();
    bit ok;
    vinsn_t v;
    model.knobs = default_knobs();
    model.prog.delete();
    v = blank(UNIT_FPU, 2, 128);
    v.vd = opnd(0, 2, 0, 1);
    v.vs2 = opnd(8, 2, 3);
    v.scalar_op = 1'b1;
    v.mask_dst = 1'b1;
    add(v, "vmflt.vf v0,v8 e32 m8");
    v = lane_op(UNIT_FPU, 2, 0, 16, 17, 18, 16);
    v.vm = 1'b0;
    add(v, "masked vfadd");
    v = blank(UNIT_XLANE, 0, 128);
    v.op = uop_code_t'(XLN_CPOP);
    v.vs2 = opnd(0, 0, 0, 1);
    add(v, "vcpop.m v0");
    v = blank(UNIT_INT, 0, 512);
    v.vd = opnd(1, 0, 0, 1);
    v.vs2 = opnd(8, 0, 3);
    v.scalar_op = 1'b1;
    v.mask_dst = 1'b1;
    add(v, "vmseq.vx v1,v8 e8 m8");
    v = blank(UNIT_INT, 0, 512);
    v.vd = opnd(2, 0, 0, 1);
    v.vs1 = opnd(1, 0, 0, 1);
    v.vs2 = opnd(1, 0, 0, 1);
    v.mask_dst = 1'b1;
    add(v, "vmand.mm v2,v1,v1");
    $display("RUN  dr04_mask_once");
    run_program("dr04_mask_once", ok);
    if (model.prog[0].uops.size() != 16 || !(model.prog[1].first_issue_cycle > model.prog[0].last_write_cycle)
        || !(model.prog[2].first_issue_cycle > model.prog[0].last_write_cycle)) begin
      model.fail("mask consumer issued before the whole mask was written");
      ok = 1'b0;
    end
    if (!(model.prog[4].first_issue_cycle > model.prog[3].last_write_cycle)) begin
      model.fail("mask logical consumer issued before both mask words were written");
      ok = 1'b0;
    end
    report("dr04_mask_once", ok, "");
  endtask

  // Mask instructions take the accumulator in program order
  task automatic test_mask_order();
    bit ok;
    vinsn_t v;
    model.knobs = quiet_knobs();
    model.knobs.fma_read_delay = 40;
    model.prog.delete();
    add(lane_op(UNIT_FMA, 2, 0, 20, 21, 22, 16), "slow vfmul v20");
    add(lane_op(UNIT_FPU, 2, 0, 23, 20, 20, 16), "vfadd v23,v20,v20 holds the FPU stream");
    v = blank(UNIT_FPU, 2, 16);
    v.vd = opnd(12, 2, 0, 1);
    v.vs2 = opnd(20, 2, 0);
    v.scalar_op = 1'b1;
    v.mask_dst = 1'b1;
    add(v, "vmflt.vf v12,v20");
    v = blank(UNIT_INT, 0, 512);
    v.vd = opnd(1, 0, 0, 1);
    v.vs2 = opnd(8, 0, 3);
    v.scalar_op = 1'b1;
    v.mask_dst = 1'b1;
    add(v, "vmseq.vx v1,v8 e8 m8 reads v12");
    $display("RUN  mask_order");
    run_program("mask_order", ok);
    if (!(model.prog[3].first_issue_cycle > model.prog[2].last_write_cycle)) begin
      model.fail("younger mask instruction took the accumulator first");
      ok = 1'b0;
    end
    report("mask_order", ok, "");
  endtask

  // Unmasked lane write of v0 behind a masked FP64 divide
  task automatic test_v0_war_lane_writer();
    bit ok;
    vinsn_t v;
    int last_read_report;
    int gap;
    model.knobs = quiet_knobs();

    // Hold each FPU write for the 20-cycle FP64 divide latency
    model.knobs.fpu_write_delay = 18;
    model.prog.delete();
    v = lane_op(UNIT_FPU, 3, 3, 8, 16, 24, 64);
    v.op = uop_code_t'(FPU_DIV);
    v.vm = 1'b0;
    add(v, "vfdiv.vv v8,v24,v16,v0.t e64 m8");
    add(lane_op(UNIT_INT, 0, 0, 0, 1, 2, 64), "vadd.vv v0,v2,v1 e8 m1");
    $display("RUN  v0_war_lane_writer");
    run_program("v0_war_lane_writer", ok);

    // Count from the report of the divide's last bank read, which clears its v0 read
    last_read_report = model.read_cycle[0] + ReportDelay;
    gap = model.prog[1].first_issue_cycle - last_read_report;
    $display(
        "  divide read last at %0d and wrote last at %0d, v0 writer issued at %0d, %0d cycles after the read report",
        model.read_cycle[0], model.prog[0].last_write_cycle, model.prog[1].first_issue_cycle, gap);
    if (!(model.prog[1].first_issue_cycle > model.read_cycle[0])) begin
      model.fail("v0 writer issued before the masked divide's last read");
      ok = 1'b0;
    end
    if (gap > 2) begin
      model.fail($sformatf(
                 "v0 writer issued %0d cycles after the last read report, at most 2 allowed", gap));
      ok = 1'b0;
    end
    report("v0_war_lane_writer", ok, $sformatf("(%0d cycles after the last read report)", gap));
  endtask

  // vstart against the effective length
  task automatic test_dr08();
    bit ok;
    vinsn_t v;
    model.knobs = default_knobs();
    model.prog.delete();
    v = lane_op(UNIT_FPU, 2, 0, 4, 5, 6, 8);
    v.vstart = vl_t'(8);
    add(v, "vstart = vl");
    v = lane_op(UNIT_INT, 0, 2, 8, 12, 4, 0);
    add(v, "vl = 0");
    v = mem_op(UNIT_LOAD, 0, 3, 8, 4);
    v.evl = vl_t'(512);
    v.vstart = vl_t'(300);
    add(v, "vl8re8 vl=4 vstart=300");
    v = lane_op(UNIT_INT, 0, 2, 12, 4, 4, 100);
    v.vstart = vl_t'(40);
    add(v, "vadd e8 m4 vstart=40 vl=100");
    v = mem_op(UNIT_STORE, 1, 0, 3, 16);
    v.vstart = vl_t'(20);
    add(v, "store vstart past vl");
    $display("RUN  dr08_vstart_evl");
    run_program("dr08_vstart_evl", ok);
    if (model.prog[0].uops.size() != 0 || model.prog[1].uops.size() != 0 || model.prog[2].grants.size() != 7
        || model.prog[2].grants[0] != 16 + 9 || model.prog[3].uops[0].eg != 1) begin
      model.fail("unexpected micro-op ranges for vstart and evl");
      ok = 1'b0;
    end
    report("dr08_vstart_evl", ok, $sformatf(
           "(%0d grants for the resumed whole-register load)", model.prog[2].grants.size()));
  endtask

  // Segment accesses walk every field of one EG before the next EG
  task automatic test_segment_order();
    bit ok;
    vinsn_t v;
    int want_grants[$];
    int want_egs[$];
    int want_reads[$];
    model.knobs = default_knobs();
    model.knobs.ldw_count_pct = 30;
    model.prog.delete();

    // Three fields of two registers from v8, resumed at element 9
    v = mem_op(UNIT_LOAD, 2, 1, 8, 32);
    v.nf = 3'd2;
    v.vstart = vl_t'(9);
    add(v, "vlseg3e32 m2 v8 vstart=9");
    want_grants = '{17, 21, 25, 18, 22, 26, 19, 23, 27};
    want_egs = '{1, 5, 9, 2, 6, 10, 3, 7, 11};

    // Readers of field 1 and field 2 wait for the load
    add(lane_op(UNIT_INT, 2, 1, 4, 10, 12, 32), "vadd v4,v10,v12 m2");

    // Eight fields of a fractional group, one register each, masked
    v = mem_op(UNIT_STORE, 0, 0, 16, 10);
    v.nf = 3'd7;
    v.vm = 1'b0;
    add(v, "vsseg8e8 mf2 v16 masked");
    want_reads = '{0, 1, 32, 34, 36, 38, 40, 42, 44, 46};

    // Indexed segment load, all index words before the fields
    v = mem_op(UNIT_LOAD, 3, 0, 24, 8);
    v.nf = 3'd1;
    v.vs2 = opnd(30, 3, 1);
    add(v, "vluxseg2ei64 v24 index v30 m2");

    // Store of two fields that a later load overwrites
    v = mem_op(UNIT_STORE, 1, 1, 8, 20);
    v.nf = 3'd1;
    add(v, "vsseg2e16 m2 v8");
    add(mem_op(UNIT_LOAD, 1, 2, 8, 64), "vle16 m4 v8");
    $display("RUN  segment_order");
    run_program("segment_order", ok);

    // Check the expected order against hand-worked word numbers
    if (model.prog[0].grants.size() != want_grants.size()) begin
      model.fail($sformatf(
                 "segment load expects %0d grants, hand count %0d",
                 model.prog[0].grants.size(),
                 want_grants.size()
                 ));
    end else begin
      foreach (want_grants[i]) begin
        if (model.prog[0].grants[i] != want_grants[i] || model.prog[0].grant_egs[i] != want_egs[i])
        begin
          model.fail($sformatf(
                     "segment grant %0d expects eg %0d word %0d, hand values %0d %0d",
                     i,
                     model.prog[0].grant_egs[i],
                     model.prog[0].grants[i],
                     want_egs[i],
                     want_grants[i]
                     ));
        end
      end
    end
    foreach (want_reads[i]) begin
      if (i >= model.prog[2].reads.size() || model.prog[2].reads[i].word != want_reads[i]
          || model.prog[2].reads[i].eg != ((i < 2) ? i : want_reads[i] - 32)) begin
        model.fail($sformatf("segment store read %0d differs from hand value %0d", i, want_reads[i]
                   ));
      end
    end
    if (model.prog[3].reads.size() != 2 || model.prog[3].reads[1].word != 61
        || model.prog[3].grants.size() != 4 || model.prog[3].grants[1] != 50
        || model.prog[3].grant_egs[1] != 2 || model.prog[3].grants[2] != 49) begin
      model.fail("indexed segment load differs from the hand-worked order");
    end
    ok = (model.errors == 0);
    report("segment_order", ok, $sformatf("(%0d cycles)", model.cyc));
  endtask

  // Groups of different LMUL that overlap
  task automatic test_mixed_lmul();
    bit ok;
    vinsn_t v;
    model.knobs = default_knobs();
    model.prog.delete();
    add(lane_op(UNIT_INT, 1, 1, 8, 4, 6, 64), "vadd v8 m2");
    add(lane_op(UNIT_FPU, 1, 0, 2, 9, 9, 32), "reads v9 m1");
    add(lane_op(UNIT_FMA, 2, 0, 9, 10, 11, 16, 1), "writes v9 m1");
    add(lane_op(UNIT_INT, 3, 2, 12, 8, 8, 32), "reads v8-v11 m4");
    add(mem_op(UNIT_STORE, 2, 3, 8, 128), "vse32 v8 m8");
    add(mem_op(UNIT_LOAD, 3, 1, 10, 16), "vle64 v10 m2");

    // Widening into the highest part of its own source
    v = blank(UNIT_INT, 1, 32);
    v.vd = opnd(8, 2, 1);
    v.vs1 = opnd(9, 1, 0);
    v.vs2 = opnd(9, 1, 0);
    v.wide_dst = 1'b1;
    add(v, "vwadd v8,v9,v9");

    // Narrowing into the lowest part of its own source
    v = blank(UNIT_INT, 1, 32);
    v.vd = opnd(8, 1, 0);
    v.vs1 = opnd(12, 1, 0);
    v.vs2 = opnd(8, 2, 1);
    v.narrow = 1'b1;
    add(v, "vnsrl v8,v8,v12");
    add(lane_op(UNIT_INT, 1, 0, 13, 8, 9, 32), "reads v8,v9");
    $display("RUN  mixed_lmul");
    run_program("mixed_lmul", ok);
    report("mixed_lmul", ok, "");
  endtask

  // Folds and combines of split reductions
  task automatic test_reduction_fold();
    bit ok;
    vinsn_t red;
    model.knobs = default_knobs();
    model.prog.delete();
    acc_next = 0;
    add(lane_op(UNIT_FMA, 2, 3, 8, 16, 24, 128), "vfmul v8 m8");
    red = blank(UNIT_XLANE, 2, 128);
    red.op = uop_code_t'(XLN_RED_FUSUM);
    red.vd = opnd(1, 2, 0);
    red.vs1 = opnd(2, 2, 0);
    red.vs2 = opnd(8, 2, 3);
    add_reduction(red, UNIT_FPU, 0, "vfredusum m8");
    add(lane_op(UNIT_INT, 2, 0, 8, 3, 4, 16), "vadd overwrites v8");
    red = blank(UNIT_XLANE, 1, 37);
    red.op = uop_code_t'(XLN_RED_FWUSUM);
    red.vd = opnd(5, 2, 0);
    red.vs1 = opnd(1, 2, 0);
    red.vs2 = opnd(12, 1, 2);
    red.vm = 1'b0;
    red.wide_dst = 1'b1;
    add_reduction(red, UNIT_FPU, 1, "masked vfwredusum m4");
    red = blank(UNIT_XLANE, 0, 0);
    red.op = uop_code_t'(XLN_RED_MAX);
    red.vd = opnd(6, 0, 0);
    red.vs1 = opnd(6, 0, 0);
    red.vs2 = opnd(16, 0, 1);
    add_reduction(red, UNIT_INT, 0, "vredmax at vl 0");
    red = blank(UNIT_XLANE, 3, 3);
    red.op = uop_code_t'(XLN_RED_AND);
    red.vd = opnd(7, 3, 0);
    red.vs1 = opnd(5, 3, 0);
    red.vs2 = opnd(20, 3, 0);
    add_reduction(red, UNIT_INT, 0, "vredand reuses the second accumulator");
    $display("RUN  reduction_fold");
    run_program("reduction_fold", ok);
    if (!(model.prog[2].first_issue_cycle > model.prog[1].last_write_cycle)
        || !(model.prog[5].first_issue_cycle > model.prog[4].last_write_cycle)) begin
      model.fail("combine started before its fold wrote the accumulator for the last time");
      ok = 1'b0;
    end
    if (!(model.prog[8].first_issue_cycle > model.prog[5].first_issue_cycle)) begin
      model.fail("second use of an accumulator started before the older combine read it");
      ok = 1'b0;
    end
    if (model.prog[6].uops.size() != 0 || !model.prog[6].completed) begin
      model.fail("fold at vl 0 issued micro-ops or never completed");
      ok = 1'b0;
    end
    report("reduction_fold", ok, "");
  endtask

  function automatic bit selected(string test_name);
    string only;
    if (!$value$plusargs("test=%s", only)) return 1'b1;
    return only == test_name;
  endfunction

  // SGEMM inner loop: one B row load and eight vfmacc.vf per iteration
  task automatic test_sgemm(bit widening);
    bit ok;
    int busy_pct;
    string test_name;
    test_name   = widening ? "sgemm_vfwmacc" : "sgemm_vfmacc";
    model.knobs = quiet_knobs();
    model.prog.delete();
    for (int i = 0; i < 64; i++) begin
      int b;
      b = 8 + (i % 2);
      if (widening) begin
        vinsn_t v;
        add(mem_op(UNIT_LOAD, 1, 0, b, 32), "vle16 B");
        for (int acc = 0; acc < 4; acc++) begin
          v = blank(UNIT_FMA, 1, 32);
          v.vd = opnd(16 + 2 * acc, 2, 1);
          v.vs2 = opnd(b, 1, 0);
          v.scalar_op = 1'b1;
          v.wide_dst = 1'b1;
          v.vd_is_src = 1'b1;
          add(v, "vfwmacc.vf");
        end
      end else begin
        add(mem_op(UNIT_LOAD, 2, 0, b, 16), "vle32 B");
        for (int acc = 0; acc < 8; acc++) begin
          add(lane_op(UNIT_FMA, 2, 0, 16 + acc, -1, b, 16, 1), "vfmacc.vf");
        end
      end
    end
    $display("RUN  %s", test_name);
    run_program(test_name, ok);
    busy_pct = (100 * model.fma_uops) / (model.fma_last_cycle - model.fma_first_cycle + 1);
    $display("  %s: %0d FMA uops in %0d cycles, FMA port busy %0d%%", test_name, model.fma_uops,
             model.fma_last_cycle - model.fma_first_cycle + 1, busy_pct);
    if (busy_pct < 90) begin
      model.fail($sformatf("FMA port busy %0d%%, below 90%%", busy_pct));
      ok = 1'b0;
    end
    report(test_name, ok, $sformatf("(FMA busy %0d%%)", busy_pct));
  endtask

  // Reset in the middle of traffic, then run a fresh program
  task automatic test_reset_mid_traffic();
    knobs_t k;
    bit ok;
    k = default_knobs();
    k.abandon_after = 400;
    model.knobs = k;
    void'($urandom(77));
    model.prog.delete();
    for (int i = 0; i < 300; i++) add_random();
    $display("RUN  reset_mid_traffic");
    run_program("reset_mid_traffic", ok);
    k.abandon_after = 0;
    model.knobs = k;
    model.prog.delete();
    for (int i = 0; i < 200; i++) add_random();
    run_program("reset_mid_traffic", ok);
    report("reset_mid_traffic", ok, $sformatf("(%0d cycles after the reset)", model.cyc));
  endtask

  // Stop after the first failed test under +stop_on_fail
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(posedge clk) begin
    if (stop_on_fail && tests_failed != 0) begin
      $display("%0d passed, %0d failed", tests_passed, tests_failed);
      $fatal(1, "sequencer: stopped at the first failure");
    end
  end

  initial begin
    model = new();
    void'($value$plusargs("trace_iid=%d", model.trace_iid));
    seed_offset = 0;
    void'($value$plusargs("seed_offset=%d", seed_offset));
    tests_passed = 0;
    tests_failed = 0;
    running = 1'b0;
    rst_n = 1'b0;
    $display("Sequencer unit tests");
    if (selected("chaining")) test_chaining();
    if (selected("dr01_reshuffle")) test_dr01();
    if (selected("scratch_copy")) test_scratch_copy();
    if (selected("dr02_read_progress")) test_dr02();
    if (selected("dr03_word_offset")) test_dr03();
    if (selected("dr04_mask_once")) test_dr04();
    if (selected("dr08_vstart_evl")) test_dr08();
    if (selected("mask_order")) test_mask_order();
    if (selected("v0_war_lane_writer")) test_v0_war_lane_writer();
    if (selected("mixed_lmul")) test_mixed_lmul();
    if (selected("segment_order")) test_segment_order();
    if (selected("reduction_fold")) test_reduction_fold();
    if (selected("sgemm_vfmacc")) test_sgemm(1'b0);
    if (selected("sgemm_vfwmacc")) test_sgemm(1'b1);
    if (selected("reset_mid_traffic")) test_reset_mid_traffic();
    if (selected("crypto_key_span")) test_crypto_key_span();
    begin
      knobs_t k;
      k = default_knobs();
      if (selected("random_plain")) test_random("random_plain", 600, 101, k);
      k.discard_per_mille = 25;
      k.lsu_ready_pct = 50;
      if (selected("random_discard")) test_random("random_discard", 600, 102, k);
      k = default_knobs();
      k.read_jitter = 8;
      k.write_jitter = 6;
      k.store_cut_pct = 10;
      k.permit_pct = 30;
      k.ldw_count_pct = 40;
      if (selected("random_skew")) test_random("random_skew", 600, 103, k);
      k = default_knobs();
      k.discard_per_mille = 40;
      k.permit_pct = 25;
      k.store_cut_pct = 5;
      if (selected("random_discard_heavy")) test_random("random_discard_heavy", 600, 105, k);
      k = quiet_knobs();
      if (selected("random_fast")) test_random("random_fast", 600, 104, k);
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
