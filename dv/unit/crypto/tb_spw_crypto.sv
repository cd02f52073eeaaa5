// Crypto core testbench

module tb_spw_crypto;
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_crypto_pkg::*;
  import spw_ref_crypto_pkg::*;

  localparam int unsigned NumCores = 5;
  localparam int unsigned GroupW = 128;
  localparam int unsigned ResetCycles = 3;

  typedef enum int {
    CORE_AES   = 0,
    CORE_SHA2  = 1,
    CORE_SM3   = 2,
    CORE_SM4   = 3,
    CORE_GHASH = 4
  } core_e;

  typedef struct {
    crypto_eg_t expected;
    crypto_eg_t compare_mask;
    longint unsigned cycle;
    crypto_req_t req;
  } pending_t;

  localparam string CoreNames[NumCores] = '{"aes", "sha2", "sm3", "sm4", "ghash"};
  localparam int unsigned Latencies[NumCores] = '{
      CRYPTO_AES_LATENCY,
      CRYPTO_SHA2_LATENCY,
      CRYPTO_SM3_LATENCY,
      CRYPTO_SM4_LATENCY,
      CRYPTO_GHASH_LATENCY
  };

  logic clk;
  logic rst_n;
  logic [NumCores-1:0] valid_in;
  crypto_req_t req_in[NumCores];
  logic [NumCores-1:0] valid_out;
  crypto_eg_t result[NumCores];

  int unsigned random_count;
  int unsigned passed;
  int unsigned failed;
  int unsigned checked[NumCores];
  longint unsigned cycle;
  logic stop_on_fail;
  pending_t pending[NumCores][$];

  // Instantiate every core
  spw_crypto_aes u_aes (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[CORE_AES]),
      .req_i   (req_in[CORE_AES]),
      .valid_o (valid_out[CORE_AES]),
      .result_o(result[CORE_AES])
  );

  spw_crypto_sha2 u_sha2 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[CORE_SHA2]),
      .req_i   (req_in[CORE_SHA2]),
      .valid_o (valid_out[CORE_SHA2]),
      .result_o(result[CORE_SHA2])
  );

  spw_crypto_sm3 u_sm3 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[CORE_SM3]),
      .req_i   (req_in[CORE_SM3]),
      .valid_o (valid_out[CORE_SM3]),
      .result_o(result[CORE_SM3])
  );

  spw_crypto_sm4 u_sm4 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[CORE_SM4]),
      .req_i   (req_in[CORE_SM4]),
      .valid_o (valid_out[CORE_SM4]),
      .result_o(result[CORE_SM4])
  );

  spw_crypto_ghash u_ghash (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[CORE_GHASH]),
      .req_i   (req_in[CORE_GHASH]),
      .valid_o (valid_out[CORE_GHASH]),
      .result_o(result[CORE_GHASH])
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Pick an operation of a core
  function automatic void pick_operation(input core_e core, output xlane_op_e op, output ew_e sew);
    sew = EW32;
    unique case (core)
      CORE_AES: op = xlane_op_e'(int'(XLN_AESEF_VV) + $urandom_range(0, 10));
      CORE_SHA2: begin
        op  = xlane_op_e'(int'(XLN_SHA2MS) + $urandom_range(0, 2));
        sew = ($urandom_range(0, 1) == 1) ? EW64 : EW32;
      end
      CORE_SM3: op = ($urandom_range(0, 1) == 1) ? XLN_SM3C : XLN_SM3ME;
      CORE_SM4: op = xlane_op_e'(int'(XLN_SM4K) + $urandom_range(0, 2));
      default:  op = ($urandom_range(0, 1) == 1) ? XLN_GHSH : XLN_GMUL;
    endcase
  endfunction

  // Fill an operand, now and then with all zeros or all ones
  function automatic crypto_eg_t random_operand();
    crypto_eg_t value;
    unique case ($urandom_range(
        0, 9
    ))
      0: value = '0;
      1: value = '1;
      default: begin
        for (int word = 0; word < CRYPTO_EG_W / 32; word++) begin
          value[32*word+:32] = $urandom();
        end
      end
    endcase
    return value;
  endfunction

  function automatic crypto_req_t random_request(input core_e core);
    crypto_req_t req;
    xlane_op_e op;
    ew_e sew;
    pick_operation(core, op, sew);
    req.op   = op;
    req.sew  = sew;
    req.uimm = crypto_uimm_t'($urandom_range(0, 31));
    req.vd   = random_operand();
    req.vs2  = random_operand();
    req.vs1  = random_operand();
    return req;
  endfunction

  function automatic logic scalar_form(input xlane_op_e op);
    return op inside {XLN_AESEF_VS, XLN_AESEM_VS, XLN_AESDF_VS, XLN_AESDM_VS, XLN_AESZ_VS,
                      XLN_SM4R_VS};
  endfunction

  // Expect the reference result of every group in the request
  function automatic pending_t expect_result(input core_e core, input crypto_req_t req);
    pending_t entry;
    crypto_eg_t low;
    crypto_eg_t high;
    crypto_eg_t high_vs2;
    int unsigned sew_bits;
    sew_bits = 8 << req.sew;
    entry.req = req;
    entry.cycle = cycle;
    if (core inside {CORE_AES, CORE_SM4}) begin
      high_vs2 = scalar_form(req.op) ? crypto_eg_t'(req.vs2[GroupW-1:0]) :
          crypto_eg_t'(req.vs2[2*GroupW-1:GroupW]);
      low = crypto_eg(
          req.op,
          sew_bits,
          crypto_eg_t'(req.vd[GroupW-1:0]),
          crypto_eg_t'(req.vs2[GroupW-1:0]),
          crypto_eg_t'(req.vs1[GroupW-1:0]),
          req.uimm
      );
      high = crypto_eg(
          req.op,
          sew_bits,
          crypto_eg_t'(req.vd[2*GroupW-1:GroupW]),
          high_vs2,
          crypto_eg_t'(req.vs1[2*GroupW-1:GroupW]),
          req.uimm
      );
      entry.expected = {high[GroupW-1:0], low[GroupW-1:0]};
      entry.compare_mask = '1;
    end else if (core == CORE_SM3 || (core == CORE_SHA2 && req.sew == EW64)) begin
      entry.expected = crypto_eg(req.op, sew_bits, req.vd, req.vs2, req.vs1, req.uimm);
      entry.compare_mask = '1;
    end else begin
      entry.expected = crypto_eg(
          req.op,
          sew_bits,
          crypto_eg_t'(req.vd[GroupW-1:0]),
          crypto_eg_t'(req.vs2[GroupW-1:0]),
          crypto_eg_t'(req.vs1[GroupW-1:0]),
          req.uimm
      );
      entry.compare_mask = crypto_eg_t'({GroupW{1'b1}});
    end
    return entry;
  endfunction

  task automatic fail(input string message);
    failed++;
    $display("FAIL %s", message);
    if (stop_on_fail) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stopping on the first failure");
    end
  endtask

  // Record inputs and check outputs at every edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int core = 0; core < NumCores; core++) begin
      if (!rst_n) begin
        if (valid_out[core]) begin
          fail($sformatf("%s: valid_o during reset", CoreNames[core]));
        end
        continue;
      end
      if (valid_in[core]) begin
        pending[core].push_back(expect_result(core_e'(core), req_in[core]));
      end
      if (valid_out[core]) begin
        if (pending[core].size() == 0) begin
          fail($sformatf("%s: result without an operand", CoreNames[core]));
        end else begin
          pending_t entry;
          entry = pending[core].pop_front();
          if (cycle - entry.cycle != longint'(Latencies[core])) begin
            fail($sformatf(
                 "%s: %s latency %0d, expected %0d",
                 CoreNames[core],
                 entry.req.op.name(),
                 cycle - entry.cycle,
                 Latencies[core]
                 ));
          end else if ((result[core] & entry.compare_mask) != (entry.expected & entry.compare_mask)) begin
            fail($sformatf(
                 "%s: %s sew %0d uimm %0d vd %h vs2 %h vs1 %h: result %h, expected %h",
                 CoreNames[core],
                 entry.req.op.name(),
                 8 << entry.req.sew,
                 entry.req.uimm,
                 entry.req.vd,
                 entry.req.vs2,
                 entry.req.vs1,
                 result[core] & entry.compare_mask,
                 entry.expected & entry.compare_mask
                 ));
          end else begin
            passed++;
            checked[core]++;
          end
        end
      end
    end
  end

  // Drive one request, or an idle cycle
  task automatic send(input core_e core, input logic valid, input crypto_req_t req);
    valid_in[core] <= valid;
    req_in[core]   <= req;
    @(posedge clk);
  endtask

  // Sweep every round number of the instructions with an immediate
  task automatic sweep_immediates(input core_e core);
    xlane_op_e ops[$];
    unique case (core)
      CORE_AES: ops = '{XLN_AESKF1, XLN_AESKF2};
      CORE_SM3: ops = '{XLN_SM3C};
      CORE_SM4: ops = '{XLN_SM4K};
      default:  ops = '{};
    endcase
    foreach (ops[index]) begin
      for (int uimm = 0; uimm < 32; uimm++) begin
        for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
          crypto_req_t req;
          req = random_request(core);
          req.op = ops[index];
          req.sew = EW32;
          req.uimm = crypto_uimm_t'(uimm);
          send(core, 1'b1, req);
        end
      end
    end
    send(core, 1'b0, random_request(core));
  endtask

  // Send random requests, back to back or with gaps
  task automatic send_random(input core_e core, input int unsigned count,
                             input int unsigned gap_percent);
    for (int unsigned index = 0; index < count; index++) begin
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        send(core, 1'b0, random_request(core));
      end
      send(core, 1'b1, random_request(core));
    end
    send(core, 1'b0, random_request(core));
  endtask

  task automatic run_all(input int unsigned count, input int unsigned gap_percent);
    fork
      send_random(CORE_AES, count, gap_percent);
      send_random(CORE_SHA2, count, gap_percent);
      send_random(CORE_SM3, count, gap_percent);
      send_random(CORE_SM4, count, gap_percent);
      send_random(CORE_GHASH, count, gap_percent);
    join
  endtask

  task automatic drain();
    repeat (10) @(posedge clk);
    for (int core = 0; core < NumCores; core++) begin
      if (pending[core].size() != 0) begin
        fail($sformatf("%s: %0d results missing", CoreNames[core], pending[core].size()));
        pending[core].delete();
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("count=%d", random_count)) begin
      random_count = 4000;
    end
    stop_on_fail = $test$plusargs("stop_on_fail");
    passed = 0;
    failed = 0;
    foreach (checked[core]) checked[core] = 0;
    cycle = 0;
    valid_in = '0;
    for (int core = 0; core < NumCores; core++) begin
      req_in[core] = random_request(core_e'(core));
    end
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    $display("crypto: sweeping the round numbers of vaeskf1, vaeskf2, vsm3c and vsm4k");
    fork
      sweep_immediates(CORE_AES);
      sweep_immediates(CORE_SM3);
      sweep_immediates(CORE_SM4);
    join
    drain();

    $display("crypto: %0d random requests per core back to back", random_count);
    run_all(random_count, 0);
    drain();

    $display("crypto: %0d random requests per core with gaps", random_count);
    run_all(random_count, 50);
    drain();

    // Reset in mid-traffic, then send in the first cycle after reset
    $display("crypto: reset under traffic");
    fork
      begin
        run_all(50, 0);
      end
      begin
        repeat (20) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    valid_in = '0;
    for (int core = 0; core < NumCores; core++) begin
      pending[core].delete();
    end
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run_all(200, 0);
    drain();

    for (int core = 0; core < NumCores; core++) begin
      $display("crypto: %s checked %0d results", CoreNames[core], checked[core]);
      if (checked[core] == 0) begin
        fail($sformatf("%s: no result checked", CoreNames[core]));
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
