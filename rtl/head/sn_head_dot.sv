// Tied head datapath: sixteen int8 products per beat summed into the row
// dot a, then b = R(a m, 127) and logit = R(b g, 2^24). The whole pipeline
// advances together on adv, so a full logit queue simply freezes it.
module sn_head_dot
  import sn_pkg::*;
#(
    // Fewer slices and MACs, and the post-processing left out, for the
    // layout build only
    parameter  int SLICES   = H_MAX,
    parameter  int MACS     = HEAD_MACS,
    parameter  bit POST     = 1'b1,
    localparam int SLICE_AW = $clog2(SLICES)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic adv,

    // Final-norm codes, one 32-code slice per write
    input logic q_write,
    input logic [SLICE_AW-1:0] q_slice,
    input logic [TILE_COLS-1:0][CODE_W-1:0] q_codes,
    input logic [AMAX_W-1:0] m,
    input logic [HEAD_W:0] heads,

    // E8 beats of consecutive vocabulary rows
    input logic in_take,
    input logic [HEAD_MACS-1:0][CODE_W-1:0] in_e8,
    input logic [GSCALE_W-1:0] in_g,
    output logic in_row_last,

    output logic out_valid,
    output logic [LOGIT_W-1:0] out_logit
);

  localparam int HALF_W = MACS * CODE_W;
  localparam int QUADS = MACS / 4;
  localparam int PROD_W = 2 * CODE_W;
  localparam int QUAD_W = PROD_W + 2;
  localparam int BEAT_SUM_W = PROD_W + 4;

  // Code store, even and odd halves of each slice
  logic [SLICE_W:0] beat_index;
  logic [SLICE_W:0] beats_per_row;
  logic [1:0][HALF_W-1:0] q_rdata;

  assign beats_per_row = (SLICE_W + 1)'({heads, 1'b0});
  assign in_row_last   = (beat_index == beats_per_row - 1'b1);

  for (genvar half = 0; half < 2; half++) begin : g_codes
    sn_ram_tp #(
        .WIDTH(HALF_W),
        .DEPTH(SLICES)
    ) u_codes (
        .clk(clk),
        .re(in_take),
        .raddr($clog2(SLICES)'(beat_index >> 1)),
        .rdata(q_rdata[half]),
        .we(q_write),
        .waddr(q_slice),
        .wdata(q_codes[HEAD_MACS*half+:MACS])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_index <= '0;
    end else if (in_take) begin
      beat_index <= in_row_last ? '0 : beat_index + 1'b1;
    end
  end

  // Stage flags
  localparam int MAC_STAGES = 4;
  logic [MAC_STAGES-1:0] mac_valid;
  logic [MAC_STAGES-1:0] mac_first;
  logic [MAC_STAGES-1:0] mac_last;
  logic [MAC_STAGES-1:0][GSCALE_W-1:0] mac_g;
  logic s1_odd;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mac_valid <= '0;
    end else if (adv) begin
      mac_valid <= {mac_valid[MAC_STAGES-2:0], in_take};
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      mac_first <= {mac_first[MAC_STAGES-2:0], (beat_index == '0)};
      mac_last <= {mac_last[MAC_STAGES-2:0], in_row_last};
      mac_g <= {mac_g[MAC_STAGES-2:0], in_g};
    end
  end

  // Stage 1: operands
  logic [MACS-1:0][CODE_W-1:0] e8_s1;
  logic [MACS-1:0][CODE_W-1:0] q_s1;

  always_ff @(posedge clk) begin
    if (in_take) begin
      e8_s1  <= in_e8[MACS-1:0];
      s1_odd <= beat_index[0];
    end
  end

  assign q_s1 = s1_odd ? q_rdata[1] : q_rdata[0];

  // Stage 2: products
  logic [MACS-1:0][PROD_W-1:0] prod_s2;

  function automatic logic [PROD_W-1:0] mul8(input logic signed [CODE_W-1:0] a,
                                             input logic signed [CODE_W-1:0] b);
    logic signed [PROD_W-1:0] product;
    product = a * b;
    return product;
  endfunction

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int lane = 0; lane < MACS; lane++) begin
        prod_s2[lane] <= mul8(e8_s1[lane], q_s1[lane]);
      end
    end
  end

  // Stage 3 and 4: adder tree, two levels each
  logic [QUADS-1:0][QUAD_W-1:0] quad_s3;
  logic [3:0][QUAD_W-1:0] quads;
  logic [BEAT_SUM_W-1:0] beat_s4;

  function automatic logic [QUAD_W-1:0] add4(
      input logic signed [PROD_W-1:0] a, input logic signed [PROD_W-1:0] b,
      input logic signed [PROD_W-1:0] c, input logic signed [PROD_W-1:0] d);
    logic signed [QUAD_W-1:0] sum;
    sum = QUAD_W'(a) + QUAD_W'(b) + QUAD_W'(c) + QUAD_W'(d);
    return sum;
  endfunction

  function automatic logic [BEAT_SUM_W-1:0] add4q(
      input logic signed [QUAD_W-1:0] a, input logic signed [QUAD_W-1:0] b,
      input logic signed [QUAD_W-1:0] c, input logic signed [QUAD_W-1:0] d);
    logic signed [BEAT_SUM_W-1:0] sum;
    sum = BEAT_SUM_W'(a) + BEAT_SUM_W'(b) + BEAT_SUM_W'(c) + BEAT_SUM_W'(d);
    return sum;
  endfunction

  // Quads of MACs not built add zero
  always_comb begin
    quads = '0;
    quads[QUADS-1:0] = quad_s3;
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int i = 0; i < QUADS; i++) begin
        quad_s3[i] <= add4(prod_s2[4*i], prod_s2[4*i+1], prod_s2[4*i+2], prod_s2[4*i+3]);
      end
      beat_s4 <= add4q(quads[0], quads[1], quads[2], quads[3]);
    end
  end

  // Row accumulator
  logic signed [HEAD_DOT_W-1:0] acc;
  logic signed [HEAD_DOT_W-1:0] acc_next;
  logic a_valid;
  logic signed [HEAD_DOT_W-1:0] a_row;
  logic [GSCALE_W-1:0] a_g;

  assign acc_next = (mac_first[MAC_STAGES-1] ? '0 : acc) + HEAD_DOT_W'($signed(beat_s4));

  always_ff @(posedge clk) begin
    if (adv && mac_valid[MAC_STAGES-1]) begin
      acc <= acc_next;
    end
    if (adv) begin
      a_row <= acc_next;
      a_g   <= mac_g[MAC_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid <= 1'b0;
    end else if (adv) begin
      a_valid <= mac_valid[MAC_STAGES-1] && mac_last[MAC_STAGES-1];
    end
  end

  // Row post-processing, P1 to P8
  if (POST) begin : g_post
    sn_head_post u_post (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .adv(adv),
        .a_valid(a_valid),
        .a_row(a_row),
        .a_g(a_g),
        .m(m),
        .out_valid(out_valid),
        .out_logit(out_logit)
    );
  end else begin : g_no_post
    // The layout build lays the post-processing out alone as head_post. The
    // row dot goes out as the logit instead, so that the MAC pipeline in
    // front of it is not swept away as unused logic.
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        out_valid <= 1'b0;
      end else if (adv) begin
        out_valid <= a_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (adv) begin
        out_logit <= LOGIT_W'(a_row);
      end
    end
  end

endmodule
