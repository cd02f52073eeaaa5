// Translation port model

// Controls, called hierarchically from the testbench:
//   set_seed(seed)                       seed of the model's own random generator
//   set_latency(cycles)                  response latency after the request handshake, default 2
//   set_backpressure(pct)                probability in percent of req_ready_o low in a cycle
//   set_pattern(pattern)                 ppn = vpn[43:0] xor pattern
//   set_fault(vpn, kind, stores_only)    kind 1 page fault, 2 access fault
//   clear_faults()
//   translate(vaddr, is_store, paddr)    the same mapping for the reference model, 0 ok, 1 page, 2 access
//   idle()                               no lookup outstanding
//   map                                  the mapping object itself

module spw_tlb_bfm #(
    parameter type req_t  = spw_if_pkg::tlb_req_t,
    parameter type resp_t = spw_if_pkg::tlb_resp_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  req_valid_i,
    output logic  req_ready_o,
    input  req_t  req_i,
    output logic  resp_valid_o,
    output resp_t resp_o
);

  localparam int unsigned FaultNone = 0;

  typedef struct {
    longint unsigned vpn;
    bit is_store;
    longint unsigned due;
  } lookup_t;

  // Configuration
  int unsigned latency = 2;
  int unsigned stall_pct = 0;
  longint unsigned rng_state = 64'h6a09_e667_f3bc_c909;
  spw_tb_pkg::tb_page_map map = new();

  // State
  lookup_t pending[$];
  longint unsigned cycle = 0;
  longint unsigned last_due = 0;
  longint unsigned lookup_count = 0;
  longint unsigned fault_count = 0;
  logic ready_q;
  logic resp_valid_q;
  resp_t resp_q;

  assign req_ready_o = rst_ni && ready_q;
  assign resp_valid_o = rst_ni && resp_valid_q;
  assign resp_o = resp_q;

  // Random source
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  // Configuration tasks
  function automatic void set_seed(longint unsigned seed);
    rng_state = (seed == 0) ? 64'h9e37_79b9_7f4a_7c15 : seed;
  endfunction

  function automatic void set_latency(int unsigned cycles);
    latency = (cycles < 1) ? 1 : cycles;
  endfunction

  function automatic void set_backpressure(int unsigned pct);
    stall_pct = pct;
  endfunction

  function automatic void set_pattern(longint unsigned value);
    map.pattern = value;
  endfunction

  function automatic void set_fault(longint unsigned vpn, int unsigned kind,
                                    bit stores_only = 1'b0);
    map.set_fault(vpn, kind, stores_only);
  endfunction

  function automatic void clear_faults();
    map.clear_faults();
  endfunction

  function automatic int translate(longint unsigned vaddr, bit is_store,
                                   output longint unsigned paddr);
    return map.translate(vaddr, is_store, paddr);
  endfunction

  function automatic bit idle();
    return pending.size() == 0;
  endfunction

  // Lookup pipeline
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      ready_q <= 1'b0;
      resp_valid_q <= 1'b0;
      last_due = 0;
    end else begin
      cycle++;

      // Accept a lookup
      if (ready_q && req_valid_i) begin
        lookup_t lookup;
        lookup.vpn = longint'(req_i.vpn);
        lookup.is_store = req_i.is_store;
        lookup.due = cycle - 1 + latency;
        if (lookup.due <= last_due) lookup.due = last_due + 1;
        last_due = lookup.due;
        pending.push_back(lookup);
        lookup_count++;
      end

      // Answer in request order
      resp_valid_q <= 1'b0;
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        lookup_t lookup;
        resp_t resp;
        int unsigned kind;
        lookup = pending.pop_front();
        kind = map.fault_of(lookup.vpn, lookup.is_store);
        resp = '0;
        resp.ppn = map.map_ppn(lookup.vpn);
        resp.fault = spw_if_pkg::tlb_fault_e'(kind);
        if (kind != FaultNone) fault_count++;
        resp_q <= resp;
        resp_valid_q <= 1'b1;
      end

      ready_q <= (next_random() % 100) >= stall_pct;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_o |=> req_valid_i)
  else $error("tlb: request valid dropped before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_o |=> $stable(
      req_i
  ))
  else $error("tlb: request changed while waiting");
  int unsigned reset_edges = 0;

  always @(posedge clk_i) begin
    if (rst_ni) reset_edges <= 0;
    else if (reset_edges < 8) reset_edges <= reset_edges + 1;
  end

  assert property (@(posedge clk_i) !rst_ni && reset_edges >= 3 |-> !req_valid_i)
  else $error("tlb: request valid during reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_valid_i))
  else $error("tlb: request valid unknown");
`endif

endmodule
