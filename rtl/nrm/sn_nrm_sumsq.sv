// Sum of squares of a row, eight values per beat, then u = R(8 sum, H) + 4295
module sn_nrm_sumsq
  import sn_pkg::*;
#(
    // Scale left out for the layout build only
    parameter bit SCALE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [HEAD_W:0] heads,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic [LANES-1:0][ACT_W-1:0] in_data,
    output logic out_valid,
    output logic [RMS_SUM_W-1:0] out_sum
);

  localparam int SQ_W = 2 * ACT_W - 1;
  localparam int ACC_W = SUMSQ_W;
  localparam int HALF = LANES / 2;
  localparam int QUARTER = LANES / 4;

  // Flags travel with the data, one set per stage
  logic [4:0] valid_q;
  logic [4:0] first_q;
  logic [4:0] last_q;

  logic [LANES-1:0][ACT_W-1:0] data_q;
  logic [LANES-1:0][SQ_W-1:0] square_q;
  logic [HALF-1:0][SQ_W:0] pair_q;
  logic [QUARTER-1:0][SQ_W+1:0] quad_q;
  logic [SQ_W+2:0] beat_q;
  logic [ACC_W-1:0] acc;
  logic [ACC_W-1:0] acc_next;
  logic sum_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q   <= '0;
      sum_valid <= 1'b0;
    end else begin
      valid_q   <= {valid_q[3:0], in_valid};
      sum_valid <= valid_q[4] && last_q[4];
    end
  end

  always_ff @(posedge clk) begin
    first_q <= {first_q[3:0], in_first};
    last_q  <= {last_q[3:0], in_last};
  end

  // Input register
  always_ff @(posedge clk) begin
    data_q <= in_data;
  end

  // Squares
  function automatic logic [SQ_W-1:0] square(input logic signed [ACT_W-1:0] x);
    logic signed [SQ_W-1:0] product;
    product = x * x;
    return product;
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      square_q[lane] <= square(data_q[lane]);
    end
  end

  // Adder tree
  always_ff @(posedge clk) begin
    for (int i = 0; i < HALF; i++) begin
      pair_q[i] <= {1'b0, square_q[2*i]} + {1'b0, square_q[2*i+1]};
    end
    for (int i = 0; i < QUARTER; i++) begin
      quad_q[i] <= {1'b0, pair_q[2*i]} + {1'b0, pair_q[2*i+1]};
    end
    beat_q <= {1'b0, quad_q[0]} + {1'b0, quad_q[1]};
  end

  // Row accumulator
  assign acc_next = (first_q[4] ? '0 : acc) + ACC_W'(beat_q);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      acc <= acc_next;
    end
  end

  // Division by H
  // The layout build lays the scale out alone as its own unit. Without it the
  // sum goes to the root unscaled, so that the root stays in that layout.
  if (SCALE) begin : g_scale
    sn_nrm_scale u_scale (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .heads(heads),
        .in_valid(sum_valid),
        .in_sum(acc),
        .out_valid(out_valid),
        .out_rms(out_sum)
    );
  end else begin : g_no_scale
    assign out_valid = sum_valid;
    assign out_sum   = RMS_SUM_W'(acc);
  end

endmodule
