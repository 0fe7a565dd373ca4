// Vector divider core beside the restoring reference, with expected results in step
module div_equiv_bench #(
    parameter int NUM_W   = 12,
    parameter int DEN_W   = 12,
    parameter int OUT_W   = 20,
    parameter int LANES   = 8,
    parameter int LATENCY = 9
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic in_valid,
    input logic in_first,
    input logic [LANES-1:0][NUM_W-1:0] in_num,
    input logic [DEN_W-1:0] in_den,
    output logic in_ready,
    output logic accept,

    output logic has_den,
    output logic [DEN_W-1:0] held_den,
    output logic pending_first,
    output logic [DEN_W-1:0] pending_den,

    output logic out_valid,
    output logic [LANES-1:0][OUT_W-1:0] out_quo,
    output logic expect_valid,
    output logic expect_first,
    output logic [LANES-1:0][NUM_W-1:0] expect_num,
    output logic [DEN_W-1:0] expect_den,
    output logic [LANES-1:0][OUT_W-1:0] expect_quo
);

  // Design
  sn_rnd_vdiv_core #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .OUT_W (OUT_W),
      .LANES (LANES),
      .SIDE_W(1)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_first(in_first),
      .in_num(in_num),
      .in_den(in_den),
      .in_side(1'b0),
      .out_valid(out_valid),
      .out_quo(out_quo),
      .out_side()
  );

  assign accept = in_valid && in_ready;

  // Divisor of the current vector
  logic [DEN_W-1:0] beat_den;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_den <= 1'b0;
    end else if (accept && in_first) begin
      has_den <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && in_first) begin
      held_den <= in_den;
    end
  end

  assign beat_den = in_first ? in_den : held_den;

  // First beat waiting for its reciprocal
  always_ff @(posedge clk) begin
    if (!rst_n || flush || accept) begin
      pending_first <= 1'b0;
    end else if (in_valid && in_first) begin
      pending_first <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!pending_first && in_valid && in_first) begin
      pending_den <= in_den;
    end
  end

  // Operands taken, in step with the core pipeline
  logic [LATENCY:1] stage_valid;
  logic [LATENCY:1] stage_first;
  logic [LANES-1:0][NUM_W-1:0] stage_num[1:LATENCY];
  logic [DEN_W-1:0] stage_den[1:LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-1:1], accept};
    end
  end

  always_ff @(posedge clk) begin
    stage_first  <= {stage_first[LATENCY-1:1], in_first};
    stage_num[1] <= in_num;
    stage_den[1] <= beat_den;
    for (int stage = 2; stage <= LATENCY; stage++) begin
      stage_num[stage] <= stage_num[stage-1];
      stage_den[stage] <= stage_den[stage-1];
    end
  end

  // Reference
  assign expect_valid = stage_valid[LATENCY];
  assign expect_first = stage_first[LATENCY];
  assign expect_num   = stage_num[LATENCY];
  assign expect_den   = stage_den[LATENCY];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    div_restoring_ref #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .OUT_W(OUT_W)
    ) u_ref (
        .num(expect_num[lane]),
        .den(expect_den),
        .quo(expect_quo[lane])
    );
  end

endmodule
