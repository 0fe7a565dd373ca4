// One scratchpad bank: a single-port RAM behind a short write buffer.
// Reads always win the RAM port and see pending writes through the buffer,
// so a read never waits for a write. Buffered writes drain in order in any
// cycle without a read. A caller may push only while room is high.
module sn_spm_bank #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int BUFFER = 4,
    parameter int FULL_WIDTH = WIDTH,
    parameter int FULL_DEPTH = DEPTH,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int PW = $clog2(BUFFER),
    localparam int CW = $clog2(BUFFER + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,

    input logic             wr_en,
    input logic [   AW-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,

    output logic room
);

  // Pending writes, oldest at head
  logic [AW-1:0] pend_addr[BUFFER];
  logic [WIDTH-1:0] pend_data[BUFFER];
  logic [PW-1:0] head;
  logic [PW-1:0] tail;
  logic [CW-1:0] count;
  logic drain;

  assign drain = !rd_en && (count != '0);

  // Room is kept for two more writes, because the array write stage can
  // push one more after room falls.
  assign room  = (count <= CW'(BUFFER - 2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (wr_en) begin
        tail <= tail + 1'b1;
      end
      if (drain) begin
        head <= head + 1'b1;
      end
      case ({
        wr_en, drain
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      pend_addr[tail] <= wr_addr;
      pend_data[tail] <= wr_data;
    end
  end

  // Forwarding from the youngest matching entry
  logic hit;
  logic [WIDTH-1:0] hit_data;
  logic hit_q;
  logic [WIDTH-1:0] hit_data_q;

  always_comb begin
    hit = 1'b0;
    hit_data = '0;
    for (int i = 0; i < BUFFER; i++) begin
      if ((CW'(i) < count) && (pend_addr[head+PW'(i)] == rd_addr)) begin
        hit = 1'b1;
        hit_data = pend_data[head+PW'(i)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      hit_q <= hit;
      hit_data_q <= hit_data;
    end
  end

  // RAM
  logic [WIDTH-1:0] ram_rdata;

  sn_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .FULL_WIDTH(FULL_WIDTH),
      .FULL_DEPTH(FULL_DEPTH)
  ) u_ram (
      .clk(clk),
      .en(rd_en || drain),
      .we(!rd_en),
      .addr(rd_en ? rd_addr : pend_addr[head]),
      .wdata(pend_data[head]),
      .rdata(ram_rdata)
  );

  assign rd_data = hit_q ? hit_data_q : ram_rdata;

endmodule
