// Permute and mask unit

module spw_permute_unit
  import spw_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Instructions from the sequencer
    input  logic   insn_valid_i,
    output logic   insn_ready_o,
    input  vinsn_t insn_i,

    // Completion and scalar results
    output logic done_valid_o,
    output iid_t done_iid_o,
    output logic [EG_IDX_W:0] done_words_o,
    output spw_fp_pkg::fflags_t done_fflags_o,
    output logic scalar_valid_o,
    output scalar_result_t scalar_o,

    // Lane cross-lane ports
    output logic lane_rd_valid_o,
    output raw_rd_t lane_rd_o,
    input logic [NUM_LANES-1:0] lane_rd_data_valid_i,
    input lane_word_t [NUM_LANES-1:0] lane_rd_data_i,
    output logic lane_wr_valid_o,
    output raw_wr_t [NUM_LANES-1:0] lane_wr_o,
    input lane_report_t [NUM_LANES-1:0] lane_report_i
);

  localparam int unsigned WordCountW = EG_IDX_W + 1;
  localparam int unsigned CreditW = $clog2(LANE_QUEUE_DEPTH + 1);
  localparam int unsigned NumUnits = 4;
  localparam int unsigned UnitMove = 0;
  localparam int unsigned UnitEngine = 1;
  localparam int unsigned UnitReduce = 2;
  localparam int unsigned UnitCrypto = 3;

  typedef logic [WordCountW-1:0] word_count_t;
  typedef logic [CreditW-1:0] credit_t;

  logic busy_q;
  iid_t iid_q;
  logic [NumUnits-1:0] owner_q;
  word_count_t written_q;
  logic accept;

  // Route each operation to its sub-unit
  logic [NumUnits-1:0] route;

  always_comb begin
    route = '0;
    if (insn_i.op >= uop_code_t'(XLN_AESEF_VV)) begin
      route[UnitCrypto] = 1'b1;
    end else if (insn_i.op >= uop_code_t'(XLN_RED_SUM)) begin
      route[UnitReduce] = 1'b1;
    end else if (insn_i.op >= uop_code_t'(XLN_SLIDEUP)) begin
      route[UnitEngine] = 1'b1;
    end else begin
      route[UnitMove] = 1'b1;
    end
  end

  assign insn_ready_o = !busy_q;
  assign accept = insn_valid_i && insn_ready_o;

  // Returned read data, one queue per lane
  logic [NUM_LANES-1:0] data_empty;
  logic [NUM_LANES-1:0] data_full;
  lane_word_t [NUM_LANES-1:0] data_head;
  logic data_valid;
  logic data_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Fill levels are not needed because the read window bounds them
  logic [NUM_LANES-1:0][$clog2(LANE_QUEUE_DEPTH+1)-1:0] data_count;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_data
    spw_fifo #(
        .data_t(lane_word_t),
        .Depth (LANE_QUEUE_DEPTH)
    ) u_data_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (lane_rd_data_valid_i[lane]),
        .data_i (lane_rd_data_i[lane]),
        .full_o (data_full[lane]),
        .pop_i  (data_pop),
        .data_o (data_head[lane]),
        .empty_o(data_empty[lane]),
        .count_o(data_count[lane])
    );
  end

  assign data_valid = ~|data_empty;

  // Bound reads in flight by the queue space
  credit_t rd_inflight_q;
  logic rd_ready;
  logic rd_fire;

  assign rd_ready = (rd_inflight_q < credit_t'(LANE_QUEUE_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_inflight_q <= '0;
    end else begin
      rd_inflight_q <= rd_inflight_q + credit_t'(rd_fire) - credit_t'(data_pop);
    end
  end

  // Write credits per lane
  credit_t [NUM_LANES-1:0] wr_pending_q;
  logic wr_ready;
  logic wr_fire;

  always_comb begin
    wr_ready = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (wr_pending_q[lane] == credit_t'(LANE_QUEUE_DEPTH)) begin
        wr_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pending_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wr_pending_q[lane] <= wr_pending_q[lane] + credit_t'(wr_fire)
            - credit_t'(lane_report_i[lane].write_done[PORT_XLN_WR]);
      end
    end
  end

  // Instantiate the sub-units
  logic [NumUnits-1:0] unit_rd_valid;
  word_idx_t [NumUnits-1:0] unit_rd_word;
  logic [NumUnits-1:0] unit_pop;
  logic [NumUnits-1:0] unit_wr_valid;
  raw_wr_t [NumUnits-1:0][NUM_LANES-1:0] unit_wr;
  logic [NumUnits-1:0] unit_done;
  logic [NumUnits-1:0] unit_scalar_valid;
  xlen_t [NumUnits-1:0] unit_scalar;
  spw_fp_pkg::fflags_t reduce_fflags;

  spw_perm_move u_move (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept && route[UnitMove]),
      .insn_i        (insn_i),
      .rd_valid_o    (unit_rd_valid[UnitMove]),
      .rd_word_o     (unit_rd_word[UnitMove]),
      .rd_ready_i    (rd_ready && owner_q[UnitMove]),
      .data_valid_i  (data_valid && owner_q[UnitMove]),
      .data_i        (data_head),
      .data_pop_o    (unit_pop[UnitMove]),
      .wr_valid_o    (unit_wr_valid[UnitMove]),
      .wr_o          (unit_wr[UnitMove]),
      .wr_ready_i    (wr_ready && owner_q[UnitMove]),
      .done_o        (unit_done[UnitMove]),
      .scalar_valid_o(unit_scalar_valid[UnitMove]),
      .scalar_o      (unit_scalar[UnitMove])
  );

  spw_perm_engine u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept && route[UnitEngine]),
      .insn_i        (insn_i),
      .rd_valid_o    (unit_rd_valid[UnitEngine]),
      .rd_word_o     (unit_rd_word[UnitEngine]),
      .rd_ready_i    (rd_ready && owner_q[UnitEngine]),
      .data_valid_i  (data_valid && owner_q[UnitEngine]),
      .data_i        (data_head),
      .data_pop_o    (unit_pop[UnitEngine]),
      .wr_valid_o    (unit_wr_valid[UnitEngine]),
      .wr_o          (unit_wr[UnitEngine]),
      .wr_ready_i    (wr_ready && owner_q[UnitEngine]),
      .done_o        (unit_done[UnitEngine]),
      .scalar_valid_o(unit_scalar_valid[UnitEngine]),
      .scalar_o      (unit_scalar[UnitEngine])
  );

  spw_reduce_unit u_reduce (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (accept && route[UnitReduce]),
      .insn_i       (insn_i),
      .rd_valid_o   (unit_rd_valid[UnitReduce]),
      .rd_word_o    (unit_rd_word[UnitReduce]),
      .rd_ready_i   (rd_ready && owner_q[UnitReduce]),
      .data_valid_i (data_valid && owner_q[UnitReduce]),
      .data_i       (data_head),
      .data_pop_o   (unit_pop[UnitReduce]),
      .wr_valid_o   (unit_wr_valid[UnitReduce]),
      .wr_o         (unit_wr[UnitReduce]),
      .wr_ready_i   (wr_ready && owner_q[UnitReduce]),
      .done_o       (unit_done[UnitReduce]),
      .done_fflags_o(reduce_fflags)
  );

  assign unit_scalar_valid[UnitReduce] = 1'b0;
  assign unit_scalar[UnitReduce] = '0;

  spw_crypto_unit u_crypto (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept && route[UnitCrypto]),
      .insn_i      (insn_i),
      .rd_valid_o  (unit_rd_valid[UnitCrypto]),
      .rd_word_o   (unit_rd_word[UnitCrypto]),
      .rd_ready_i  (rd_ready && owner_q[UnitCrypto]),
      .data_valid_i(data_valid && owner_q[UnitCrypto]),
      .data_i      (data_head),
      .data_pop_o  (unit_pop[UnitCrypto]),
      .wr_valid_o  (unit_wr_valid[UnitCrypto]),
      .wr_o        (unit_wr[UnitCrypto]),
      .wr_ready_i  (wr_ready && owner_q[UnitCrypto]),
      .done_o      (unit_done[UnitCrypto])
  );

  assign unit_scalar_valid[UnitCrypto] = 1'b0;
  assign unit_scalar[UnitCrypto] = '0;

  // Merge the sub-unit requests of the owner
  word_idx_t rd_word;
  raw_wr_t [NUM_LANES-1:0] wr_next;
  logic finish;
  logic scalar_valid;
  xlen_t scalar_value;

  always_comb begin
    rd_fire = 1'b0;
    rd_word = '0;
    data_pop = 1'b0;
    wr_fire = 1'b0;
    wr_next = unit_wr[UnitMove];
    finish = 1'b0;
    scalar_valid = 1'b0;
    scalar_value = '0;
    for (int unit = 0; unit < NumUnits; unit++) begin
      if (owner_q[unit]) begin
        rd_fire = unit_rd_valid[unit];
        rd_word = unit_rd_word[unit];
        data_pop = unit_pop[unit];
        wr_fire = unit_wr_valid[unit];
        wr_next = unit_wr[unit];
        finish = unit_done[unit];
        scalar_valid = unit_scalar_valid[unit];
        scalar_value = unit_scalar[unit];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      iid_q <= '0;
      owner_q <= '0;
      written_q <= '0;
    end else if (accept) begin
      busy_q <= 1'b1;
      iid_q <= insn_i.iid;
      owner_q <= route;
      written_q <= '0;
    end else begin
      written_q <= written_q + word_count_t'(wr_fire);
      if (finish) begin
        busy_q  <= 1'b0;
        owner_q <= '0;
      end
    end
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rd_valid_o <= 1'b0;
      lane_wr_valid_o <= 1'b0;
      done_valid_o <= 1'b0;
      scalar_valid_o <= 1'b0;
    end else begin
      lane_rd_valid_o <= rd_fire;
      lane_wr_valid_o <= wr_fire;
      done_valid_o <= finish;
      scalar_valid_o <= scalar_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_rd_o.iid <= iid_q;
    lane_rd_o.word <= rd_word;
    lane_wr_o <= wr_next;
    done_iid_o <= iid_q;
    done_words_o <= written_q + word_count_t'(wr_fire);
    done_fflags_o <= owner_q[UnitReduce] ? reduce_fflags : '0;
    scalar_o.iid <= iid_q;
    scalar_o.value <= scalar_value;
  end

`ifndef SYNTHESIS
  data_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(lane_rd_data_valid_i & data_full) == 1'b0);
  only_known_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> insn_i.op inside {XLN_RESHUFFLE, XLN_MV_X_S, XLN_FMV_F_S, XLN_MV_S_X, XLN_FMV_S_F,
                                  XLN_MV_NR, [XLN_SLIDEUP : XLN_MSOF], [XLN_RED_SUM : XLN_RED_WSUM],
                                  [XLN_RED_FUSUM : XLN_RED_FWOSUM], [XLN_AESEF_VV : XLN_AESKF2],
                                  [XLN_SHA2MS : XLN_SHA2CL], XLN_GHSH, XLN_GMUL,
                                  [XLN_SM4K : XLN_SM4R_VS], XLN_SM3ME, XLN_SM3C});
  write_credit_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> wr_ready);
  read_credit_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire |-> rd_ready);
  one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(owner_q));
  pop_with_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_pop |-> data_valid);
`endif

endmodule
