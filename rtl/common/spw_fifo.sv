// Flop-based FIFO

module spw_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic  push_i,
    input  data_t data_i,
    output logic  full_o,

    input  logic  pop_i,
    output data_t data_o,
    output logic  empty_o,

    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  data_t storage_q[Depth];
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;

  // Pointer advance with wrap
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // Data storage, not reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = storage_q[read_ptr_q];
  assign full_o  = (count_q == CountW'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !clear_i |-> !full_o || pop_i);
  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && !clear_i |-> !empty_o);
`endif

endmodule
