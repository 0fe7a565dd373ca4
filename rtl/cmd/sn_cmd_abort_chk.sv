// Assertions for an abort of one ring: the job drains the bus and completes
// in time. While the other ring is busy its traffic shares the bus, so the
// bus checks hold for a ring whose partner is idle.
module sn_cmd_abort_chk
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic busy,
    input logic other_busy,
    input logic complete,
    input logic [ADDR_W-1:6] ring_base,
    input logic [15:0] ring_head,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic [31:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  localparam int ABORT_CYCLES = 2000;
  localparam int AGE_W = 12;
  localparam int OPEN_W = 6;
  localparam int STATUS_OFFSET = 48;

  logic ar_take;
  logic r_end;
  logic aw_take;
  logic b_take;
  logic [OPEN_W-1:0] reads_open;
  logic [OPEN_W-1:0] writes_open;
  logic [ADDR_W-1:0] status_addr;
  logic status_sent;
  logic abort_open;
  logic [AGE_W-1:0] abort_age;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign status_addr = {ring_base + (ADDR_W - 6)'(ring_head), 6'(STATUS_OFFSET)};

  // Bursts in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open  <= reads_open + OPEN_W'(ar_take) - OPEN_W'(r_end);
      writes_open <= writes_open + OPEN_W'(aw_take) - OPEN_W'(b_take);
    end
  end

  // Status write of the current job
  always_ff @(posedge clk) begin
    if (!rst_n || complete) begin
      status_sent <= 1'b0;
    end else if (busy && aw_take && m_axi_awaddr == status_addr && m_axi_awlen == '0) begin
      status_sent <= 1'b1;
    end
  end

  // The age counts from the APB write, one cycle ahead of the abort pulse, and
  // irq rises one cycle after complete, so complete must come below the limit.
  always_ff @(posedge clk) begin
    if (!rst_n || complete) begin
      abort_open <= 1'b0;
      abort_age  <= '0;
    end else if (abort && busy && !abort_open) begin
      abort_open <= 1'b1;
      abort_age  <= AGE_W'(2);
    end else if (abort_open && abort_age != '1) begin
      abort_age <= abort_age + 1'b1;
    end
  end

  a_abort_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) abort_open |-> abort_age < AGE_W'(ABORT_CYCLES));

  a_abort_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_open && complete && !other_busy) |-> (reads_open == '0 && writes_open == '0 &&
      status_sent));
  a_abort_status_sent :
  assert property (@(posedge clk) disable iff (!rst_n) (abort_open && complete) |-> status_sent);

  // Nothing of the job is written after its status block
  a_abort_status_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_open && status_sent && !other_busy) |-> !aw_take);

endmodule

bind sn_top sn_cmd_abort_chk u_sn_cmd_abort_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(ring0.abort),
    .busy(ring0.busy),
    .other_busy(ring1.busy),
    .complete(ring0.complete),
    .ring_base(ring0.base),
    .ring_head(ring0.head),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);

bind sn_top sn_cmd_abort_chk u_sn_cmd_abort1_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(ring1.abort),
    .busy(ring1.busy),
    .other_busy(ring0.busy),
    .complete(ring1.complete),
    .ring_base(ring1.base),
    .ring_head(ring1.head),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);
