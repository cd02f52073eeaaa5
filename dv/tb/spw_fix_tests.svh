// Directed tests of design fixes and of weak spots that mutants showed, included in tb_top

  // ---------------------------------------------------------------------------
  // Read slots recycled under a one-cycle memory
  // ---------------------------------------------------------------------------

  // Count slots that are allocated again in the cycle after their release, and reads of such a
  // slot that go out on AR within three cycles of the release. The probe samples at the falling
  // edge, where every signal of the cycle is settled.
  bit reuse_probe = 1'b0;
  int unsigned reuse_count = 0;
  int unsigned reuse_sent_count = 0;
  int unsigned reuse_late_count = 0;
  bit reuse_freed_q = 1'b0;
  int unsigned reuse_slot_q = 0;
  int unsigned reuse_age_q = 0;
  int unsigned reuse_watch_slot = 0;

  always @(negedge clk) begin
    if (reuse_probe) begin
      if (reuse_age_q != 0) begin
        if (u_vpu.u_lsu.u_load.ar_valid_o
            && int'(u_vpu.u_lsu.u_load.ar_o.id) == int'(reuse_watch_slot)) begin
          reuse_sent_count++;
          reuse_age_q = 0;
        end else begin
          reuse_age_q--;
          if (reuse_age_q == 0) reuse_late_count++;
        end
      end
      if (reuse_freed_q && u_vpu.u_lsu.u_load.slot_alloc
          && int'(u_vpu.u_lsu.u_load.alloc_slot) == int'(reuse_slot_q)) begin
        reuse_count++;
        reuse_watch_slot = reuse_slot_q;
        reuse_age_q = 2;
      end
      reuse_freed_q = u_vpu.u_lsu.u_load.free_fire;
      reuse_slot_q  = int'(u_vpu.u_lsu.u_load.slot_head_q);
    end
  end

  // Add one round of LMUL=8 loads whose lane writes wait behind a chain on a divide
  function automatic void add_slot_reuse_round(ref tb_program_t stream, input longint unsigned area);
    int unsigned offset;
    offset = 4 * gen.rnd(8);
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vfdiv.vv", 8, 24, 24));
    stream.push_back(v_op("vfadd.vv", 0, 8, 16));

    // Fill the ring with two held loads, so every grant frees a slot that the third load takes
    // at once. Element-wise loads and loads behind the store come last, because they would stop
    // the reads of everything behind them.
    stream.push_back(vle(32, 16, area + offset));
    stream.push_back(vle(32, 24, area + 1024 + 4));
    stream.push_back(vle(32, 16, area + 512 + offset));
    stream.push_back(vse(32, 0, area + 2048));
    stream.push_back(v_op("vxor.vv", 8, 16, 0));
    stream.push_back(vlse(32, 24, area + 8, 36));
    stream.push_back(vle(32, 0, area + 2048 + offset));
  endfunction

  task automatic test_fast_slot_reuse();
    tb_program_t stream;
    $display("  LMUL=8 loads held behind a divide chain, AXI memory answering in one cycle");
    setup_perf_env();
    u_mem.set_fixed_latency(1);
    add_prologue(stream);
    for (int round = 0; round < 8; round++) begin
      add_slot_reuse_round(stream, DataBase + (round % 6) * 4096);
      if (round % 4 == 3) add_dump(stream);
    end
    reuse_probe = 1'b1;
    run_program(stream);
    reuse_probe = 1'b0;
    $display("  %0d read slots taken again in the cycle after their release, %0d of them sent",
             reuse_count, reuse_sent_count);
    $display("  within three cycles of the release, %0d later", reuse_late_count);
    if (reuse_count == 0 || reuse_sent_count == 0) begin
      mismatch("no read slot was taken and sent again right after its release");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Masked-off elements on a faulting page
  // ---------------------------------------------------------------------------

  // Unit-stride accesses of 32 elements that straddle a page boundary, with every element on the
  // faulting page masked off. Masked-off elements raise no exception (RISC-V "V" vector
  // extension 1.0, section 7.4), so none of the four may trap. In the first two the masked-off
  // elements lead, and active elements follow on the next page. In the last two the active
  // elements lead, and no active element follows the page boundary at all.
  task automatic test_masked_fault_inactive();
    tb_program_t stream;
    $display("  masked unit-stride loads and stores across a page boundary, faulting page all masked off");
    setup_random_env();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 32, 1));
    stream.push_back(vid(4));
    stream.push_back(v_op("vmsgtu.vi", 0, 4, 15));
    stream.push_back(vle(32, 8, DataBase + 3 * 4096 - 64, 1'b1));
    stream.push_back(vse(32, 12, DataBase + 6 * 4096 - 64, 1'b1));
    stream.push_back(v_op("vmsleu.vi", 0, 4, 15));
    stream.push_back(vle(32, 16, DataBase + 9 * 4096 - 64, 1'b1));
    stream.push_back(vse(32, 20, DataBase + 12 * 4096 - 64, 1'b1));
    stream.push_back(vle(32, 24, DataBase + 6 * 4096 - 64));
    add_dump(stream);
    u_tlb.set_fault((DataBase >> PAGE_BITS) + 2, 1);
    u_tlb.set_fault((DataBase >> PAGE_BITS) + 5, 1, 1'b1);
    u_tlb.set_fault((DataBase >> PAGE_BITS) + 9, 1);
    u_tlb.set_fault((DataBase >> PAGE_BITS) + 12, 1, 1'b1);
    run_program(stream);
    if (u_core.trap_count != 0) mismatch($sformatf("%0d traps, none expected", u_core.trap_count));
  endtask

  task automatic run_fix_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "fast_slot_reuse": test_fast_slot_reuse();
      "masked_fault_inactive": test_masked_fault_inactive();
      default: found = 1'b0;
    endcase
  endtask
