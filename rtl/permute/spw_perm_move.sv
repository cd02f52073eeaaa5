// Reshuffles, scalar moves and whole-register moves

module spw_perm_move
  import spw_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Memory and arithmetic fields of the shared instruction struct are not used here
    input vinsn_t insn_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic rd_valid_o,
    output word_idx_t rd_word_o,
    input logic rd_ready_i,

    input logic data_valid_i,
    input lane_word_t [NUM_LANES-1:0] data_i,
    output logic data_pop_o,

    output logic wr_valid_o,
    output raw_wr_t [NUM_LANES-1:0] wr_o,
    input logic wr_ready_i,

    output logic  done_o,
    output logic  scalar_valid_o,
    output xlen_t scalar_o
);

  localparam int unsigned WordCountW = EG_IDX_W + 1;
  localparam int unsigned EgBytesLog2 = $clog2(EG_BYTES);
  localparam int unsigned LanesLog2 = $clog2(NUM_LANES);

  typedef logic [WordCountW-1:0] word_count_t;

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

  // Count the words of each operation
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

  // Issue reads in word order
  assign rd_valid_o = busy_q && (rd_issued_q != rd_total_q) && rd_ready_i;

  always_comb begin
    if (insn_q.op == XLN_RESHUFFLE || insn_q.op == XLN_MV_NR) begin
      rd_word_o = word_idx_t'({insn_q.vs2.base, 1'b0}) + word_idx_t'(rd_issued_q);
    end else begin
      rd_word_o = word_idx_t'({insn_q.vs2.base, 1'b0});
    end
  end

  // Convert the head word group
  logic [EG_W-1:0] head_eg;
  lane_word_t [NUM_LANES-1:0] reshuffled;

  spw_stripe u_stripe (
      .layout_i(insn_q.src_layout),
      .lanes_i(data_i),
      .eg_o(head_eg)
  );

  spw_unstripe u_unstripe (
      .layout_i(insn_q.dst_layout),
      .eg_i(head_eg),
      .lanes_o(reshuffled)
  );

  // Extend element 0 to a scalar
  always_comb begin
    unique case (insn_q.sew)
      EW8: begin
        scalar_o = (insn_q.op == XLN_FMV_F_S) ? {56'hff_ffff_ffff_ffff, head_eg[7:0]}
            : {{56{head_eg[7]}}, head_eg[7:0]};
      end
      EW16: begin
        scalar_o = (insn_q.op == XLN_FMV_F_S) ? {48'hffff_ffff_ffff, head_eg[15:0]}
            : {{48{head_eg[15]}}, head_eg[15:0]};
      end
      EW32: begin
        scalar_o = (insn_q.op == XLN_FMV_F_S) ? {32'hffff_ffff, head_eg[31:0]}
            : {{32{head_eg[31]}}, head_eg[31:0]};
      end
      default: scalar_o = head_eg[63:0];
    endcase
  end

  // Select the write
  logic is_scalar_read;
  logic is_scalar_write;
  logic wr_from_data;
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
      wr_o[lane].iid = insn_q.iid;
      if (is_scalar_write) begin
        wr_o[lane].word = word_idx_t'({insn_q.vd.base, 1'b0});
        wr_o[lane].data = insn_q.scalar;
        wr_o[lane].be   = (lane == 0) ? scalar_be : '0;
      end else begin
        wr_o[lane].word = word_idx_t'({insn_q.vd.base, 1'b0}) + word_idx_t'(wr_issued_q);
        wr_o[lane].data = (insn_q.op == XLN_RESHUFFLE) ? reshuffled[lane] : data_i[lane];
        wr_o[lane].be   = (insn_q.op == XLN_MV_NR) ? move_be[lane] : '1;
      end
    end
  end

  assign wr_valid_o = busy_q && (wr_issued_q != wr_total_q) && wr_ready_i
      && (is_scalar_write || (wr_from_data && data_valid_i));
  assign scalar_valid_o = busy_q && is_scalar_read && data_valid_i && !scalar_sent_q;
  assign data_pop_o = (wr_valid_o && wr_from_data) || scalar_valid_o;

  // Finish once every read is consumed and every write issued
  assign done_o = busy_q && (wr_issued_q == wr_total_q) && (rd_popped_q == rd_total_q)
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
    end else if (start_i) begin
      busy_q <= 1'b1;
      insn_q <= insn_i;
      rd_total_q <= rd_total;
      wr_total_q <= wr_total;
      rd_issued_q <= '0;
      rd_popped_q <= '0;
      wr_issued_q <= '0;
      scalar_sent_q <= 1'b0;
    end else begin
      if (rd_valid_o) begin
        rd_issued_q <= rd_issued_q + 1'b1;
      end
      if (data_pop_o) begin
        rd_popped_q <= rd_popped_q + 1'b1;
      end
      if (wr_valid_o) begin
        wr_issued_q <= wr_issued_q + 1'b1;
      end
      if (scalar_valid_o) begin
        scalar_sent_q <= 1'b1;
      end
      if (done_o) begin
        busy_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
`endif

endmodule
