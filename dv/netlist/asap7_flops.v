// ASAP7 flip-flops for Verilator

// The library's UDP flops update in the active region under Verilator, so a testbench that samples
// outputs at the rising edge sees some flops already updated and others not. These models
// update with non-blocking assignments, like the RTL. Icarus keeps the library's own models.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) QN <= 1'b1;
    else if (!SETN) QN <= 1'b0;
    else QN <= ~D;
  end
endmodule
