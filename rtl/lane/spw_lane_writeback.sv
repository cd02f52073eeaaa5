// Lane writeback arbiter and mask accumulator

module spw_lane_writeback
  import spw_pkg::*;
  import spw_lane_pkg::*;
#(
    parameter int unsigned NumSources = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Heads of the result buffers and raw write queues
    input logic [NumSources-1:0] valid_i,
    input wb_entry_t [NumSources-1:0] entry_i,
    output logic [NumSources-1:0] done_o,

    // Bank write ports, one cycle after the grant
    output logic [NUM_BANKS-1:0] wr_en_o,
    output row_t [NUM_BANKS-1:0] wr_row_o,
    output lane_word_t [NUM_BANKS-1:0] wr_data_o,
    output lane_be_t [NUM_BANKS-1:0] wr_be_o
);

  lane_word_t mask_acc_q;
  lane_word_t [NumSources-1:0] merged;
  lane_word_t [NumSources-1:0] write_data;
  lane_be_t [NumSources-1:0] write_be;
  logic [NumSources-1:0] wants_bank;
  bank_t [NumSources-1:0] target_bank;
  row_t [NumSources-1:0] target_row;
  logic [NumSources-1:0] granted;
  logic [NumSources-1:0] mask_done;
  logic [NUM_BANKS-1:0][NumSources-1:0] bank_req;
  logic [NUM_BANKS-1:0][NumSources-1:0] bank_grant;
  logic [NUM_BANKS-1:0] bank_write;
  row_t [NUM_BANKS-1:0] bank_row;
  lane_word_t [NUM_BANKS-1:0] bank_data;
  lane_be_t [NUM_BANKS-1:0] bank_be;

  // Resolve each head into a bank write or an absorbed mask update
  always_comb begin
    for (int unsigned s = 0; s < NumSources; s++) begin
      merged[s] = (mask_acc_q & ~entry_i[s].enable) | (entry_i[s].data & entry_i[s].enable);
      if (entry_i[s].mask_dst) begin
        write_data[s] = merged[s];
        write_be[s]   = '1;
        wants_bank[s] = valid_i[s] && entry_i[s].mask_last;
      end else begin
        write_data[s] = entry_i[s].data;
        write_be[s]   = bits_bytes(entry_i[s].enable);
        wants_bank[s] = valid_i[s] && (write_be[s] != '0);
      end
      target_bank[s] = word_bank(entry_i[s].word);
      target_row[s]  = word_row(entry_i[s].word);
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        bank_req[bank][s] = wants_bank[s] && (target_bank[s] == bank_t'(bank));
      end
    end
  end

  // One write per bank
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    spw_lane_arbiter #(
        .NumReq(NumSources)
    ) u_arbiter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[bank]),
        .grant_o(bank_grant[bank])
    );
  end

  // Route the winners to the banks
  always_comb begin
    granted = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      bank_write[bank] = |bank_grant[bank];
      bank_row[bank]   = '0;
      bank_data[bank]  = '0;
      bank_be[bank]    = '0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (bank_grant[bank][s]) begin
          bank_row[bank]  = target_row[s];
          bank_data[bank] = write_data[s];
          bank_be[bank]   = write_be[s];
        end
      end
      granted |= bank_grant[bank];
    end
    done_o = valid_i & (~wants_bank | granted);
    for (int unsigned s = 0; s < NumSources; s++) begin
      mask_done[s] = done_o[s] && entry_i[s].mask_dst;
    end
  end

  // Write the banks one cycle after the grant, so that the bank write ports leave the block from
  // flops. The grant completes the head and sends its report, and the bank is written in the cycle
  // in which the report reaches the sequencer, before a micro-op that waited for it can leave.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_o <= '0;
    end else begin
      wr_en_o <= bank_write;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_write[bank]) begin
        wr_row_o[bank]  <= bank_row[bank];
        wr_data_o[bank] <= bank_data[bank];
        wr_be_o[bank]   <= bank_be[bank];
      end
    end
  end

  // Accumulate mask bits, merged data is not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (mask_done[s]) begin
        mask_acc_q <= merged[s];
      end
    end
  end

`ifndef SYNTHESIS
  logic [NumSources-1:0] done_write_q;
  bank_t [NumSources-1:0] done_bank_q;
  row_t [NumSources-1:0] done_row_q;
  lane_word_t [NumSources-1:0] done_data_q;
  lane_be_t [NumSources-1:0] done_be_q;
  logic [NUM_BANKS-1:0] expected_write;

  // Keep the heads that completed with a bank write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_write_q <= '0;
    end else begin
      done_write_q <= done_o & wants_bank;
    end
  end

  always_ff @(posedge clk_i) begin
    done_bank_q <= target_bank;
    done_row_q  <= target_row;
    done_data_q <= write_data;
    done_be_q   <= write_be;
  end

  always_comb begin
    expected_write = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (done_write_q[s]) begin
        expected_write[done_bank_q[s]] = 1'b1;
      end
    end
  end

  // Only one mask-destination instruction is in the lane at a time
  one_mask_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mask_done));
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    one_write_per_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_grant[bank]));
  end

  // Write a bank exactly in the cycle after its head completed, with the granted word
  banks_written_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_o == expected_write);
  for (genvar s = 0; s < NumSources; s++) begin : g_source_check
    written_as_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_write_q[s] |-> wr_row_o[done_bank_q[s]] == done_row_q[s]
                          && wr_data_o[done_bank_q[s]] == done_data_q[s]
                          && wr_be_o[done_bank_q[s]] == done_be_q[s]);
  end
`endif

endmodule
