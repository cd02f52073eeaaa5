// Register reads of one memory stream

module spw_seq_mem_read
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Window
    input iid_mask_t cand_i,
    input iid_t start_i,
    input entry_t [WINDOW_DEPTH-1:0] entry_i,
    input iid_mask_t stop_i,

    // Scoreboard
    output sb_query_t query_o,
    input  logic      block_i,

    // Request towards the arbiter
    output logic req_valid_o,
    output lsu_rd_req_t req_o,
    output logic req_last_o,
    output logic req_first_field_o,
    input logic req_take_i
);

  localparam int unsigned NumHeads = 2;

  logic gen_valid_q;
  iid_t gen_iid_q;
  entry_t gen_entry_q;
  mem_read_t gen_read_q;
  logic gen_valid_d;
  iid_t gen_iid_d;
  entry_t gen_entry_d;
  mem_read_t gen_read_d;

  mem_read_t next_read;
  word_idx_t read_word;
  logic next_valid;
  iid_t next_iid;
  entry_t next_entry;

  spw_seq_heads #(
      .NumHeads(NumHeads)
  ) u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_i      (cand_i),
      .start_i     (start_i),
      .stop_i      (stop_i),
      .busy_valid_i(gen_valid_q),
      .busy_iid_i  (gen_iid_q),
      // Head valid bits are not needed here
      // verilator lint_off PINCONNECTEMPTY
      .head_valid_o(),
      // verilator lint_on PINCONNECTEMPTY
      .next_valid_o(next_valid),
      .next_iid_o  (next_iid)
  );

  // Read the window entry of the next instruction
  assign next_entry = entry_i[next_iid];

  assign next_read = next_mem_read(gen_entry_q, gen_read_q);
  assign read_word = mem_read_word(gen_entry_q, gen_read_q);

  // Wait for every older writer of the word
  assign req_valid_o = gen_valid_q && !stop_i[gen_iid_q] && !block_i;
  assign req_o.iid = gen_iid_q;
  assign req_o.kind = gen_read_q.kind;
  assign req_o.eg = mem_read_eg(gen_entry_q, gen_read_q);
  assign req_o.word = read_word;
  assign req_last_o = !next_read.valid;
  assign req_first_field_o = (gen_read_q.field == '0);

  always_comb begin
    query_o = '0;
    query_o.valid = gen_valid_q;
    query_o.iid = gen_iid_q;
    query_o.read[0] = span(1'b1, read_word, read_word);
  end

  // Advance the generator
  always_comb begin
    gen_valid_d = gen_valid_q;
    gen_iid_d   = gen_iid_q;
    gen_entry_d = gen_entry_q;
    gen_read_d  = gen_read_q;
    if (gen_valid_q && stop_i[gen_iid_q]) begin
      gen_valid_d = 1'b0;
    end else if (req_take_i && next_read.valid) begin
      gen_read_d = next_read;
    end else if ((req_take_i || !gen_valid_q) && next_valid) begin
      gen_valid_d = 1'b1;
      gen_iid_d   = next_iid;
      gen_entry_d = next_entry;
      gen_read_d  = first_mem_read(next_entry);
    end else if (req_take_i) begin
      gen_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
      gen_iid_q   <= '0;
    end else begin
      gen_valid_q <= gen_valid_d;
      gen_iid_q   <= gen_iid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    gen_entry_q <= gen_entry_d;
    gen_read_q  <= gen_read_d;
  end

`ifndef SYNTHESIS
  take_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take_i |-> req_valid_o);
  loaded_read_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_valid_q |-> gen_read_q.valid);
`endif

endmodule
