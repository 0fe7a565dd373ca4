// Datapath of one attention head, 32 lanes. Each K or V line is dequantized
// with S(R(q m, 127)) and multiplied by Q (first pass) or by the head's EXP
// weight (second pass). The first pass sums the 32 products and rounds the
// sum into a score; the second accumulates numerators and the denominator.
module sn_att_head #(
    // Fewer lanes only in the layout build
    parameter int BUILT_LANES = sn_pkg::HEAD_DIM
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic in_valid,
    input logic in_pass2,
    input logic [sn_pkg::HEAD_DIM-1:0][sn_pkg::CODE_W-1:0] in_code,
    input logic [sn_pkg::AMAX_W-1:0] in_amax,
    input logic [sn_pkg::TBL_W-1:0] in_weight,

    input logic [sn_pkg::HEAD_DIM-1:0][sn_pkg::ACT_W-1:0] query,
    input logic clear,

    output logic score_valid,
    output logic signed [sn_pkg::SCORE_W-1:0] score,

    output logic acc_valid,
    output logic [sn_pkg::HEAD_DIM-1:0][sn_pkg::SMAX_NUM_W-1:0] numer,
    output logic [sn_pkg::SMAX_DEN_W-1:0] denom
);
  import sn_pkg::*;

  localparam int LANES_PER_HEAD = HEAD_DIM;
  localparam int SCALED_W = 28;  // 127 * 2^19 < 2^27
  localparam int QUO_W = SCALED_W - 6;
  localparam int PROD_W = 2 * ACT_W;  // (-2^19)^2 = 2^38
  localparam int PART_TERMS = 4;
  localparam int PARTS = LANES_PER_HEAD / PART_TERMS;
  localparam int PART_W = PROD_W + 2;
  localparam int ROUND_W = SCORE_ACC_W - 12 + 1;
  localparam int INV_ROOT_W = 17;
  localparam logic [INV_ROOT_W-1:0] INV_ROOT = INV_ROOT_W'(46341);
  localparam int SCALED_SCORE_W = ROUND_W + INV_ROOT_W;
  localparam int SCORE_FULL_W = SCALED_SCORE_W - 18 + 1;

  // Stage valids: 1 input, 2 scale, 3..5 divide, 6 clamp, 7 product
  localparam int STAGES = 7;
  logic [STAGES:1] valid_q;
  logic [STAGES:1] pass2_q;
  logic [STAGES:1][TBL_W-1:0] weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    pass2_q  <= {pass2_q[STAGES-1:1], in_pass2};
    weight_q <= {weight_q[STAGES-1:1], in_weight};
  end

  // Input
  logic [LANES_PER_HEAD-1:0][CODE_W-1:0] code_q;
  logic [AMAX_W-1:0] amax_q;

  always_ff @(posedge clk) begin
    code_q <= in_code;
    amax_q <= in_amax;
  end

  // Dequantize: code times maximum, divide by 127, clamp
  logic signed [SCALED_W-1:0] scaled_q[LANES_PER_HEAD];
  logic signed [QUO_W-1:0] quotient[LANES_PER_HEAD];
  logic signed [ACT_W-1:0] dequant_q[LANES_PER_HEAD];
  logic signed [PROD_W-1:0] product_q[LANES_PER_HEAD];

  for (genvar lane = 0; lane < LANES_PER_HEAD; lane++) begin : g_lane
    if (lane < BUILT_LANES) begin : g_built
      logic signed [ACT_W-1:0] operand;
      logic signed [SCALED_W-1:0] code_wide;
      logic signed [SCALED_W-1:0] amax_wide;
      logic signed [PROD_W-1:0] dequant_wide;
      logic signed [PROD_W-1:0] operand_wide;

      assign code_wide = SCALED_W'($signed(code_q[lane]));
      assign amax_wide = SCALED_W'({1'b0, amax_q});

      always_ff @(posedge clk) begin
        scaled_q[lane] <= code_wide * amax_wide;
      end

      sn_rnd_div127 #(
          .IN_W (SCALED_W),
          .OUT_W(QUO_W)
      ) u_div127 (
          .clk(clk),
          .en (1'b1),
          .num(scaled_q[lane]),
          .quo(quotient[lane])
      );

      always_ff @(posedge clk) begin
        if (quotient[lane] > QUO_W'(signed'(ACT_MAX))) begin
          dequant_q[lane] <= ACT_W'(ACT_MAX);
        end else if (quotient[lane] < QUO_W'(signed'(ACT_MIN))) begin
          dequant_q[lane] <= ACT_W'(ACT_MIN);
        end else begin
          dequant_q[lane] <= ACT_W'(quotient[lane]);
        end
      end

      // The weight is at most 65536, so it fits the signed query operand
      assign operand = pass2_q[6] ? ACT_W'(weight_q[6]) : $signed(query[lane]);

      assign dequant_wide = PROD_W'(dequant_q[lane]);
      assign operand_wide = PROD_W'(operand);

      always_ff @(posedge clk) begin
        product_q[lane] <= dequant_wide * operand_wide;
      end

      // Second pass numerator
      always_ff @(posedge clk) begin
        if (clear) begin
          numer[lane] <= '0;
        end else if (valid_q[7] && pass2_q[7]) begin
          numer[lane] <= numer[lane] + SMAX_NUM_W'(product_q[lane]);
        end
      end
    end else begin : g_unbuilt
      // Layout build only. The score sum takes a built lane's product in
      // this place, so its adder tree keeps the product depth.
      assign scaled_q[lane] = '0;
      assign quotient[lane] = '0;
      assign dequant_q[lane] = '0;
      assign product_q[lane] = product_q[lane%BUILT_LANES];
      assign numer[lane] = '0;
    end
  end

  // Second pass denominator
  always_ff @(posedge clk) begin
    if (clear) begin
      denom <= '0;
    end else if (valid_q[7] && pass2_q[7]) begin
      denom <= denom + SMAX_DEN_W'(weight_q[7]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= valid_q[7] && pass2_q[7];
    end
  end

  // First pass: sum of products in two levels, then the score rounding
  logic [11:8] sum_valid_q;
  logic signed [PART_W-1:0] part_q[PARTS];
  logic signed [SCORE_ACC_W-1:0] total_q;
  logic signed [ROUND_W-1:0] rounded;
  logic signed [ROUND_W-1:0] rounded_q;
  logic signed [SCALED_SCORE_W-1:0] rounded_wide;
  logic signed [SCALED_SCORE_W-1:0] inv_root_wide;
  logic signed [SCALED_SCORE_W-1:0] scaled_score_q;
  // The score is bounded below 2^31, so the top bits only repeat its sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SCORE_FULL_W-1:0] score_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_q <= '0;
      score_valid <= 1'b0;
    end else begin
      sum_valid_q <= {sum_valid_q[10:8], valid_q[7] && !pass2_q[7]};
      score_valid <= sum_valid_q[11];
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      part_q[part] <= PART_W'(product_q[PART_TERMS*part]) +
          PART_W'(product_q[PART_TERMS*part+1]) + PART_W'(product_q[PART_TERMS*part+2]) +
          PART_W'(product_q[PART_TERMS*part+3]);
    end
  end

  logic signed [SCORE_ACC_W-1:0] total_q_next;

  always_comb begin
    total_q_next = '0;
    for (int part = 0; part < PARTS; part++) begin
      total_q_next = total_q_next + SCORE_ACC_W'(part_q[part]);
    end
  end

  always_ff @(posedge clk) begin
    total_q <= total_q_next;
  end

  sn_rnd_pow2 #(
      .IN_W (SCORE_ACC_W),
      .SHIFT(12),
      .OUT_W(ROUND_W)
  ) u_round_t (
      .num(total_q),
      .quo(rounded)
  );

  assign rounded_wide  = SCALED_SCORE_W'(rounded_q);
  assign inv_root_wide = SCALED_SCORE_W'(INV_ROOT);

  always_ff @(posedge clk) begin
    rounded_q <= rounded;
    scaled_score_q <= rounded_wide * inv_root_wide;
  end

  sn_rnd_pow2 #(
      .IN_W (SCALED_SCORE_W),
      .SHIFT(18),
      .OUT_W(SCORE_FULL_W)
  ) u_round_score (
      .num(scaled_score_q),
      .quo(score_full)
  );

  always_ff @(posedge clk) begin
    score <= SCORE_W'(score_full);
  end

endmodule
