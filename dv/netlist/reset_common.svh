// Reset from X, shared by the netlist reset testbenches

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned known_cycles = 0;
  bit checking = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Count the cycles whose control outputs each testbench checks at the negedge
  always @(negedge clk) if (checking) known_cycles <= known_cycles + 1;

  // Find an X or Z bit, with a reduction because Icarus misreads $isunknown of a two-bit concatenation
  function automatic bit is_x(input logic [1023:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL at cycle %0d: %s", cycle, message);
  endtask

  // Assert reset one cycle in, while every flop is still X, and release it at a negedge
  task automatic reset_from_x(input string unit);
    $display("%s: flops at X, asserting reset", unit);
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    $display("%s: reset released at cycle %0d", unit, cycle);
    @(negedge clk);
    checking = 1'b1;
  endtask

  // Compare one result with its expected value, bit for bit and with X as a mismatch
  task automatic expect_word(input string what, input logic [127:0] observed, input logic [127:0] expected);
    checks++;
    if (observed !== expected) fail($sformatf("%s is %h, expected %h", what, observed, expected));
  endtask

  task automatic finish(input string unit);
    $display("%s: control outputs checked in %0d cycles after reset, %0d results checked, %0d failures",
             unit, known_cycles, checks, errors);
    if (errors == 0 && checks != 0) $display("%s: PASSED", unit);
    else $display("%s: FAILED", unit);
    $finish;
  endtask
