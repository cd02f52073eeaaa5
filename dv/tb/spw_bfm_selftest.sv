// Self-test of the AXI and TLB models

module spw_bfm_selftest;

  import spw_pkg::*;
  import spw_if_pkg::*;

  localparam int unsigned Blocks = 64;
  localparam longint unsigned Base = 64'h0000_8000_0000;
  localparam longint unsigned ErrBase = Base + 64'h300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  axi_req_t axi_req;
  axi_resp_t axi_resp;
  logic tlb_req_valid;
  logic tlb_req_ready;
  tlb_req_t tlb_req;
  logic tlb_resp_valid;
  tlb_resp_t tlb_resp;

  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  byte unsigned shadow[longint unsigned];
  int unsigned read_returns[32];
  logic [1:0] read_resp[32];
  logic [255:0] read_data[32];
  int unsigned b_returns[32];
  logic [1:0] b_resp[32];
  longint unsigned cycle = 0;
  longint unsigned first_r_cycle = 0;
  longint unsigned ar_cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle++;

  spw_axi_mem_bfm u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_req_i(axi_req),
      .axi_resp_o(axi_resp)
  );

  spw_tlb_bfm u_tlb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(tlb_req_valid),
      .req_ready_o(tlb_req_ready),
      .req_i(tlb_req),
      .resp_valid_o(tlb_resp_valid),
      .resp_o(tlb_resp)
  );

  // Collect responses
  always @(posedge clk) begin
    if (rst_n && axi_resp.r_valid && axi_req.r_ready) begin
      read_returns[axi_resp.r.id]++;
      read_resp[axi_resp.r.id] = axi_resp.r.resp;
      read_data[axi_resp.r.id] = axi_resp.r.data;
      if (first_r_cycle == 0) first_r_cycle = cycle;
    end
    if (rst_n && axi_resp.b_valid && axi_req.b_ready) begin
      b_returns[axi_resp.b.id]++;
      b_resp[axi_resp.b.id] = axi_resp.b.resp;
    end
  end

  function automatic byte unsigned expect_byte(longint unsigned addr);
    if (shadow.exists(addr)) return shadow[addr];
    return u_mem.fill_byte(addr);
  endfunction

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("  mismatch: %s", what);
    end
  endtask

  // Send one AR and wait for its handshake
  task automatic send_ar(int unsigned id, longint unsigned addr);
    bit ready;
    @(negedge clk);
    axi_req.ar = '0;
    axi_req.ar.id = axi_id_t'(id);
    axi_req.ar.addr = axi_addr_t'(addr);
    axi_req.ar.size = 3'd5;
    axi_req.ar.burst = AXI_BURST_INCR;
    axi_req.ar_valid = 1'b1;
    do begin
      ready = axi_resp.ar_ready;
      @(negedge clk);
    end while (!ready);
    axi_req.ar_valid = 1'b0;
  endtask

  // Send one write burst, address then data
  task automatic send_write(int unsigned id, longint unsigned addr, int unsigned beats);
    bit ready;
    @(negedge clk);
    axi_req.aw = '0;
    axi_req.aw.id = axi_id_t'(id);
    axi_req.aw.addr = axi_addr_t'(addr);
    axi_req.aw.len = 8'(beats - 1);
    axi_req.aw.size = 3'd5;
    axi_req.aw.burst = AXI_BURST_INCR;
    axi_req.aw_valid = 1'b1;
    do begin
      ready = axi_resp.aw_ready;
      @(negedge clk);
    end while (!ready);
    axi_req.aw_valid = 1'b0;
    for (int beat = 0; beat < beats; beat++) begin
      axi_data_t data;
      axi_strb_t strb;
      for (int i = 0; i < 32; i++) begin
        data[i*8+:8] = 8'($urandom);
        strb[i] = ($urandom % 4) != 0;
        if (strb[i] && !u_mem.byte_error(addr + beat * 32 + i)) begin
          shadow[addr+beat*32+i] = data[i*8+:8];
        end
      end
      axi_req.w.data  = data;
      axi_req.w.strb  = strb;
      axi_req.w.last  = beat == beats - 1;
      axi_req.w_valid = 1'b1;
      do begin
        ready = axi_resp.w_ready;
        @(negedge clk);
      end while (!ready);
      axi_req.w_valid = 1'b0;
    end
  endtask

  task automatic finish_case(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
    errors = 0;
  endtask

  // Writes then reads under random latency, backpressure and reordering
  task automatic case_random_traffic();
    bit ok;
    $display("case axi_random: bursts and single reads with backpressure");
    u_mem.set_latency(1, 25);
    u_mem.set_backpressure(30, 30, 30, 30, 30);
    u_mem.set_reorder(1'b1);
    u_mem.add_error_range(ErrBase, ErrBase + 63, AXI_RESP_SLVERR);
    foreach (b_returns[i]) b_returns[i] = 0;
    for (int id = 0; id < 8; id++) send_write(id, Base + id * 256, 8);
    u_mem.wait_idle(2000, ok);
    check(ok, "writes did not drain");
    for (int id = 0; id < 8; id++) begin
      longint unsigned addr = Base + id * 256;
      bit expect_err = (addr <= ErrBase + 63) && (ErrBase <= addr + 255);
      check(b_returns[id] == 1, $sformatf("write id %0d got %0d responses", id, b_returns[id]));
      check((b_resp[id] != AXI_RESP_OKAY) == expect_err, $sformatf(
            "write id %0d resp %0d", id, b_resp[id]));
    end
    foreach (read_returns[i]) read_returns[i] = 0;
    for (int block = 0; block < Blocks; block += 32) begin
      for (int id = 0; id < 32; id++) send_ar(id, Base + (block + id) * 32);
      u_mem.wait_idle(2000, ok);
      check(ok, "reads did not drain");
      for (int id = 0; id < 32; id++) begin
        longint unsigned addr = Base + (block + id) * 32;
        check(read_returns[id] == 1, $sformatf("read id %0d got %0d beats", id, read_returns[id]));
        read_returns[id] = 0;
        if (u_mem.byte_error(addr)) begin
          check(read_resp[id] == AXI_RESP_SLVERR, $sformatf("read %h not SLVERR", addr));
        end else begin
          for (int i = 0; i < 32; i++) begin
            check(read_data[id][i*8+:8] == expect_byte(addr + i), $sformatf(
                  "read %h byte %0d", addr, i));
          end
        end
      end
    end
    u_mem.clear_error_ranges();
    finish_case("axi_random");
  endtask

  // One read at fixed latency 30
  task automatic case_fixed_latency();
    bit ok;
    $display("case axi_fixed: 30-cycle latency");
    u_mem.set_fixed_latency(30);
    repeat (2) @(posedge clk);
    first_r_cycle = 0;
    send_ar(3, Base);
    ar_cycle = cycle;
    u_mem.wait_idle(100, ok);
    check(ok, "read did not drain");
    check(first_r_cycle - ar_cycle == 30, $sformatf("latency %0d", first_r_cycle - ar_cycle));
    finish_case("axi_fixed");
  endtask

  // Lookups in order with faults and the default latency
  task automatic case_tlb();
    longint unsigned vpns[$];
    int unsigned answered = 0;
    $display("case tlb: ordered lookups with faults");
    u_tlb.set_backpressure(25);
    u_tlb.set_fault(64'h123, 1);
    u_tlb.set_fault(64'h124, 2, 1'b1);
    for (int i = 0; i < 40; i++) vpns.push_back(64'h120 + (i % 8));
    fork
      begin
        foreach (vpns[i]) begin
          bit ready;
          @(negedge clk);
          tlb_req_valid = 1'b1;
          tlb_req.vpn = VPN_W'(vpns[i]);
          tlb_req.is_store = i[0];
          do begin
            ready = tlb_req_ready;
            @(negedge clk);
          end while (!ready);
          tlb_req_valid = 1'b0;
        end
      end
      begin
        while (answered < vpns.size()) begin
          @(negedge clk);
          if (tlb_resp_valid) begin
            longint unsigned paddr;
            int expect_fault;
            expect_fault = u_tlb.translate(vpns[answered] << 12, answered[0], paddr);
            check(tlb_resp.ppn == PPN_W'(paddr >> 12), $sformatf("ppn of lookup %0d", answered));
            check(int'(tlb_resp.fault) == expect_fault, $sformatf("fault of lookup %0d", answered));
            answered++;
          end
        end
      end
    join
    check(u_tlb.idle(), "tlb not idle");
    u_tlb.set_backpressure(0);
    finish_case("tlb");
  endtask

  initial begin
    $display("bfm self-test");
    axi_req = '0;
    tlb_req_valid = 1'b0;
    tlb_req = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    axi_req.r_ready <= 1'b1;
    axi_req.b_ready <= 1'b1;
    repeat (2) @(posedge clk);
    case_random_traffic();
    case_fixed_latency();
    case_tlb();
    $display("%0d cycles, %0d reads, %0d writes, %0d error responses", cycle, u_mem.read_count,
             u_mem.write_count, u_mem.error_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "bfm self-test failed");
    $finish;
  end

endmodule
