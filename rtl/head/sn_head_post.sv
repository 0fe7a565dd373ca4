// Row post-processing of the tied head: b = R(a m, 127) and then
// logit = R(b g, 2^24) for each finished row dot a. Both products are split
// into two narrow multiplies so that each stage fits the clock. Every stage
// advances on adv together with the dot pipeline in front of it.
module sn_head_post
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic adv,

    input logic a_valid,
    input logic signed [HEAD_DOT_W-1:0] a_row,
    input logic [GSCALE_W-1:0] a_g,
    input logic [AMAX_W-1:0] m,

    output logic out_valid,
    output logic [LOGIT_W-1:0] out_logit
);

  localparam int M_LOW_W = AMAX_W / 2;
  localparam int AM_PART_W = HEAD_DOT_W + M_LOW_W + 1;
  localparam int AM_W = DIV_NUM_W;
  localparam int B_W = AM_W - 6;
  localparam int G_LOW_W = GSCALE_W / 2;
  localparam int BG_PART_W = B_W + G_LOW_W + 1;
  localparam int HEAD_SHIFT = 24;
  localparam int BG_W = LOGIT_W + HEAD_SHIFT - 1;
  localparam int DIV_STAGES = DIV127_LATENCY;

  // Row post-processing flags, P1 to P8
  localparam int POST_STAGES = 5 + DIV_STAGES;
  logic [POST_STAGES-1:0] post_valid;
  logic [POST_STAGES-1:0][GSCALE_W-1:0] post_g;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      post_valid <= '0;
    end else if (adv) begin
      post_valid <= {post_valid[POST_STAGES-2:0], a_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      post_g <= {post_g[POST_STAGES-2:0], a_g};
    end
  end

  // P1 and P2: a m as two narrow products
  logic signed [AM_PART_W-1:0] am_high;
  logic signed [AM_PART_W-1:0] am_low;
  logic signed [AM_W-1:0] am;

  always_ff @(posedge clk) begin
    if (adv) begin
      am_high <= a_row * $signed({1'b0, m[AMAX_W-1:M_LOW_W]});
      am_low <= a_row * $signed({1'b0, m[M_LOW_W-1:0]});
      am <= (AM_W'(am_high) <<< M_LOW_W) + AM_W'(am_low);
    end
  end

  // P3 to P5: b = R(a m, 127)
  logic signed [B_W-1:0] b_row;

  sn_rnd_div127 #(
      .IN_W (AM_W),
      .OUT_W(B_W)
  ) u_div127 (
      .clk(clk),
      .en (adv),
      .num(am),
      .quo(b_row)
  );

  // P6 and P7: b g as two narrow products, |b g| < 2^53
  logic [GSCALE_W-1:0] g_row;
  logic signed [BG_PART_W-1:0] bg_high;
  logic signed [BG_PART_W-1:0] bg_low;
  logic signed [BG_W-1:0] bg;

  assign g_row = post_g[2+DIV_STAGES-1];

  always_ff @(posedge clk) begin
    if (adv) begin
      bg_high <= b_row * $signed({1'b0, g_row[GSCALE_W-1:G_LOW_W]});
      bg_low <= b_row * $signed({1'b0, g_row[G_LOW_W-1:0]});
      bg <= (BG_W'(bg_high) <<< G_LOW_W) + BG_W'(bg_low);
    end
  end

  // P8: logit = R(b g, 2^24), int32 without saturation
  logic signed [LOGIT_W-1:0] logit;

  sn_rnd_pow2 #(
      .IN_W (BG_W),
      .SHIFT(HEAD_SHIFT)
  ) u_pow2 (
      .num(bg),
      .quo(logit)
  );

  always_ff @(posedge clk) begin
    if (adv) begin
      out_logit <= logit;
    end
  end

  assign out_valid = post_valid[POST_STAGES-1];

endmodule
