// Dispatch allocation after reset

module m09_dispatch_rule (
    input logic clk_i,
    input logic rst_ni
);

  // Start clear, so that only a reset marks an edge as the first
  logic first_q = 1'b0;

  // Leave every other input free, so the solver drives them
  spw_dispatch u_dispatch (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Mark the first clock edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
    end
  end

  first_edge_no_alloc :
  assert property (@(posedge clk_i) !(rst_ni && first_q && u_dispatch.alloc_valid));

endmodule
