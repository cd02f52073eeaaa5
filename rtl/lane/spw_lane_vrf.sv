// Lane register file banks

module spw_lane_vrf
  import spw_pkg::*;
  import spw_lane_pkg::*;
(
    input logic clk_i,

    // Read ports, data one cycle after the enable
    input logic [NUM_BANKS-1:0] rd_en_i,
    input row_t [NUM_BANKS-1:0] rd_row_i,
    output lane_word_t [NUM_BANKS-1:0] rd_data_o,

    // Write ports
    input logic [NUM_BANKS-1:0] wr_en_i,
    input row_t [NUM_BANKS-1:0] wr_row_i,
    input lane_word_t [NUM_BANKS-1:0] wr_data_i,
    input lane_be_t [NUM_BANKS-1:0] wr_be_i,

    // Live copy of the lane's share of v0
    output mask_share_t v0_o
);

  localparam word_idx_t V0Low = word_idx_t'(0);
  localparam word_idx_t V0High = word_idx_t'(1);
  localparam row_t V0Row = word_row(V0Low);

  if (word_row(V0High) != V0Row) begin : g_v0_check
    $error("both words of v0 must sit in one row");
  end

  lane_word_t [NUM_BANKS-1:0] rd_data_q;
  lane_word_t [NUM_BANKS-1:0] v0_row;

  // Keep one array per bank, so no single array exceeds the synthesis memory limit
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    lane_word_t storage_q[BANK_DEPTH];

    // Write bytes
    always_ff @(posedge clk_i) begin
      if (wr_en_i[bank]) begin
        for (int unsigned j = 0; j < LANE_WORD_BYTES; j++) begin
          if (wr_be_i[bank][j]) begin
            storage_q[wr_row_i[bank]][8*j+:8] <= wr_data_i[bank][8*j+:8];
          end
        end
      end
    end

    // Read word
    always_ff @(posedge clk_i) begin
      if (rd_en_i[bank]) begin
        rd_data_q[bank] <= storage_q[rd_row_i[bank]];
      end
    end

    assign v0_row[bank] = storage_q[V0Row];
  end

  assign rd_data_o = rd_data_q;

  // Tap v0 straight from its rows, so it is current in the cycle after every write
  assign v0_o = {v0_row[word_bank(V0High)], v0_row[word_bank(V0Low)]};

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    read_row_known :
    assert property (@(posedge clk_i) rd_en_i[bank] |-> !$isunknown(rd_row_i[bank]));
    write_known :
    assert property (@(posedge clk_i) wr_en_i[bank] |-> !$isunknown(
        wr_row_i[bank]
    ) && !$isunknown(
        wr_be_i[bank]
    ));
  end
`endif

endmodule
