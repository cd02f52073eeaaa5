// Operand collector

module spw_operand_collector
  import spw_pkg::*;
  import spw_lane_pkg::*;
#(
    parameter type payload_t = logic,
    parameter int unsigned NumOperands = NUM_OPERANDS,
    parameter int unsigned NumClasses = 1,
    parameter int unsigned Depth = LANE_QUEUE_DEPTH,
    localparam int unsigned ClassW = (NumClasses > 1) ? $clog2(NumClasses) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Enqueue
    input logic push_i,
    input payload_t push_payload_i,
    input logic [ClassW-1:0] push_class_i,
    input logic [NumOperands-1:0] push_need_i,
    input word_idx_t [NumOperands-1:0] push_word_i,
    input lane_word_t [NumOperands-1:0] push_data_i,

    // Oldest entry, which leaves once every operand is in and its class is ready
    input logic [NumClasses-1:0] class_ready_i,
    output logic pop_o,
    output payload_t head_payload_o,
    output lane_word_t [NumOperands-1:0] head_data_o,

    // Bank read requests
    output logic [NUM_BANKS-1:0] req_valid_o,
    output row_t [NUM_BANKS-1:0] req_row_o,
    input logic [NUM_BANKS-1:0] grant_i,
    input lane_word_t [NUM_BANKS-1:0] rd_data_i
);

  localparam int unsigned EntryW = $clog2(Depth);
  localparam int unsigned OpndW = (NumOperands > 1) ? $clog2(NumOperands) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [EntryW-1:0] entry_idx_t;
  typedef logic [OpndW-1:0] opnd_idx_t;

  // Entry state
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0][NumOperands-1:0] need_q;
  logic [Depth-1:0][NumOperands-1:0] done_q;
  bank_t [Depth-1:0][NumOperands-1:0] bank_q;
  row_t [Depth-1:0][NumOperands-1:0] row_q;
  payload_t payload_q[Depth];
  logic [ClassW-1:0] class_q[Depth];
  lane_word_t [NumOperands-1:0] data_q[Depth];
  entry_idx_t head_q;
  entry_idx_t tail_q;
  logic [CountW-1:0] count_q;

  // Selected reads waiting for a bank, then in flight
  logic [NUM_BANKS-1:0] req_valid_q;
  entry_idx_t [NUM_BANKS-1:0] req_entry_q;
  opnd_idx_t [NUM_BANKS-1:0] req_opnd_q;
  row_t [NUM_BANKS-1:0] req_row_q;
  logic [NUM_BANKS-1:0] flight_valid_q;
  entry_idx_t [NUM_BANKS-1:0] flight_entry_q;
  opnd_idx_t [NUM_BANKS-1:0] flight_opnd_q;

  logic [NUM_BANKS-1:0] select_valid;
  entry_idx_t [NUM_BANKS-1:0] select_entry;
  opnd_idx_t [NUM_BANKS-1:0] select_opnd;
  logic [NUM_BANKS-1:0] select_load;

  // Reads of the entry being pushed
  logic [NUM_BANKS-1:0] push_select_valid;
  opnd_idx_t [NUM_BANKS-1:0] push_select_opnd;
  logic [NUM_BANKS-1:0] push_load;
  logic [NumOperands-1:0] push_taken;

  // Pointer advance with wrap
  function automatic entry_idx_t next_entry(input entry_idx_t entry);
    return (entry == entry_idx_t'(Depth - 1)) ? '0 : entry + 1'b1;
  endfunction

  // Pick the oldest entry with a pending read on each bank
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      logic [Depth-1:0] pending;
      logic [Depth-1:0] from_head;
      pending   = '0;
      from_head = '0;
      for (int unsigned e = 0; e < Depth; e++) begin
        for (int unsigned o = 0; o < NumOperands; o++) begin
          if (need_q[e][o] && (bank_q[e][o] == bank_t'(bank))) begin
            pending[e] = 1'b1;
          end
        end
        from_head[e] = (entry_idx_t'(e) >= head_q);
      end

      // Entries from the head to the end of the array are older than the wrapped ones
      select_entry[bank] = '0;
      for (int e = Depth - 1; e >= 0; e--) begin
        if (pending[e] && !from_head[e]) begin
          select_entry[bank] = entry_idx_t'(e);
        end
      end
      for (int e = Depth - 1; e >= 0; e--) begin
        if (pending[e] && from_head[e]) begin
          select_entry[bank] = entry_idx_t'(e);
        end
      end
      select_valid[bank] = |pending;

      select_opnd[bank]  = '0;
      for (int o = NumOperands - 1; o >= 0; o--) begin
        if (need_q[select_entry[bank]][o] && (bank_q[select_entry[bank]][o] == bank_t'(bank))) begin
          select_opnd[bank] = opnd_idx_t'(o);
        end
      end
      select_load[bank] = select_valid[bank] && (!req_valid_q[bank] || grant_i[bank]);
    end
  end

  // Let the entry being pushed request a bank that no older entry waits for. This saves the
  // select cycle on an idle bank and keeps the oldest-first order everywhere else.
  always_comb begin
    push_taken = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      push_select_valid[bank] = 1'b0;
      push_select_opnd[bank]  = '0;
      for (int o = NumOperands - 1; o >= 0; o--) begin
        if (push_need_i[o] && (word_bank(push_word_i[o]) == bank_t'(bank))) begin
          push_select_valid[bank] = 1'b1;
          push_select_opnd[bank]  = opnd_idx_t'(o);
        end
      end
      push_load[bank] = push_i && push_select_valid[bank] && !select_valid[bank]
          && (!req_valid_q[bank] || grant_i[bank]);
      if (push_load[bank]) begin
        push_taken[push_select_opnd[bank]] = 1'b1;
      end
    end
  end

  // Track entries and their operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      need_q  <= '0;
      done_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      // Hand selected reads to the request registers
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (select_load[bank]) begin
          need_q[select_entry[bank]][select_opnd[bank]] <= 1'b0;
        end
      end

      // Mark returned reads
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (flight_valid_q[bank]) begin
          done_q[flight_entry_q[bank]][flight_opnd_q[bank]] <= 1'b1;
        end
      end

      // Pop at the head, then push at the tail, which may be the same entry
      if (pop_o) begin
        valid_q[head_q] <= 1'b0;
        head_q <= next_entry(head_q);
      end
      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        need_q[tail_q] <= push_need_i & ~push_taken;
        done_q[tail_q] <= ~push_need_i;
        tail_q <= next_entry(tail_q);
      end

      count_q <= count_q + CountW'(push_i) - CountW'(pop_o);
    end
  end

  // Request and flight registers per bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      flight_valid_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (!req_valid_q[bank] || grant_i[bank]) begin
          req_valid_q[bank] <= select_valid[bank] || push_load[bank];
        end
      end
      flight_valid_q <= req_valid_q & grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (select_load[bank]) begin
        req_entry_q[bank] <= select_entry[bank];
        req_opnd_q[bank]  <= select_opnd[bank];
        req_row_q[bank]   <= row_q[select_entry[bank]][select_opnd[bank]];
      end else if (push_load[bank]) begin
        req_entry_q[bank] <= tail_q;
        req_opnd_q[bank]  <= push_select_opnd[bank];
        req_row_q[bank]   <= word_row(push_word_i[push_select_opnd[bank]]);
      end
      if (req_valid_q[bank] && grant_i[bank]) begin
        flight_entry_q[bank] <= req_entry_q[bank];
        flight_opnd_q[bank]  <= req_opnd_q[bank];
      end
    end
  end

  // Entry payload, addresses and operand data
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      payload_q[tail_q] <= push_payload_i;
      class_q[tail_q]   <= push_class_i;
      for (int unsigned o = 0; o < NumOperands; o++) begin
        bank_q[tail_q][o] <= word_bank(push_word_i[o]);
        row_q[tail_q][o]  <= word_row(push_word_i[o]);
        data_q[tail_q][o] <= push_data_i[o];
      end
    end
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (flight_valid_q[bank]) begin
        data_q[flight_entry_q[bank]][flight_opnd_q[bank]] <= rd_data_i[bank];
      end
    end
  end

  assign pop_o = valid_q[head_q] && (&done_q[head_q]) && class_ready_i[class_q[head_q]];
  assign head_payload_o = payload_q[head_q];
  assign head_data_o = data_q[head_q];
  assign req_valid_o = req_valid_q;
  assign req_row_o = req_row_q;

`ifndef SYNTHESIS
  // Flow control
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (count_q < CountW'(Depth)) || pop_o);
  pop_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o |-> count_q != '0);

  // A returned read lands in a live entry that still waits for it
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    return_to_live_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      flight_valid_q[bank] |-> valid_q[flight_entry_q[bank]]
                              && !done_q[flight_entry_q[bank]][flight_opnd_q[bank]]);
  end
`endif

endmodule
