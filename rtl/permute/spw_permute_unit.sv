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

  typedef logic [WordCountW-1:0] word_count_t;
  typedef logic [CreditW-1:0] credit_t;

  // Instruction register
  logic busy_q;
  // verilator lint_off UNUSEDSIGNAL
  // Memory and arithmetic fields of the shared instruction struct are not used here
  vinsn_t insn_q;
  // verilator lint_on UNUSEDSIGNAL
  word_count_t rd_total_q;
  word_count_t wr_total_q;
  word_count_t rd_issued_q;
  word_count_t rd_popped_q;
  word_count_t wr_issued_q;
  logic scalar_sent_q;

  logic accept;
  logic finish;

  // Words each operation reads and writes
  word_count_t rd_total;
  word_count_t wr_total;
  logic [2:0] group_log2;

  always_comb begin
    group_log2 = {1'b0, insn_i.vd.emul_log2};
    rd_total   = '0;
    wr_total   = '0;
    unique case (insn_i.op)
      XLN_RESHUFFLE: begin
        rd_total = word_count_t'(WORDS_PER_REG);
        wr_total = word_count_t'(WORDS_PER_REG);
      end
      XLN_MV_X_S, XLN_FMV_F_S: begin
        rd_total = word_count_t'(1);
      end
      XLN_MV_S_X, XLN_FMV_S_F: begin
        wr_total = (insn_i.vstart < insn_i.vl) ? word_count_t'(1) : '0;
      end
      XLN_MV_NR: begin
        rd_total = (insn_i.vstart < insn_i.evl) ? word_count_t'(WORDS_PER_REG << group_log2) : '0;
        wr_total = rd_total;
      end
      default: begin
        rd_total = '0;
        wr_total = '0;
      end
    endcase
  end

  assign insn_ready_o = !busy_q;
  assign accept = insn_valid_i && insn_ready_o;

  // Returned read data, one queue per lane
  logic [NUM_LANES-1:0] data_empty;
  logic [NUM_LANES-1:0] data_full;
  lane_word_t [NUM_LANES-1:0] data_head;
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

  // Write credits per lane
  credit_t [NUM_LANES-1:0] wr_pending_q;
  logic wr_credit_ok;
  logic wr_fire;

  always_comb begin
    wr_credit_ok = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (wr_pending_q[lane] == credit_t'(LANE_QUEUE_DEPTH)) begin
        wr_credit_ok = 1'b0;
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

  // Read issue, bounded by the data queue space
  word_count_t rd_inflight;
  logic rd_fire;
  word_idx_t rd_word;

  assign rd_inflight = rd_issued_q - rd_popped_q;
  assign rd_fire = busy_q && (rd_issued_q != rd_total_q)
      && (rd_inflight < word_count_t'(LANE_QUEUE_DEPTH));

  always_comb begin
    if (insn_q.op == XLN_RESHUFFLE || insn_q.op == XLN_MV_NR) begin
      rd_word = word_idx_t'({insn_q.vs2.base, 1'b0}) + word_idx_t'(rd_issued_q);
    end else begin
      rd_word = word_idx_t'({insn_q.vs2.base, 1'b0});
    end
  end

  // Convert the head word group
  logic data_ready;
  logic [EG_W-1:0] head_eg;
  lane_word_t [NUM_LANES-1:0] reshuffled;

  assign data_ready = ~|data_empty;

  spw_stripe u_stripe (
      .layout_i(insn_q.src_layout),
      .lanes_i(data_head),
      .eg_o(head_eg)
  );

  spw_unstripe u_unstripe (
      .layout_i(insn_q.dst_layout),
      .eg_i(head_eg),
      .lanes_o(reshuffled)
  );

  // Element 0 as a scalar
  xlen_t element_zero;

  always_comb begin
    unique case (insn_q.sew)
      EW8: begin
        element_zero = (insn_q.op == XLN_FMV_F_S) ? {56'hff_ffff_ffff_ffff, head_eg[7:0]}
            : {{56{head_eg[7]}}, head_eg[7:0]};
      end
      EW16: begin
        element_zero = (insn_q.op == XLN_FMV_F_S) ? {48'hffff_ffff_ffff, head_eg[15:0]}
            : {{48{head_eg[15]}}, head_eg[15:0]};
      end
      EW32: begin
        element_zero = (insn_q.op == XLN_FMV_F_S) ? {32'hffff_ffff, head_eg[31:0]}
            : {{32{head_eg[31]}}, head_eg[31:0]};
      end
      default: element_zero = head_eg[63:0];
    endcase
  end

  // Write selection
  logic is_scalar_read;
  logic is_scalar_write;
  logic wr_from_data;
  raw_wr_t [NUM_LANES-1:0] wr_next;
  lane_be_t scalar_be;

  assign is_scalar_read = (insn_q.op == XLN_MV_X_S) || (insn_q.op == XLN_FMV_F_S);
  assign is_scalar_write = (insn_q.op == XLN_MV_S_X) || (insn_q.op == XLN_FMV_S_F);
  assign wr_from_data = (insn_q.op == XLN_RESHUFFLE) || (insn_q.op == XLN_MV_NR);

  always_comb begin
    unique case (insn_q.sew)
      EW8: scalar_be = 8'h01;
      EW16: scalar_be = 8'h03;
      EW32: scalar_be = 8'h0f;
      default: scalar_be = 8'hff;
    endcase
  end

  // Keep elements below vstart
  // A resumed whole-register move has both groups in the SEW layout, where lane byte b of EG g in
  // lane L holds element g * N + 4 * (b >> log2(SEW / 8)) + L, for N elements per EG.
  localparam int unsigned EgBytesLog2 = $clog2(EG_BYTES);
  localparam int unsigned LanesLog2 = $clog2(NUM_LANES);

  lane_be_t [NUM_LANES-1:0] move_be;
  vl_t [NUM_LANES-1:0][LANE_WORD_BYTES-1:0] move_element;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int b = 0; b < LANE_WORD_BYTES; b++) begin
        move_element[lane][b] = (vl_t'(wr_issued_q) << (EgBytesLog2 - int'(insn_q.sew)))
            + (vl_t'(b >> int'(insn_q.sew)) << LanesLog2) + vl_t'(lane);
        move_be[lane][b] = (move_element[lane][b] >= insn_q.vstart);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wr_next[lane].iid = insn_q.iid;
      if (is_scalar_write) begin
        wr_next[lane].word = word_idx_t'({insn_q.vd.base, 1'b0});
        wr_next[lane].data = insn_q.scalar;
        wr_next[lane].be   = (lane == 0) ? scalar_be : '0;
      end else begin
        wr_next[lane].word = word_idx_t'({insn_q.vd.base, 1'b0}) + word_idx_t'(wr_issued_q);
        wr_next[lane].data = (insn_q.op == XLN_RESHUFFLE) ? reshuffled[lane] : data_head[lane];
        wr_next[lane].be   = (insn_q.op == XLN_MV_NR) ? move_be[lane] : '1;
      end
    end
  end

  assign wr_fire = busy_q && (wr_issued_q != wr_total_q) && wr_credit_ok
      && (is_scalar_write || (wr_from_data && data_ready));
  assign data_pop = (wr_fire && wr_from_data)
      || (busy_q && is_scalar_read && data_ready && !scalar_sent_q);

  // Completion once every read is consumed and every write issued
  assign finish = busy_q && (wr_issued_q == wr_total_q) && (rd_popped_q == rd_total_q)
      && (!is_scalar_read || scalar_sent_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      insn_q <= '0;
      rd_total_q <= '0;
      wr_total_q <= '0;
      rd_issued_q <= '0;
      rd_popped_q <= '0;
      wr_issued_q <= '0;
      scalar_sent_q <= 1'b0;
    end else begin
      if (accept) begin
        busy_q <= 1'b1;
        insn_q <= insn_i;
        rd_total_q <= rd_total;
        wr_total_q <= wr_total;
        rd_issued_q <= '0;
        rd_popped_q <= '0;
        wr_issued_q <= '0;
        scalar_sent_q <= 1'b0;
      end else begin
        if (rd_fire) begin
          rd_issued_q <= rd_issued_q + 1'b1;
        end
        if (data_pop) begin
          rd_popped_q <= rd_popped_q + 1'b1;
        end
        if (wr_fire) begin
          wr_issued_q <= wr_issued_q + 1'b1;
        end
        if (busy_q && is_scalar_read && data_ready && !scalar_sent_q) begin
          scalar_sent_q <= 1'b1;
        end
        if (finish) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Output registers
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
      scalar_valid_o <= busy_q && is_scalar_read && data_ready && !scalar_sent_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_rd_o.iid <= insn_q.iid;
    lane_rd_o.word <= rd_word;
    lane_wr_o <= wr_next;
    done_iid_o <= insn_q.iid;
    done_words_o <= wr_total_q;
    scalar_o.iid <= insn_q.iid;
    scalar_o.value <= element_zero;
  end

  // Reduction flags join with the reduction unit
  assign done_fflags_o = '0;

`ifndef SYNTHESIS
  data_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(lane_rd_data_valid_i & data_full) == 1'b0);
  only_known_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> insn_i.op inside {XLN_RESHUFFLE, XLN_MV_X_S, XLN_FMV_F_S, XLN_MV_S_X,
                                  XLN_FMV_S_F, XLN_MV_NR});
  write_credit_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> wr_credit_ok);
`endif

endmodule
