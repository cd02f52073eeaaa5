// FP divide and square root unit

module spw_fdiv_unit
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    output logic ready_o,
    input fpu_op_e op_i,
    input fp_fmt_e fmt_i,
    input lane_word_t a_i,
    input lane_word_t b_i,
    input rm_e rm_i,
    output logic valid_o,
    output lane_word_t result_o,
    output fflags_t [3:0] flags_o
);

  typedef enum logic [2:0] {
    StIdle,
    StUnpack,
    StScale,
    StIterate,
    StFinal,
    StRound,
    StDone
  } state_e;

  localparam int unsigned CountW = $clog2(FDIV_LATENCY_F64);

  // Recurrence cycles of each format, outside the capture, unpack, scale, final and round cycles
  function automatic logic [CountW-1:0] last_iteration(input fp_fmt_e fmt);
    unique case (fmt)
      FMT_F16: return CountW'(FDIV_LATENCY_F16 - 6);
      FMT_F32: return CountW'(FDIV_LATENCY_F32 - 6);
      default: return CountW'(FDIV_LATENCY_F64 - 6);
    endcase
  endfunction

  state_e state_q;
  state_e state_d;
  logic [CountW-1:0] count_q;
  logic live_q;
  logic accept;

  // Refuse work during reset and in the cycle it is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign ready_o = live_q && ((state_q == StIdle) || (state_q == StDone));
  assign valid_o = (state_q == StDone);
  assign accept  = valid_i && ready_o;

  // Capture the micro-op, swapping the operands of the reverse divide
  logic sqrt_q;
  fp_fmt_e fmt_q;
  rm_e rm_q;
  lane_word_t a_q;
  lane_word_t b_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      sqrt_q <= (op_i == FPU_SQRT);
      fmt_q  <= fmt_i;
      rm_q   <= rm_i;
      a_q    <= (op_i == FPU_RDIV) ? b_i : a_i;
      b_q    <= (op_i == FPU_RDIV) ? a_i : b_i;
    end
  end

  // Step through the stages
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle, StDone: state_d = accept ? StUnpack : StIdle;
      StUnpack: state_d = StScale;
      StScale: state_d = StIterate;
      StIterate: state_d = (count_q == last_iteration(fmt_q)) ? StFinal : StIterate;
      StFinal: state_d = StRound;
      StRound: state_d = StDone;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StIterate) begin
        count_q <= count_q + CountW'(1);
      end else begin
        count_q <= '0;
      end
    end
  end

  // Hold the root recurrence in the first cycle, because its seed already covers two digits
  logic unpack;
  logic scale;
  logic first;
  logic iterate;
  logic final_step;
  logic round;

  assign unpack = (state_q == StUnpack);
  assign scale = (state_q == StScale);
  assign first = (state_q == StIterate) && (count_q == '0);
  assign iterate = (state_q == StIterate) && !(sqrt_q && first);
  assign final_step = (state_q == StFinal);
  assign round = (state_q == StRound);

  // Slots
  logic [63:0] f64_result;
  logic [31:0] f32_result;
  logic [1:0][15:0] f16_result;
  fflags_t [3:0] slot_flags;

  spw_fdiv_slot #(
      .Fmt(FMT_F64)
  ) u_slot_f64 (
      .clk_i(clk_i),
      .unpack_i(unpack),
      .scale_i(scale),
      .first_i(first),
      .iterate_i(iterate),
      .final_i(final_step),
      .round_i(round),
      .sqrt_i(sqrt_q),
      .fmt_i(fmt_q),
      .rm_i(rm_q),
      .a_i(a_q),
      .b_i(b_q),
      .result_o(f64_result),
      .flags_o(slot_flags[0])
  );

  spw_fdiv_slot #(
      .Fmt(FMT_F32)
  ) u_slot_f32 (
      .clk_i(clk_i),
      .unpack_i(unpack),
      .scale_i(scale),
      .first_i(first),
      .iterate_i(iterate),
      .final_i(final_step),
      .round_i(round),
      .sqrt_i(sqrt_q),
      .fmt_i(fmt_q),
      .rm_i(rm_q),
      .a_i((fmt_q == FMT_F16) ? {16'h0, a_q[31:16]} : a_q[63:32]),
      .b_i((fmt_q == FMT_F16) ? {16'h0, b_q[31:16]} : b_q[63:32]),
      .result_o(f32_result),
      .flags_o(slot_flags[1])
  );

  for (genvar slot = 0; slot < 2; slot++) begin : gen_f16
    spw_fdiv_slot #(
        .Fmt(FMT_F16)
    ) u_slot (
        .clk_i(clk_i),
        .unpack_i(unpack),
        .scale_i(scale),
        .first_i(first),
        .iterate_i(iterate),
        .final_i(final_step),
        .round_i(round),
        .sqrt_i(sqrt_q),
        .fmt_i(fmt_q),
        .rm_i(rm_q),
        .a_i(a_q[32+16*slot+:16]),
        .b_i(b_q[32+16*slot+:16]),
        .result_o(f16_result[slot]),
        .flags_o(slot_flags[2+slot])
    );
  end

  // Pack the slots of the format, clearing the flags of unused ones. The format is copied at
  // rounding so that the output multiplexer sees a register of low fanout.
  fp_fmt_e result_fmt_q;

  always_ff @(posedge clk_i) begin
    if (round) begin
      result_fmt_q <= fmt_q;
    end
  end

  always_comb begin
    unique case (result_fmt_q)
      FMT_F16: begin
        result_o = {f16_result, f32_result[15:0], f64_result[15:0]};
        flags_o  = slot_flags;
      end
      FMT_F32: begin
        result_o = {f32_result, f64_result[31:0]};
        flags_o = '0;
        flags_o[1:0] = slot_flags[1:0];
      end
      default: begin
        result_o = f64_result;
        flags_o = '0;
        flags_o[0] = slot_flags[0];
      end
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  logic [CountW:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (accept) begin
      age_q <= (CountW + 1)'(1);
    end else if (!(&age_q)) begin
      age_q <= age_q + (CountW + 1)'(1);
    end
  end

  function automatic int unsigned latency(input fp_fmt_e fmt);
    unique case (fmt)
      FMT_F16: return FDIV_LATENCY_F16;
      FMT_F32: return FDIV_LATENCY_F32;
      default: return FDIV_LATENCY_F64;
    endcase
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (int'(age_q) == latency(
      fmt_q
  )))
  else $error("fdiv: result after %0d cycles instead of %0d", age_q, latency(fmt_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_i && ready_o && (fmt_i == FMT_F64)) |-> ##FDIV_LATENCY_F64 valid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_i && ready_o && (fmt_i == FMT_F32)) |-> ##FDIV_LATENCY_F32 valid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_i && ready_o && (fmt_i == FMT_F16)) |-> ##FDIV_LATENCY_F16 valid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({state_q, valid_o, ready_o}));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && ready_o |-> op_i inside {FPU_DIV, FPU_RDIV, FPU_SQRT});
`endif

endmodule
