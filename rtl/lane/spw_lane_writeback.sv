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

    // Bank write ports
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
  logic [NumSources-1:0] granted;
  logic [NumSources-1:0] mask_done;
  logic [NUM_BANKS-1:0][NumSources-1:0] bank_req;
  logic [NUM_BANKS-1:0][NumSources-1:0] bank_grant;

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
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        bank_req[bank][s] = wants_bank[s] && (word_bank(entry_i[s].word) == bank_t'(bank));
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
      wr_en_o[bank]   = |bank_grant[bank];
      wr_row_o[bank]  = '0;
      wr_data_o[bank] = '0;
      wr_be_o[bank]   = '0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (bank_grant[bank][s]) begin
          wr_row_o[bank]  = word_row(entry_i[s].word);
          wr_data_o[bank] = write_data[s];
          wr_be_o[bank]   = write_be[s];
        end
      end
      granted |= bank_grant[bank];
    end
    done_o = valid_i & (~wants_bank | granted);
    for (int unsigned s = 0; s < NumSources; s++) begin
      mask_done[s] = done_o[s] && entry_i[s].mask_dst;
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
  // Only one mask-destination instruction is in the lane at a time
  one_mask_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mask_done));
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    one_write_per_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_grant[bank]));
  end
`endif

endmodule
