// AXI4 memory model

// Controls, called hierarchically from the testbench:
//   set_seed(seed)                      seed of the model's own random generator
//   set_latency(min, max)               response latency range in cycles after the request handshake
//   set_backpressure(ar, aw, w, r, b)   stall probability in percent per channel and cycle
//   set_reorder(on)                     return responses of different IDs out of order
//   set_fixed_latency(cycles)           fixed latency, no backpressure, no reordering
//   set_serial_check(on)                count requests sent while another of their direction is
//                                       outstanding, in serial_count
//   add_error_range(base, limit, resp)  SLVERR or DECERR for every 32-byte block touching [base, limit]
//   clear_error_ranges()
//   write_byte(addr, value), read_byte(addr), byte_error(addr), clear_memory()
//   store                               the memory object itself, for bulk access and comparison
//   idle()                              no request outstanding and no write data pending
//   wait_idle(max_cycles)               wait for idle(), returns 0 on timeout
// Unwritten bytes read as fill_byte(addr), a fixed function of the address. The model handles
// 32-byte data only, which is the width of the block's bus.

module spw_axi_mem_bfm #(
    parameter type axi_req_t  = spw_if_pkg::axi_req_t,
    parameter type axi_resp_t = spw_if_pkg::axi_resp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input axi_req_t axi_req_i,
    output axi_resp_t axi_resp_o
);

  localparam int unsigned DataBytes = $bits(axi_req_i.w.strb);
  localparam int unsigned DataW = DataBytes * 8;
  localparam longint unsigned PageBytes = 4096;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned beat;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [DataBytes-1:0] strb;
    bit last;
  } wbeat_t;

  typedef struct {
    int unsigned id;
    logic [1:0] resp;
    longint unsigned due;
  } bresp_t;

  // Configuration
  int unsigned latency_min = 1;
  int unsigned latency_max = 12;
  int unsigned ar_stall_pct = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned r_gap_pct = 0;
  int unsigned b_gap_pct = 0;
  bit reorder = 1'b1;
  bit fixed_mode = 1'b0;
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  // Storage and state
  spw_tb_pkg::tb_mem_store store = new();
  burst_t reads[$];
  burst_t writes[$];
  wbeat_t wdata[$];
  bresp_t bresps[$];
  int read_active = -1;
  logic [1:0] write_resp_acc;
  longint unsigned cycle = 0;

  // Statistics
  int unsigned outstanding_reads = 0;
  int unsigned outstanding_writes = 0;
  longint unsigned read_count = 0;
  longint unsigned write_count = 0;
  longint unsigned r_beat_count = 0;
  longint unsigned w_beat_count = 0;
  longint unsigned error_count = 0;
  int unsigned max_outstanding_reads = 0;
  longint unsigned overlap_count = 0;
  bit serial_check = 1'b0;
  longint unsigned serial_count = 0;

  // Bytes written by each outstanding write, by ID, until its response is taken
  bit write_bytes[int unsigned][longint unsigned];
  int unsigned max_outstanding_writes = 0;

  axi_resp_t resp_q;

  assign axi_resp_o = rst_ni ? resp_q : '0;

  // Random source
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic bit chance(int unsigned pct);
    return (next_random() % 100) < pct;
  endfunction

  function automatic int unsigned pick_latency();
    if (fixed_mode || latency_max <= latency_min) return latency_min;
    return latency_min + next_random() % (latency_max - latency_min + 1);
  endfunction

  // Configuration tasks
  function automatic void set_seed(longint unsigned seed);
    rng_state = (seed == 0) ? 64'h9e37_79b9_7f4a_7c15 : seed;
  endfunction

  function automatic void set_latency(int unsigned min_cycles, int unsigned max_cycles);
    fixed_mode  = 1'b0;
    latency_min = (min_cycles < 1) ? 1 : min_cycles;
    latency_max = (max_cycles < latency_min) ? latency_min : max_cycles;
  endfunction

  function automatic void set_backpressure(int unsigned ar_pct, int unsigned aw_pct,
                                           int unsigned w_pct, int unsigned r_pct,
                                           int unsigned b_pct);
    ar_stall_pct = ar_pct;
    aw_stall_pct = aw_pct;
    w_stall_pct = w_pct;
    r_gap_pct = r_pct;
    b_gap_pct = b_pct;
  endfunction

  function automatic void set_reorder(bit on);
    reorder = on;
  endfunction

  // Flag any request sent while another of its direction is outstanding
  function automatic void set_serial_check(bit on);
    serial_check = on;
  endfunction

  function automatic void set_fixed_latency(int unsigned cycles);
    fixed_mode  = 1'b1;
    latency_min = (cycles < 1) ? 1 : cycles;
    latency_max = latency_min;
    set_backpressure(0, 0, 0, 0, 0);
    reorder = 1'b0;
  endfunction

  function automatic void add_error_range(longint unsigned base, longint unsigned limit,
                                          logic [1:0] resp);
    store.add_error_range(base, limit, resp);
  endfunction

  function automatic void clear_error_ranges();
    store.clear_error_ranges();
  endfunction

  // Memory access
  function automatic byte unsigned fill_byte(longint unsigned addr);
    return store.fill_byte(addr);
  endfunction

  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    store.write_byte(addr, value);
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    return store.read_byte(addr);
  endfunction

  function automatic void clear_memory();
    store.clear();
  endfunction

  function automatic bit byte_error(longint unsigned addr);
    return store.byte_error(addr);
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && wdata.size() == 0 && bresps.size() == 0;
  endfunction

  task automatic wait_idle(input int unsigned max_cycles, output bit ok);
    int unsigned count = 0;
    while (!idle() && count < max_cycles) begin
      @(posedge clk_i);
      count++;
    end
    ok = idle();
  endtask

  // Address of beat n of an INCR burst
  function automatic longint unsigned beat_addr(burst_t burst, int unsigned beat);
    longint unsigned step;
    step = 64'd1 << burst.size;
    if (beat == 0) return burst.addr;
    return (burst.addr & ~(step - 1)) + beat * step;
  endfunction

  // Oldest pending entry of its ID, so responses stay in order within one ID
  function automatic bit head_of_id(int index, bit is_read);
    int unsigned id;
    id = is_read ? reads[index].id : bresps[index].id;
    for (int i = 0; i < index; i++) begin
      if (is_read && reads[i].id == id) return 1'b0;
      if (!is_read && bresps[i].id == id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int choose_read();
    int eligible[$];
    foreach (reads[i]) begin
      if (reads[i].due <= cycle && head_of_id(i, 1'b1)) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    if (!reorder) return eligible[0];
    return eligible[next_random()%eligible.size()];
  endfunction

  function automatic int choose_bresp();
    int eligible[$];
    foreach (bresps[i]) begin
      if (bresps[i].due <= cycle && head_of_id(i, 1'b0)) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    if (!reorder) return eligible[0];
    return eligible[next_random()%eligible.size()];
  endfunction

  // Store one write beat of the burst at the head of the write queue
  function automatic void apply_write_beat(wbeat_t beat_data);
    longint unsigned addr;
    longint unsigned block;
    logic [1:0] resp;
    addr  = beat_addr(writes[0], writes[0].beat);
    block = addr & ~longint'(DataBytes - 1);
    resp  = store.block_resp(addr);
    if (resp != RespOkay) begin
      if (write_resp_acc == RespOkay) write_resp_acc = resp;
    end else begin
      store.write_beat(block, beat_data.data, beat_data.strb);
    end
    note_write_bytes(writes[0].id, block, beat_data.strb);
    w_beat_count++;
    assert (beat_data.last == (writes[0].beat == writes[0].len))
    else
      $error(
          "axi_mem: WLAST %0d on beat %0d of a %0d-beat burst, id %0d",
          beat_data.last,
          writes[0].beat,
          writes[0].len + 1,
          writes[0].id
      );
    if (writes[0].beat == writes[0].len) begin
      bresp_t entry;
      entry.id   = writes[0].id;
      entry.resp = write_resp_acc;
      entry.due  = cycle + pick_latency();
      if (write_resp_acc != RespOkay) error_count++;
      bresps.push_back(entry);
      void'(writes.pop_front());
      write_resp_acc = RespOkay;
    end else begin
      writes[0].beat++;
    end
  endfunction

  // Flag a write whose bytes overlap another outstanding write
  function automatic void note_write_bytes(int unsigned id, longint unsigned block,
                                           logic [DataBytes-1:0] strb);
    for (int i = 0; i < DataBytes; i++) begin
      if (!strb[i]) continue;
      foreach (write_bytes[other]) begin
        if (other != id && write_bytes[other].exists(block + i)) begin
          overlap_count++;
          $display("axi_mem: write id %0d to %h overlaps outstanding write id %0d", id, block + i,
                   other);
          break;
        end
      end
      write_bytes[id][block+i] = 1'b1;
    end
  endfunction

  // Check an address request against the AXI rules this model supports
  function automatic void check_ax(string channel, longint unsigned addr, int unsigned len,
                                   int unsigned size, logic [1:0] burst);
    longint unsigned first_page;
    longint unsigned last_addr;
    assert (burst == 2'b01)
    else $error("axi_mem: %s burst type %0d, only INCR is supported", channel, burst);
    assert ((64'd1 << size) <= DataBytes)
    else $error("axi_mem: %s size %0d is wider than the bus", channel, size);
    first_page = addr / PageBytes;
    last_addr  = (addr & ~((64'd1 << size) - 1)) + (len + 1) * (64'd1 << size) - 1;
    assert (last_addr / PageBytes == first_page)
    else
      $error(
          "axi_mem: %s burst at %h of %0d beats crosses a 4 KiB boundary", channel, addr, len + 1
      );
  endfunction

  // Channel model
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      wdata.delete();
      bresps.delete();
      write_bytes.delete();
      read_active = -1;
      write_resp_acc = RespOkay;
      outstanding_reads = 0;
      outstanding_writes = 0;
      resp_q <= '0;
    end else begin
      axi_resp_t next;
      int index;
      next = resp_q;
      cycle++;

      // Accept requests
      if (resp_q.ar_ready && axi_req_i.ar_valid) begin
        burst_t burst;
        burst.id   = int'(axi_req_i.ar.id);
        burst.addr = longint'(axi_req_i.ar.addr);
        burst.len  = int'(axi_req_i.ar.len);
        burst.size = int'(axi_req_i.ar.size);
        burst.beat = 0;
        burst.due  = cycle - 1 + pick_latency();
        check_ax("AR", burst.addr, burst.len, burst.size, axi_req_i.ar.burst);
        if (serial_check && outstanding_reads != 0) begin
          serial_count++;
          $display("axi_mem: read at %h sent with %0d reads outstanding", burst.addr,
                   outstanding_reads);
        end
        reads.push_back(burst);
        outstanding_reads++;
        read_count++;
      end
      if (resp_q.aw_ready && axi_req_i.aw_valid) begin
        burst_t burst;
        burst.id   = int'(axi_req_i.aw.id);
        burst.addr = longint'(axi_req_i.aw.addr);
        burst.len  = int'(axi_req_i.aw.len);
        burst.size = int'(axi_req_i.aw.size);
        burst.beat = 0;
        burst.due  = 0;
        check_ax("AW", burst.addr, burst.len, burst.size, axi_req_i.aw.burst);
        if (serial_check && outstanding_writes != 0) begin
          serial_count++;
          $display("axi_mem: write at %h sent with %0d writes outstanding", burst.addr,
                   outstanding_writes);
        end
        writes.push_back(burst);
        outstanding_writes++;
        write_count++;
      end
      if (resp_q.w_ready && axi_req_i.w_valid) begin
        wbeat_t beat_data;
        beat_data.data = axi_req_i.w.data;
        beat_data.strb = axi_req_i.w.strb;
        beat_data.last = axi_req_i.w.last;
        wdata.push_back(beat_data);
      end

      // Retire responses taken by the manager
      if (resp_q.r_valid && axi_req_i.r_ready) begin
        r_beat_count++;
        if (resp_q.r.last) begin
          reads.delete(read_active);
          read_active = -1;
          outstanding_reads--;
        end else begin
          reads[read_active].beat++;
        end
      end
      if (resp_q.b_valid && axi_req_i.b_ready) begin
        write_bytes.delete(bresps[0].id);
        bresps.delete(0);
        outstanding_writes--;
      end
      if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
      if (outstanding_writes > max_outstanding_writes) begin
        max_outstanding_writes = outstanding_writes;
      end

      // Match write data to addresses in order
      while (writes.size() > 0 && wdata.size() > 0) begin
        apply_write_beat(wdata.pop_front());
      end

      // Drive the next read beat, finishing a burst before starting another
      if (!(resp_q.r_valid && !axi_req_i.r_ready)) begin
        next.r_valid = 1'b0;
        if (!chance(r_gap_pct)) begin
          if (read_active < 0) read_active = choose_read();
          if (read_active >= 0) begin
            longint unsigned addr;
            logic [1:0] resp;
            addr = beat_addr(reads[read_active], reads[read_active].beat);
            resp = store.block_resp(addr);
            if (resp != RespOkay) error_count++;
            next.r_valid = 1'b1;
            next.r.id = reads[read_active].id;
            next.r.data = store.read_beat(addr & ~longint'(DataBytes - 1));
            next.r.resp = resp;
            next.r.last = reads[read_active].beat == reads[read_active].len;
          end
        end
      end

      // Drive the next write response, bringing the chosen one to the front
      if (!(resp_q.b_valid && !axi_req_i.b_ready)) begin
        next.b_valid = 1'b0;
        if (!chance(b_gap_pct)) begin
          index = choose_bresp();
          if (index >= 0) begin
            bresp_t entry;
            entry = bresps[index];
            bresps.delete(index);
            bresps.push_front(entry);
            next.b_valid = 1'b1;
            next.b.id = entry.id;
            next.b.resp = entry.resp;
          end
        end
      end

      // Ready for the next cycle
      next.ar_ready = !chance(ar_stall_pct);
      next.aw_ready = !chance(aw_stall_pct);
      next.w_ready  = !chance(w_stall_pct);
      resp_q <= next;
    end
  end

`ifndef SYNTHESIS
  // Manager obligations
  property hold_p(logic valid, logic ready);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid;
  endproperty

  assert property (hold_p(axi_req_i.ar_valid, axi_resp_o.ar_ready))
  else $error("axi_mem: ARVALID dropped before ARREADY");
  assert property (hold_p(axi_req_i.aw_valid, axi_resp_o.aw_ready))
  else $error("axi_mem: AWVALID dropped before AWREADY");
  assert property (hold_p(axi_req_i.w_valid, axi_resp_o.w_ready))
  else $error("axi_mem: WVALID dropped before WREADY");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.ar_valid && !axi_resp_o.ar_ready |=> $stable(
      axi_req_i.ar
  ))
  else $error("axi_mem: AR payload changed while waiting");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.aw_valid && !axi_resp_o.aw_ready |=> $stable(
      axi_req_i.aw
  ))
  else $error("axi_mem: AW payload changed while waiting");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.w_valid && !axi_resp_o.w_ready |=> $stable(
      axi_req_i.w
  ))
  else $error("axi_mem: W payload changed while waiting");

  // Own obligations
  assert property (hold_p(axi_resp_o.r_valid, axi_req_i.r_ready))
  else $error("axi_mem: RVALID dropped before RREADY");
  assert property (hold_p(axi_resp_o.b_valid, axi_req_i.b_ready))
  else $error("axi_mem: BVALID dropped before BREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_resp_o.r_valid && !axi_req_i.r_ready |=> $stable(
      axi_resp_o.r
  ))
  else $error("axi_mem: R payload changed while waiting");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_resp_o.b_valid && !axi_req_i.b_ready |=> $stable(
      axi_resp_o.b
  ))
  else $error("axi_mem: B payload changed while waiting");

  // One response per request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_resp_o.r_valid |-> outstanding_reads > 0)
  else $error("axi_mem: read data without an outstanding read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_resp_o.b_valid |-> outstanding_writes > 0)
  else $error("axi_mem: write response without an outstanding write");

  // Nothing valid from the manager in reset, allowing three edges for a reset that the manager
  // applies through a synchronizer
  int unsigned reset_edges = 0;

  always @(posedge clk_i) begin
    if (rst_ni) reset_edges <= 0;
    else if (reset_edges < 8) reset_edges <= reset_edges + 1;
  end

  assert property (@(posedge clk_i) !rst_ni && reset_edges >= 3 |-> !axi_req_i.ar_valid
                   && !axi_req_i.aw_valid && !axi_req_i.w_valid)
  else $error("axi_mem: request valid during reset");
`endif

endmodule
