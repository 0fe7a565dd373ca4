// Epilogue quantize stage. K and V beats are grouped by head (four beats,
// 32 values) and leave as A8 codes R(127 x, m) with m = max(1, max |x|) on
// the K/V write port. Every other beat passes to the epilogue output. Beats
// wait in a FIFO while a side pipeline finds the head maximum, then run
// through a restoring divide; one output FIFO keeps both streams in order.
module sn_rnd_quant
  import sn_pkg::*;
#(
    parameter int BUILT_LANES = LANES
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    sn_epi_if.sink epi_in,
    sn_epi_if.source epi_out,
    sn_kv_wr_if.source kv_wr
);

  localparam int MAG_W = ACT_W;  // |x| <= 2^19
  localparam int NUM_W = MAG_W + 7;  // 127 |x|
  localparam int QUO_BITS = 7;
  localparam int WAIT_DEPTH = 10;
  localparam int MAX_DEPTH = 4;
  localparam int LATENCY = 7;
  localparam int DEPTH = LATENCY + 3;
  localparam int OCC_W = $clog2(DEPTH + 1);

  function automatic logic is_kv(input matrix_e matrix);
    return (matrix == MAT_K) || (matrix == MAT_V);
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic [ACT_W-1:0] value);
    return value[ACT_W-1] ? -value : value;
  endfunction

  // Input beats wait here
  logic wait_in_ready;
  logic wait_valid;
  logic wait_pop;
  epi_beat_t wait_beat;
  logic accept;
  logic [$clog2(WAIT_DEPTH+1)-1:0] wait_count;

  assign epi_in.ready = wait_in_ready;
  assign accept = epi_in.valid && epi_in.ready;

  sn_fifo #(
      .WIDTH($bits(epi_beat_t)),
      .DEPTH(WAIT_DEPTH)
  ) u_wait_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(accept),
      .in_ready(wait_in_ready),
      .in_data(epi_in.beat),
      .out_valid(wait_valid),
      .out_ready(wait_pop),
      .out_data(wait_beat),
      .count(wait_count)
  );

  // Head maximum: lane magnitudes, pairs, then the running head value
  logic max_valid_q1;
  logic max_last_q1;
  logic max_first_q1;
  logic [LANES-1:0][MAG_W-1:0] mag_q1;
  logic max_valid_q2;
  logic max_last_q2;
  logic max_first_q2;
  logic [1:0][MAG_W-1:0] pair_max_q2;
  logic [MAG_W-1:0] running_max;
  logic [MAG_W-1:0] beat_max;
  logic [MAG_W-1:0] head_max;
  logic max_push;
  logic max_fifo_in_ready;
  logic max_fifo_valid;
  logic [AMAX_W-1:0] head_amax;
  logic head_done;
  logic [$clog2(MAX_DEPTH+1)-1:0] max_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      max_valid_q1 <= 1'b0;
      max_valid_q2 <= 1'b0;
    end else begin
      max_valid_q1 <= accept && is_kv(epi_in.beat.tags.matrix);
      max_valid_q2 <= max_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    max_first_q1 <= (epi_in.beat.tags.col[4:3] == 2'd0);
    max_last_q1  <= (epi_in.beat.tags.col[4:3] == 2'd3);
    for (int lane = 0; lane < LANES; lane++) begin
      mag_q1[lane] <= (lane < BUILT_LANES) ? magnitude(epi_in.beat.value[lane]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    logic [MAG_W-1:0] pair_max;
    max_first_q2 <= max_first_q1;
    max_last_q2  <= max_last_q1;
    for (int half = 0; half < 2; half++) begin
      pair_max = mag_q1[4*half];
      for (int lane = 1; lane < 4; lane++) begin
        if (mag_q1[4*half+lane] > pair_max) begin
          pair_max = mag_q1[4*half+lane];
        end
      end
      pair_max_q2[half] <= pair_max;
    end
  end

  assign beat_max = (pair_max_q2[1] > pair_max_q2[0]) ? pair_max_q2[1] : pair_max_q2[0];
  assign head_max = (!max_first_q2 && (running_max > beat_max)) ? running_max : beat_max;
  assign max_push = max_valid_q2 && max_last_q2;

  always_ff @(posedge clk) begin
    if (max_valid_q2) begin
      running_max <= head_max;
    end
  end

  sn_fifo #(
      .WIDTH(AMAX_W),
      .DEPTH(MAX_DEPTH)
  ) u_max_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(max_push),
      .in_ready(max_fifo_in_ready),
      .in_data((head_max == '0) ? AMAX_W'(1) : head_max),
      .out_valid(max_fifo_valid),
      .out_ready(head_done),
      .out_data(head_amax),
      .count(max_count)
  );

  // Issue into the divide pipeline when the output FIFO has room
  logic [OCC_W-1:0] occupancy;
  logic out_pop;
  logic wait_kv;
  logic issue;

  assign wait_kv = is_kv(wait_beat.tags.matrix);
  assign issue = wait_valid && (occupancy < OCC_W'(DEPTH)) && (!wait_kv || max_fifo_valid);
  assign wait_pop = issue;
  assign head_done = issue && wait_kv && (wait_beat.tags.col[4:3] == 2'd3);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCC_W'(issue) - OCC_W'(out_pop);
    end
  end

  logic [LATENCY-1:1] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-2:1], issue};
    end
  end

  // Stage 1: issued beat with its head maximum
  epi_beat_t beat_q[1:LATENCY-1];
  logic kv_q[1:LATENCY-1];

  always_ff @(posedge clk) begin
    beat_q[1] <= wait_beat;
    kv_q[1]   <= wait_kv;
    if (wait_kv) begin
      beat_q[1].tags.amax <= head_amax;
    end
    for (int stage = 2; stage < LATENCY; stage++) begin
      beat_q[stage] <= beat_q[stage-1];
      kv_q[stage]   <= kv_q[stage-1];
    end
  end

  // Stage 2: 127 |x| and the sign
  logic [LANES-1:0][NUM_W-1:0] numerator_q2;
  logic [LANES-1:0] negative_q[2:LATENCY-1];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] mag;
      mag = magnitude(beat_q[1].value[lane]);
      numerator_q2[lane]  <= {mag, 7'd0} - NUM_W'(mag);
      negative_q[2][lane] <= beat_q[1].value[lane][ACT_W-1];
    end
    for (int stage = 3; stage < LATENCY; stage++) begin
      negative_q[stage] <= negative_q[stage-1];
    end
  end

  // Stages 3 to 6: two restoring steps each, quotient bits 6 down to 0.
  // Step k compares rem >> k with m, so every subtract is only 21 bits.
  logic [LANES-1:0][NUM_W-1:0] remainder_q[3:LATENCY-1];
  logic [LANES-1:0][QUO_BITS-1:0] quotient_q[3:LATENCY-1];

  // Returns the next remainder above the next quotient
  function automatic logic [NUM_W+QUO_BITS-1:0] divide_step(
      input int bit_index, input logic [AMAX_W-1:0] divisor, input logic [NUM_W-1:0] remainder,
      input logic [QUO_BITS-1:0] quotient);
    logic [AMAX_W:0] upper;
    logic [NUM_W-1:0] next_remainder;
    logic [QUO_BITS-1:0] next_quotient;
    next_remainder = remainder;
    next_quotient = quotient;
    upper = (AMAX_W + 1)'(remainder >> bit_index);
    if (upper >= (AMAX_W + 1)'(divisor)) begin
      next_remainder = remainder - (NUM_W'(divisor) << bit_index);
      next_quotient[bit_index] = 1'b1;
    end
    return {next_remainder, next_quotient};
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [NUM_W-1:0] remainder;
      logic [QUO_BITS-1:0] quotient;
      remainder = numerator_q2[lane];
      quotient = '0;
      {remainder, quotient} = divide_step(6, beat_q[2].tags.amax, remainder, quotient);
      {remainder, quotient} = divide_step(5, beat_q[2].tags.amax, remainder, quotient);
      remainder_q[3][lane] <= remainder;
      quotient_q[3][lane]  <= quotient;

      remainder = remainder_q[3][lane];
      quotient = quotient_q[3][lane];
      {remainder, quotient} = divide_step(4, beat_q[3].tags.amax, remainder, quotient);
      {remainder, quotient} = divide_step(3, beat_q[3].tags.amax, remainder, quotient);
      remainder_q[4][lane] <= remainder;
      quotient_q[4][lane]  <= quotient;

      remainder = remainder_q[4][lane];
      quotient = quotient_q[4][lane];
      {remainder, quotient} = divide_step(2, beat_q[4].tags.amax, remainder, quotient);
      {remainder, quotient} = divide_step(1, beat_q[4].tags.amax, remainder, quotient);
      remainder_q[5][lane] <= remainder;
      quotient_q[5][lane]  <= quotient;

      remainder = remainder_q[5][lane];
      quotient = quotient_q[5][lane];
      {remainder, quotient} = divide_step(0, beat_q[5].tags.amax, remainder, quotient);
      remainder_q[6][lane] <= remainder;
      quotient_q[6][lane]  <= quotient;
    end
  end

  // Last stage: ties to even and the sign, straight into the FIFO
  epi_beat_t out_in;
  logic out_push;
  logic out_in_ready;
  logic out_valid;
  epi_beat_t out_beat;
  logic out_kv;
  logic [OCC_W-1:0] out_count;

  always_comb begin
    out_in = beat_q[LATENCY-1];
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= BUILT_LANES) begin
        out_in.value[lane] = '0;
      end else if (kv_q[LATENCY-1]) begin
        out_in.value[lane] = ACT_W'(signed'(round_code(
          quotient_q[6][lane],
          AMAX_W'(remainder_q[6][lane]),
          beat_q[LATENCY-1].tags.amax,
          negative_q[LATENCY-1][lane]
        )));
      end
    end
  end

  function automatic logic [CODE_W-1:0] round_code(
      input logic [QUO_BITS-1:0] quotient, input logic [AMAX_W-1:0] remainder,
      input logic [AMAX_W-1:0] divisor, input logic negative);
    logic [  AMAX_W:0] twice;
    logic [CODE_W-1:0] rounded;
    twice   = {remainder, 1'b0};
    rounded = CODE_W'(quotient);
    if ((twice > (AMAX_W + 1)'(divisor)) ||
        ((twice == (AMAX_W + 1)'(divisor)) && quotient[0])) begin
      rounded = rounded + 1'b1;
    end
    return negative ? -rounded : rounded;
  endfunction

  assign out_push = stage_valid[LATENCY-1];

  sn_fifo #(
      .WIDTH($bits(epi_beat_t)),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(out_push),
      .in_ready(out_in_ready),
      .in_data(out_in),
      .out_valid(out_valid),
      .out_ready(out_kv ? kv_wr.ready : epi_out.ready),
      .out_data(out_beat),
      .count(out_count)
  );

  assign out_kv = is_kv(out_beat.tags.matrix);
  assign out_pop = out_valid && (out_kv ? kv_wr.ready : epi_out.ready);

  // Other matrices
  assign epi_out.valid = out_valid && !out_kv;
  assign epi_out.beat = out_beat;

  // K and V codes
  assign kv_wr.valid = out_valid && out_kv;
  assign kv_wr.is_v = (out_beat.tags.matrix == MAT_V);
  assign kv_wr.pos = out_beat.tags.row;
  assign kv_wr.head = HEAD_W'(out_beat.tags.col >> 5);
  assign kv_wr.word = out_beat.tags.col[4:3];
  assign kv_wr.amax = out_beat.tags.amax;
  assign kv_wr.last = kv_wr.valid && out_beat.tags.last;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      kv_wr.code[lane] = out_beat.value[lane][CODE_W-1:0];
    end
  end

endmodule
