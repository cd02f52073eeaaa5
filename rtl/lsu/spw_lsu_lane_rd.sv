// LSU register reads

module spw_lsu_lane_rd
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Instruction queue
    input qmask_t ent_live_i,
    input lsu_entry_t [QUEUE_DEPTH-1:0] ent_i,
    output qmask_t busy_o,

    // Requests from the sequencer
    input logic rd_valid_i,
    output logic rd_ready_o,
    input lsu_rd_req_t rd_i,

    // Lane read port
    output logic lane_rd_valid_o,
    output raw_rd_t lane_rd_o,
    input logic [NUM_LANES-1:0] lane_rd_data_valid_i,
    input lane_word_t [NUM_LANES-1:0] lane_rd_data_i,
    input logic [NUM_LANES-1:0] read_done_i,

    // Store data buffer
    input logic seg_room_i,
    input seg_idx_t seg_tail_i,
    output logic seg_alloc_o,
    output qidx_t seg_alloc_qidx_o,
    output eg_idx_t seg_alloc_eg_o,
    output logic seg_fill_o,
    output seg_idx_t seg_fill_idx_o,
    output logic [EG_W-1:0] seg_fill_data_o,

    // Index buffer
    input logic index_room_i,
    output logic index_alloc_o,
    output qidx_t index_alloc_qidx_o,
    output logic index_fill_o,
    output logic [EG_W-1:0] index_fill_data_o,

    // Mask words
    output logic mask_fill_o,
    output qidx_t mask_fill_qidx_o,
    output logic mask_fill_word_o,
    output logic [EG_W-1:0] mask_fill_data_o,

    output logic idle_o
);

  localparam int unsigned PendingW = $clog2(RAW_CREDITS + 1);

  // Find the live instruction of the request
  logic hit;
  qidx_t hit_qidx;
  logic wants_seg;
  logic wants_index;
  logic credit_available;
  logic credit_idle;
  logic track_full;
  logic track_empty;
  logic accept;
  lane_read_t track_in;
  lane_read_t track_head;
  logic track_pop;

  always_comb begin
    hit = 1'b0;
    hit_qidx = '0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (ent_live_i[q] && (ent_i[q].iid == rd_i.iid)
          && ((rd_i.kind == LSU_RD_MASK) || ((rd_i.kind == LSU_RD_DATA) && ent_i[q].is_store)
              || ((rd_i.kind == LSU_RD_INDEX) && ent_i[q].elem)))
      begin
        hit = 1'b1;
        hit_qidx = qidx_t'(q);
      end
    end
  end

  // Take a request only when its data has a place to go
  // The room check goes by the kind alone, so the ready never waits on the search above.
  assign wants_seg = (rd_i.kind == LSU_RD_DATA);
  assign wants_index = (rd_i.kind == LSU_RD_INDEX);
  assign rd_ready_o = enable_i && credit_available && !track_full && (!wants_seg || seg_room_i)
      && (!wants_index || index_room_i);
  assign accept = rd_valid_i && rd_ready_o;

  assign seg_alloc_o = accept && hit && wants_seg;
  assign seg_alloc_qidx_o = hit_qidx;
  assign seg_alloc_eg_o = rd_i.eg;

  always_comb begin
    track_in.kind = rd_i.kind;
    track_in.hit  = hit;
    track_in.qidx = hit_qidx;
    track_in.eg   = rd_i.eg;
    track_in.seg  = seg_tail_i;
  end

  spw_lsu_credit #(
      .Credits(RAW_CREDITS)
  ) u_credit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .spend_i(accept),
      .done_i(read_done_i),
      .available_o(credit_available),
      .idle_o(credit_idle)
  );

  spw_fifo #(
      .data_t(lane_read_t),
      .Depth (RAW_CREDITS)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (accept),
      .data_i (track_in),
      .full_o (track_full),
      .pop_i  (track_pop),
      .data_o (track_head),
      .empty_o(track_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Forward to the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rd_valid_o <= 1'b0;
      lane_rd_o <= '0;
    end else begin
      lane_rd_valid_o <= accept;
      if (accept) begin
        lane_rd_o.iid  <= rd_i.iid;
        lane_rd_o.word <= rd_i.word;
      end
    end
  end

  // Lanes may answer in different cycles, so each lane has its own queue
  logic [NUM_LANES-1:0] lane_empty;
  logic [NUM_LANES-1:0] lane_full;
  lane_word_t [NUM_LANES-1:0] lane_word;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    spw_fifo #(
        .data_t(lane_word_t),
        .Depth (RAW_CREDITS)
    ) u_words (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (lane_rd_data_valid_i[lane]),
        .data_i (lane_rd_data_i[lane]),
        .full_o (lane_full[lane]),
        .pop_i  (track_pop),
        .data_o (lane_word[lane]),
        .empty_o(lane_empty[lane]),
        // verilator lint_off PINCONNECTEMPTY
        .count_o()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  assign track_pop = !track_empty && !(|lane_empty);

  // Convert to memory order with the layout of the register read
  layout_e track_layout;
  logic [EG_W-1:0] memory_order;

  always_comb begin
    unique case (track_head.kind)
      LSU_RD_MASK: track_layout = ent_i[track_head.qidx].mask_layout;
      LSU_RD_INDEX: track_layout = ent_i[track_head.qidx].index_layout;
      default: track_layout = ent_i[track_head.qidx].data_layout;
    endcase
  end

  spw_stripe u_stripe (
      .layout_i(track_layout),
      .lanes_i(lane_word),
      .eg_o(memory_order)
  );

  assign seg_fill_o = track_pop && track_head.hit && (track_head.kind == LSU_RD_DATA);
  assign seg_fill_idx_o = track_head.seg;
  assign seg_fill_data_o = memory_order;
  assign index_alloc_o = accept && hit && wants_index;
  assign index_alloc_qidx_o = hit_qidx;
  assign index_fill_o = track_pop && track_head.hit && (track_head.kind == LSU_RD_INDEX);
  assign index_fill_data_o = memory_order;
  assign mask_fill_o = track_pop && track_head.hit && (track_head.kind == LSU_RD_MASK);
  assign mask_fill_qidx_o = track_head.qidx;
  assign mask_fill_word_o = track_head.eg[0];
  assign mask_fill_data_o = memory_order;

  // Reads in flight per instruction
  logic [QUEUE_DEPTH-1:0][PendingW-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        logic add;
        logic sub;
        add = accept && hit && (hit_qidx == qidx_t'(q));
        sub = track_pop && track_head.hit && (track_head.qidx == qidx_t'(q));
        pending_q[q] <= pending_q[q] + PendingW'(add) - PendingW'(sub);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      busy_o[q] = (pending_q[q] != '0);
    end
  end

  assign idle_o = track_empty && credit_idle && !lane_rd_valid_o;

`ifndef SYNTHESIS
  lane_words_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_rd_data_valid_i & lane_full) == '0);
  lane_words_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_rd_data_valid_i != '0 |-> !track_empty || accept);
`endif

endmodule
