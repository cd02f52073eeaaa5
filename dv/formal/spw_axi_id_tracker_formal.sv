// AXI ID tracker proof harness

module spw_axi_id_tracker_formal
  import spw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic req_i,
  input logic [1:0] req_id_i,
  input logic resp_i,
  input logic [1:0] resp_id_i
);

  localparam spw_cfg_t SmallCfg = '{
    vlen: 512,
    elen: 64,
    num_lanes: 4,
    num_vregs: 32,
    num_scratch_vregs: 16,
    num_acc_vregs: 2,
    window_depth: 32,
    lane_queue_depth: 8,
    read_slots: 4,
    write_slots: 2,
    tag_width: 8,
    vaddr_width: 64,
    paddr_width: 56,
    page_bits: 12,
    axi_data_width: 256,
    axi_id_width: 2,
    max_burst_beats: 8
  };
  localparam int unsigned NumIds = SmallCfg.read_slots;

  logic [NumIds-1:0] busy;
  logic free_valid;
  logic [1:0] free_id;
  logic [2:0] count;
  logic error;

  spw_axi_id_tracker #(
    .Cfg (SmallCfg),
    .IsWrite (1'b0)
  ) u_tracker (
    .clk_i (clk_i),
    .rst_ni (rst_ni),
    .req_i (req_i),
    .req_id_i (req_id_i),
    .resp_i (resp_i),
    .resp_id_i (resp_id_i),
    .busy_o (busy),
    .free_valid_o (free_valid),
    .free_id_o (free_id),
    .count_o (count),
    .error_o (error)
  );

  // Count outstanding requests per ID independently
  logic [NumIds-1:0][1:0] outstanding_q;
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      for (int id = 0; id < NumIds; id++) begin
        outstanding_q[id] <= outstanding_q[id]
            + 2'((req_i && req_id_i == 2'(id)))
            - 2'((resp_i && resp_id_i == 2'(id)));
      end
    end
  end

  // Start in reset
  logic init_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done_q <= 1'b1;
  end

  always_comb begin
    if (!init_done_q) begin
      assume (!rst_ni);
    end
  end

  // Manager takes only a free ID, and the subordinate answers only outstanding IDs
  always_comb begin
    if (rst_ni) begin
      assume (!req_i || (free_valid && req_id_i == free_id));
      assume (!resp_i || outstanding_q[resp_id_i] != 2'd0);
    end
  end

  // Nothing lost or duplicated, and the count matches
  always_comb begin
    if (rst_ni && started_q) begin
      for (int id = 0; id < NumIds; id++) begin
        assert (outstanding_q[id] <= 2'd1);
        assert (busy[id] == (outstanding_q[id] == 2'd1));
      end
      assert (!error);
      assert (32'(count) == 32'($countones(busy)));
      assert (free_valid == (32'(count) < NumIds));
      assert (!free_valid || !busy[free_id]);
    end
  end

endmodule
