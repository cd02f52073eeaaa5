// Flop check at the end of reset, and a bounded wait for a control output

  // Check every flop while reset is still asserted, at the release edge
  initial begin
    int unsigned reset_x;
    int unsigned plain_x;
    @(negedge rst_ni);
    @(posedge rst_ni);
    check_flops(reset_x, plain_x);
    $display("flops at the reset release: %0d of %0d with reset at X, %0d of %0d without reset at X",
             reset_x, ResetFlops, plain_x, PlainFlops);
    expect_word("flops with reset at X at the release", reset_x, 0);
  end

`define WAIT_FOR(signal) \
    begin \
      int unsigned wait_cycles; \
      wait_cycles = 0; \
      while (signal !== 1'b1 && wait_cycles < 100) begin \
        @(negedge clk); \
        wait_cycles++; \
      end \
      expect_word(`"signal`", signal, 1); \
    end
