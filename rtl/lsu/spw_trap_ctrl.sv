// Trap and drain control

module spw_trap_ctrl
  import spw_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic lsu_report_valid_i,
    input mem_report_t lsu_report_i,
    output logic report_valid_o,
    output mem_report_t report_o,

    input logic err_valid_i,
    input err_record_t err_i,
    output err_record_t err_record_o,
    input logic err_clear_i,
    output logic err_irq_o,

    input logic lsu_idle_i,
    input logic mem_in_dispatch_i,
    input logic [3:0] stores_in_dispatch_i,
    input logic drain_req_i,
    output logic drain_ack_o,
    input logic [5:0] store_count_i,
    output logic [5:0] store_count_o
);

  logic report_valid_q;
  mem_report_t report_q;
  mem_report_t report_d;
  logic trim_hit;
  err_record_t err_q;
  err_record_t err_d;
  logic drain_ack_q;
  logic drain_idle;
  logic [5:0] store_count_q;

  // Fault-only-first trim
  // The LSU marks every fault-only-first report with trim. A fault past element 0
  // becomes a clean report that shortens vl to the faulting element.
  assign trim_hit = lsu_report_i.trim && lsu_report_i.trap && (lsu_report_i.vstart != '0);

  always_comb begin
    report_d = lsu_report_i;
    report_d.trim = trim_hit;
    report_d.new_vl = trim_hit ? lsu_report_i.vstart : '0;
    if (trim_hit) begin
      report_d.trap   = 1'b0;
      report_d.cause  = '0;
      report_d.tval   = '0;
      report_d.vstart = '0;
    end
  end

  // Report register
  // The payload also holds the vstart of the last trap until the next report.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_q <= '0;
    end else begin
      report_valid_q <= lsu_report_valid_i;
      if (lsu_report_valid_i) begin
        report_q <= report_d;
      end
    end
  end

  assign report_valid_o = report_valid_q;
  assign report_o = report_q;

  // Error record
  // A clear and a new error in the same cycle leave the new error recorded, so
  // no error is lost between the read of the record and its clear.
  always_comb begin
    err_d = err_q;
    if (err_clear_i) begin
      err_d = '0;
    end
    if (err_valid_i) begin
      if (err_d.valid) begin
        err_d.overflow = 1'b1;
      end else begin
        // An event that merges two errors arrives with overflow already set
        err_d = err_i;
        err_d.valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_record_o = err_q;
  assign err_irq_o = err_q.valid;

  // Drain and store count
  // Memory instructions in dispatch count from their issue handshake, because the LSU sees them
  // only a few cycles later.
  assign drain_idle = lsu_idle_i && !mem_in_dispatch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_ack_q   <= 1'b0;
      store_count_q <= '0;
    end else begin
      drain_ack_q   <= drain_req_i && drain_idle;
      store_count_q <= store_count_i + 6'(stores_in_dispatch_i);
    end
  end

  // Gate the registered acknowledge with the live request so that it falls in the same cycle as
  // drain_req_i and never answers a later request from a stale idle state.
  assign drain_ack_o   = drain_ack_q && drain_req_i;
  assign store_count_o = store_count_q;

`ifndef SYNTHESIS
  irq_follows_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_irq_o == err_record_o.valid);
  overflow_needs_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_record_o.overflow |-> err_record_o.valid);
  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_record_o.valid && !err_clear_i |=> err_record_o.valid);
  trim_is_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_valid_o && report_o.trim |-> !report_o.trap && report_o.new_vl != '0);
  ack_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_ack_o |-> drain_req_i);
  ack_needs_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_ack_o |-> $past(drain_idle));
  stores_are_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stores_in_dispatch_i != '0 |-> mem_in_dispatch_i);
`endif

endmodule
