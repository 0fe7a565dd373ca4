// Running absolute maximum of a row, eight values per beat, m = max(1, max |x|)
module sn_nrm_amax
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic [LANES-1:0][ACT_W-1:0] in_data,
    output logic out_valid,
    output logic [AMAX_W-1:0] out_max
);

  localparam int QUARTER = LANES / 4;

  logic [1:0] valid_q;
  logic [1:0] first_q;
  logic [1:0] last_q;

  logic [LANES-1:0][AMAX_W-1:0] mag_q;
  logic [QUARTER-1:0][AMAX_W-1:0] part_q;
  logic [AMAX_W-1:0] run;
  logic [AMAX_W-1:0] beat_max;
  logic [AMAX_W-1:0] run_next;

  function automatic logic [AMAX_W-1:0] larger(input logic [AMAX_W-1:0] a,
                                               input logic [AMAX_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q   <= '0;
      out_valid <= 1'b0;
    end else begin
      valid_q   <= {valid_q[0], in_valid};
      out_valid <= valid_q[1] && last_q[1];
    end
  end

  always_ff @(posedge clk) begin
    first_q <= {first_q[0], in_first};
    last_q  <= {last_q[0], in_last};
  end

  // Magnitudes, -2^19 becomes 2^19
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      mag_q[lane] <= in_data[lane][ACT_W-1] ? AMAX_W'(-in_data[lane]) : AMAX_W'(in_data[lane]);
    end
  end

  // Two levels per stage
  always_ff @(posedge clk) begin
    for (int i = 0; i < QUARTER; i++) begin
      part_q[i] <= larger(larger(mag_q[4*i], mag_q[4*i+1]), larger(mag_q[4*i+2], mag_q[4*i+3]));
    end
  end

  assign beat_max = larger(part_q[0], part_q[1]);
  assign run_next = first_q[1] ? beat_max : larger(run, beat_max);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      run <= run_next;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1] && last_q[1]) begin
      out_max <= (run_next == '0) ? AMAX_W'(1) : run_next;
    end
  end

endmodule
