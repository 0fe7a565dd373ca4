// Formal top: sn_fifo keeps every word, once, in order
module fifo_formal #(
    parameter int WIDTH   = 3,
    parameter int DEPTH   = 4,
    parameter int INDEX_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_ready,
    input logic [INDEX_W-1:0] pick_first,
    input logic [INDEX_W-1:0] pick_second
);

  localparam int CW = $clog2(DEPTH + 1);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CW-1:0] count;

  sn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

endmodule

// The tracker sits inside the FIFO to see its pointers and storage
bind sn_fifo fifo_track #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_track (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count),
    .rd_ptr(rd_ptr),
    .wr_ptr(wr_ptr),
    .mem(mem),
    .pick_first(fifo_formal.pick_first),
    .pick_second(fifo_formal.pick_second)
);
