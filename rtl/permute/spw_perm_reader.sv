// Cross-lane operand reader

module spw_perm_reader
  import spw_pkg::*;
#(
    parameter int unsigned NumSegments = 4,
    localparam int unsigned SegmentW = $clog2(NumSegments),
    localparam int unsigned CountW = EG_IDX_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input word_idx_t [NumSegments-1:0] base_i,
    input logic [NumSegments-1:0][CountW-1:0] count_i,

    output logic rd_valid_o,
    output word_idx_t rd_word_o,
    input logic rd_ready_i,

    input logic pop_i,
    output logic pop_valid_o,
    output logic [SegmentW-1:0] pop_segment_o,
    output logic [CountW-1:0] pop_index_o,
    output logic idle_o
);

  typedef logic [SegmentW-1:0] segment_t;
  typedef logic [CountW-1:0] count_t;

  word_idx_t [NumSegments-1:0] base_q;
  count_t [NumSegments-1:0] count_q;

  logic issue_active_q;
  segment_t issue_segment_q;
  count_t issue_index_q;
  logic pop_active_q;
  segment_t pop_segment_q;
  count_t pop_index_q;

  // Find the first segment with words at or after a position
  function automatic logic next_segment(input count_t [NumSegments-1:0] counts,
                                        input int unsigned from, output segment_t found);
    found = '0;
    for (int s = NumSegments - 1; s >= 0; s--) begin
      if (s >= from && counts[s] != '0) begin
        found = segment_t'(s);
      end
    end
    for (int s = 0; s < NumSegments; s++) begin
      if (s >= from && counts[s] != '0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic start_any;
  segment_t start_segment;
  logic issue_last;
  logic issue_more;
  segment_t issue_next;
  logic pop_last;
  logic pop_more;
  segment_t pop_next;
  logic issue_fire;

  always_comb begin
    start_any  = next_segment(count_i, 0, start_segment);
    issue_more = next_segment(count_q, 32'(issue_segment_q) + 1, issue_next);
    pop_more   = next_segment(count_q, 32'(pop_segment_q) + 1, pop_next);
  end

  assign issue_last = (issue_index_q + 1'b1 == count_q[issue_segment_q]);
  assign pop_last = (pop_index_q + 1'b1 == count_q[pop_segment_q]);

  assign rd_valid_o = issue_active_q && rd_ready_i;
  assign rd_word_o = base_q[issue_segment_q] + word_idx_t'(issue_index_q);
  assign issue_fire = rd_valid_o;

  assign pop_valid_o = pop_active_q;
  assign pop_segment_o = pop_segment_q;
  assign pop_index_o = pop_index_q;
  assign idle_o = !issue_active_q && !pop_active_q;

  // Walk the segments on the issue and the pop side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      count_q <= '0;
      issue_active_q <= 1'b0;
      issue_segment_q <= '0;
      issue_index_q <= '0;
      pop_active_q <= 1'b0;
      pop_segment_q <= '0;
      pop_index_q <= '0;
    end else if (start_i) begin
      base_q <= base_i;
      count_q <= count_i;
      issue_active_q <= start_any;
      issue_segment_q <= start_segment;
      issue_index_q <= '0;
      pop_active_q <= start_any;
      pop_segment_q <= start_segment;
      pop_index_q <= '0;
    end else begin
      if (issue_fire) begin
        if (issue_last) begin
          issue_active_q  <= issue_more;
          issue_segment_q <= issue_next;
          issue_index_q   <= '0;
        end else begin
          issue_index_q <= issue_index_q + 1'b1;
        end
      end
      if (pop_i && pop_active_q) begin
        if (pop_last) begin
          pop_active_q  <= pop_more;
          pop_segment_q <= pop_next;
          pop_index_q   <= '0;
        end else begin
          pop_index_q <= pop_index_q + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);
  pop_only_when_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_active_q);
`endif

endmodule
