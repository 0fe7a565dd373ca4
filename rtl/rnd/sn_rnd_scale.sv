// Epilogue scale stage. Each lane becomes S(R(a m alpha, 127 2^18)) with
// alpha taken from the beat's layer and matrix. The pipeline never stalls:
// a beat is accepted only when the output FIFO is sure to have room for it,
// so ready depends on an occupancy count and not on the downstream ready.
module sn_rnd_scale
  import sn_pkg::*;
#(
    parameter int BUILT_LANES = LANES,
    parameter int ALPHA_DEPTH = L_MAX * 7
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    sn_tbl_if.owner tbl,
    sn_epi_if.sink epi_in,
    sn_epi_if.source epi_out
);

  localparam int ALPHA_ENTRIES = L_MAX * 7;
  localparam int ALPHA_AW = $clog2(ALPHA_ENTRIES);
  localparam int MAG_W = DOT_W;  // |a| <= 2^18
  localparam int MA_W = AMAX_W + ALPHA_W;  // m alpha < 2^38
  localparam int SPLIT = MA_W / 2;
  localparam int PROD_W = SCALE_PROD_W;  // |a| m alpha + 127 2^17 < 2^56
  localparam int LOW_W = 18;
  localparam int HI_W = PROD_W - LOW_W;  // |a| m alpha / 2^18
  localparam int DIGIT = 7;
  localparam int TERMS = (HI_W + DIGIT - 1) / DIGIT;
  localparam int SERIES_W = HI_W + 1;
  localparam int TRIAL_W = SERIES_W - DIGIT;
  localparam int LATENCY = 7;
  localparam int DEPTH = LATENCY + 2;
  localparam int OCC_W = $clog2(DEPTH + 1);
  localparam logic [PROD_W-1:0] HALF_DIVISOR = PROD_W'(127) << (LOW_W - 1);

  // Admission
  logic accept;
  logic [OCC_W-1:0] occupancy;
  logic fifo_push;
  logic fifo_in_ready;
  logic [OCC_W-1:0] fifo_count;
  logic fifo_pop;
  epi_beat_t fifo_in;

  assign epi_in.ready = (occupancy < OCC_W'(DEPTH));
  assign accept = epi_in.valid && epi_in.ready;
  assign fifo_pop = epi_out.valid && epi_out.ready;

  // Alpha table
  logic alpha_we;
  logic [ALPHA_AW-1:0] alpha_waddr;
  logic [ALPHA_AW-1:0] alpha_raddr;
  logic [ALPHA_W-1:0] alpha;

  assign alpha_we = tbl.valid && (tbl.id == TBL_ALPHA) && (tbl.index < TBL_INDEX_W'(ALPHA_ENTRIES));
  assign alpha_waddr = ALPHA_AW'(tbl.index);
  assign alpha_raddr = ALPHA_AW'({epi_in.beat.tags.layer, 3'd0} - epi_in.beat.tags.layer) +
      ALPHA_AW'(epi_in.beat.tags.matrix);

  if (ALPHA_DEPTH < ALPHA_ENTRIES) begin : g_few_alpha
    // Entries past ALPHA_DEPTH ignore writes and read as zero. We compare the
    // whole read address, not its low bits, to keep the full address adder.
    localparam int BUILT_AW = (ALPHA_DEPTH > 1) ? $clog2(ALPHA_DEPTH) : 1;
    logic read_built_q;
    logic [ALPHA_W-1:0] alpha_rdata;

    always_ff @(posedge clk) begin
      if (accept) begin
        read_built_q <= (alpha_raddr < ALPHA_AW'(ALPHA_DEPTH));
      end
    end

    sn_ram_tp #(
        .WIDTH(ALPHA_W),
        .DEPTH(ALPHA_DEPTH)
    ) u_alpha (
        .clk(clk),
        .re(accept),
        .raddr(BUILT_AW'(alpha_raddr)),
        .rdata(alpha_rdata),
        .we(alpha_we && (alpha_waddr < ALPHA_AW'(ALPHA_DEPTH))),
        .waddr(BUILT_AW'(alpha_waddr)),
        .wdata(tbl.data[ALPHA_W-1:0])
    );

    assign alpha = read_built_q ? alpha_rdata : '0;
  end else begin : g_alpha
    sn_ram_tp #(
        .WIDTH(ALPHA_W),
        .DEPTH(ALPHA_ENTRIES)
    ) u_alpha (
        .clk(clk),
        .re(accept),
        .raddr(alpha_raddr),
        .rdata(alpha),
        .we(alpha_we),
        .waddr(alpha_waddr),
        .wdata(tbl.data[ALPHA_W-1:0])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCC_W'(accept) - OCC_W'(fifo_pop);
    end
  end

  logic [LATENCY-1:1] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-2:1], accept};
    end
  end

  // Stage 1: magnitudes and m alpha
  epi_tags_t tags_q1;
  logic [LANES-1:0][DOT_W-1:0] dot_q1;

  always_ff @(posedge clk) begin
    if (accept) begin
      tags_q1 <= epi_in.beat.tags;
      for (int lane = 0; lane < LANES; lane++) begin
        dot_q1[lane] <= epi_in.beat.value[lane][DOT_W-1:0];
      end
    end
  end

  epi_tags_t tags_q2;
  logic [MA_W-1:0] scale_q2;
  logic [LANES-1:0][MAG_W-1:0] mag_q2;
  logic [LANES-1:0] negative_q2;

  always_ff @(posedge clk) begin
    tags_q2  <= tags_q1;
    scale_q2 <= MA_W'(tags_q1.amax) * MA_W'(alpha);
    for (int lane = 0; lane < LANES; lane++) begin
      negative_q2[lane] <= dot_q1[lane][DOT_W-1];
      mag_q2[lane] <= dot_q1[lane][DOT_W-1] ? MAG_W'(-dot_q1[lane]) : MAG_W'(dot_q1[lane]);
    end
  end

  // Stage 2: partial products over the two halves of m alpha
  epi_tags_t tags_q3;
  logic [LANES-1:0][MAG_W+SPLIT-1:0] part_low_q3;
  logic [LANES-1:0][MAG_W+MA_W-SPLIT-1:0] part_high_q3;
  logic [LANES-1:0] negative_q3;

  always_ff @(posedge clk) begin
    tags_q3 <= tags_q2;
    negative_q3 <= negative_q2;
    for (int lane = 0; lane < LANES; lane++) begin
      part_low_q3[lane] <= (MAG_W + SPLIT)'(mag_q2[lane]) * (MAG_W + SPLIT)'(scale_q2[SPLIT-1:0]);
      part_high_q3[lane] <= (MAG_W + MA_W - SPLIT)'(mag_q2[lane]) *
          (MAG_W + MA_W - SPLIT)'(scale_q2[MA_W-1:SPLIT]);
    end
  end

  // Stage 3: product plus half the divisor, split at 2^18
  epi_tags_t tags_q4;
  logic [LANES-1:0][HI_W-1:0] high_q4;
  logic [LANES-1:0] low_zero_q4;
  logic [LANES-1:0] negative_q4;
  logic [LANES-1:0][PROD_W-1:0] biased;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      biased[lane] = PROD_W'(part_low_q3[lane]) + (PROD_W'(part_high_q3[lane]) << SPLIT) +
          HALF_DIVISOR;
    end
  end

  always_ff @(posedge clk) begin
    tags_q4 <= tags_q3;
    negative_q4 <= negative_q3;
    for (int lane = 0; lane < LANES; lane++) begin
      high_q4[lane] <= biased[lane][PROD_W-1:LOW_W];
      low_zero_q4[lane] <= (biased[lane][LOW_W-1:0] == '0);
    end
  end

  // Stage 4: floor by 127 from the truncated series, low by at most one
  epi_tags_t tags_q5;
  logic [LANES-1:0][TRIAL_W-1:0] trial_q5;
  logic [LANES-1:0][7:0] high_low_q5;
  logic [LANES-1:0] low_zero_q5;
  logic [LANES-1:0] negative_q5;
  logic [LANES-1:0][SERIES_W-1:0] series;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      series[lane] = '0;
      for (int term = 0; term < TERMS; term++) begin
        series[lane] = series[lane] + SERIES_W'(high_q4[lane] >> (DIGIT * term));
      end
    end
  end

  always_ff @(posedge clk) begin
    tags_q5 <= tags_q4;
    negative_q5 <= negative_q4;
    low_zero_q5 <= low_zero_q4;
    for (int lane = 0; lane < LANES; lane++) begin
      trial_q5[lane] <= series[lane][SERIES_W-1:DIGIT];
      high_low_q5[lane] <= high_q4[lane][7:0];
    end
  end

  // Stage 5: remainder correction and ties to even
  epi_tags_t tags_q6;
  logic [LANES-1:0][TRIAL_W-1:0] quotient_q6;
  logic [LANES-1:0] negative_q6;

  always_ff @(posedge clk) begin
    tags_q6 <= tags_q5;
    negative_q6 <= negative_q5;
    for (int lane = 0; lane < LANES; lane++) begin
      quotient_q6[lane] <= round_quotient(trial_q5[lane], high_low_q5[lane], low_zero_q5[lane]);
    end
  end

  // The trial quotient t of the biased value is floor or floor - 1, so the
  // remainder hi - 127 t lies in [0, 254) and its low byte is exact. An exact
  // half shows up as a zero remainder of the biased value.
  function automatic logic [TRIAL_W-1:0] round_quotient(
      input logic [TRIAL_W-1:0] trial, input logic [7:0] high_low, input logic low_zero);
    logic [7:0] remainder;
    logic step;
    logic tie;
    logic odd;
    remainder = high_low - {trial[0], 7'd0} + trial[7:0];
    step = (remainder >= 8'd127);
    tie = low_zero && ((remainder == 8'd0) || (remainder == 8'd127));
    odd = trial[0] ^ step;
    if (tie && odd) begin
      return step ? trial : trial - 1'b1;
    end
    return step ? trial + 1'b1 : trial;
  endfunction

  // Stage 6: saturation and sign, straight into the FIFO
  always_comb begin
    fifo_in.tags = tags_q6;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < BUILT_LANES) begin
        fifo_in.value[lane] = saturate(quotient_q6[lane], negative_q6[lane]);
      end else begin
        fifo_in.value[lane] = '0;
      end
    end
  end

  function automatic logic [ACT_W-1:0] saturate(input logic [TRIAL_W-1:0] magnitude,
                                                input logic negative);
    if (magnitude[TRIAL_W-1:ACT_W-1] != '0) begin
      return negative ? ACT_W'(ACT_MIN) : ACT_W'(ACT_MAX);
    end
    return negative ? -magnitude[ACT_W-1:0] : magnitude[ACT_W-1:0];
  endfunction

  assign fifo_push = stage_valid[LATENCY-1];

  sn_fifo #(
      .WIDTH($bits(epi_beat_t)),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(fifo_push),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(epi_out.valid),
      .out_ready(epi_out.ready),
      .out_data(epi_out.beat),
      .count(fifo_count)
  );

endmodule
