// Formal top: a flush drains sn_dma in time and leaves no burst open
module abort_dma_formal
  import sn_pkg::*;
#(
    parameter int READY_WAIT = 0,
    parameter int RESP_WAIT = 0,
    parameter int READ_WORDS_MAX = 8,
    parameter int WRITE_BEATS_MAX = 2,
    parameter int DRAIN_LIMIT = 14
) (
    input logic clk,
    input logic rst_n,
    input logic flush_choice,
    input logic wr_token,

    // Slave choices
    input logic ar_ready_choice,
    input logic aw_ready_choice,
    input logic w_ready_choice,
    input logic r_choice,
    input logic b_choice,
    input logic [1:0] r_resp_choice,
    input logic [1:0] b_resp_choice,

    // Clients, reads 0 cmd, 1 wld, 2 head, 3 spm and writes 0 cmd, 1 head, 2 spm
    input logic [3:0] rd_valid_choice,
    input logic [3:0][ADDR_W-1:0] rd_addr_choice,
    input logic [3:0][DMA_WORDS_W-1:0] rd_words_choice,
    input logic [2:0] wr_valid_choice,
    input logic [2:0][ADDR_W-1:0] wr_addr_choice,
    input logic [2:0][DMA_BEATS_W-1:0] wr_beats_choice,
    input logic [2:0] wr_data_valid_choice
);

  localparam int AGE_W = 8;

  sn_perf_if perf ();
  sn_dma_ctl_if dma_ctl ();
  sn_dma_rd_if rd_cmd ();
  sn_dma_rd_if rd_wld ();
  sn_dma_rd_if rd_head ();
  sn_dma_rd_if rd_spm ();
  sn_dma_wr_if wr_cmd ();
  sn_dma_wr_if wr_head ();
  sn_dma_wr_if wr_spm ();
  sn_dma_rd_if rd_ring ();
  sn_dma_wr_if wr_ring ();

  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic m_axi_bvalid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic [3:0] read_beat;
  logic [5:0] reads_open;
  logic [5:0] writes_open;

  sn_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid('0),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid('0),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .ctl(dma_ctl.dma),
      .perf(perf.dma),
      .rd_cmd(rd_cmd.dma),
      .rd_wld(rd_wld.dma),
      .rd_head(rd_head.dma),
      .rd_spm(rd_spm.dma),
      .rd_ring(rd_ring.dma),
      .wr_cmd(wr_cmd.dma),
      .wr_head(wr_head.dma),
      .wr_spm(wr_spm.dma),
      .wr_ring(wr_ring.dma)
  );

  abort_slave #(
      .READY_WAIT(READY_WAIT),
      .RESP_WAIT (RESP_WAIT)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .ar_ready_choice(ar_ready_choice),
      .aw_ready_choice(aw_ready_choice),
      .w_ready_choice(w_ready_choice),
      .r_choice(r_choice),
      .b_choice(b_choice),
      .r_resp_choice(r_resp_choice),
      .r_data_choice('0),
      .b_resp_choice(b_resp_choice),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arready(m_axi_arready),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rready(m_axi_rready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wready(m_axi_wready),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bready(m_axi_bready),
      .read_beat(read_beat),
      .reads_open(reads_open),
      .writes_open(writes_open)
  );

  // One flush per trace. Clients drive up to the flush and are quiet after it,
  // as the units are once they have been flushed.
  logic started = 1'b0;
  logic flushed;
  logic live;
  logic [AGE_W-1:0] flush_age;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed   <= 1'b0;
      flush_age <= '0;
    end else if (dma_ctl.flush) begin
      flushed   <= 1'b1;
      flush_age <= AGE_W'(1);
    end else if (flushed && flush_age != '1) begin
      flush_age <= flush_age + 1'b1;
    end
  end

  assign dma_ctl.flush = flush_choice && !flushed;
  assign dma_ctl.wr_token = wr_token;
  assign live = !flushed;

  assign rd_cmd.req_valid = rd_valid_choice[0] && live;
  assign rd_cmd.req_addr = rd_addr_choice[0];
  assign rd_cmd.req_words = rd_words_choice[0];
  assign rd_wld.req_valid = rd_valid_choice[1] && live;
  assign rd_wld.req_addr = rd_addr_choice[1];
  assign rd_wld.req_words = rd_words_choice[1];
  assign rd_head.req_valid = rd_valid_choice[2] && live;
  assign rd_head.req_addr = rd_addr_choice[2];
  assign rd_head.req_words = rd_words_choice[2];
  assign rd_spm.req_valid = rd_valid_choice[3] && live;
  assign rd_spm.req_addr = rd_addr_choice[3];
  assign rd_spm.req_words = rd_words_choice[3];

  assign wr_cmd.req_valid = wr_valid_choice[0] && live;
  assign wr_cmd.req_addr = wr_addr_choice[0];
  assign wr_cmd.req_beats = wr_beats_choice[0];
  assign wr_cmd.data_valid = wr_data_valid_choice[0] && live;
  assign wr_cmd.data = '0;
  assign wr_cmd.strb = '1;
  assign wr_cmd.data_last = 1'b0;
  assign wr_head.req_valid = wr_valid_choice[1] && live;
  assign wr_head.req_addr = wr_addr_choice[1];
  assign wr_head.req_beats = wr_beats_choice[1];
  assign wr_head.data_valid = wr_data_valid_choice[1] && live;
  assign wr_head.data = '0;
  assign wr_head.strb = '1;
  assign wr_head.data_last = 1'b0;
  assign wr_spm.req_valid = wr_valid_choice[2] && live;
  assign wr_spm.req_addr = wr_addr_choice[2];
  assign wr_spm.req_beats = wr_beats_choice[2];
  assign wr_spm.data_valid = wr_data_valid_choice[2] && live;
  assign wr_spm.data = '0;
  assign wr_spm.strb = '1;
  assign wr_spm.data_last = 1'b0;

  // sn_cmd keeps ring transfers clear of a flush, so the ring clients stay quiet
  assign rd_ring.req_valid = 1'b0;
  assign rd_ring.req_addr = '0;
  assign rd_ring.req_words = '0;
  assign wr_ring.req_valid = 1'b0;
  assign wr_ring.req_addr = '0;
  assign wr_ring.req_beats = '0;
  assign wr_ring.data_valid = 1'b0;
  assign wr_ring.data = '0;
  assign wr_ring.strb = '0;
  assign wr_ring.data_last = 1'b0;

  assume property (@(posedge clk) rst_n == started);

  for (genvar client = 0; client < 4; client++) begin : g_read_size
    assume property (@(posedge clk) rd_words_choice[client] inside {[1 : READ_WORDS_MAX]});
  end
  for (genvar client = 0; client < 3; client++) begin : g_write_size
    assume property (@(posedge clk) wr_beats_choice[client] inside {[1 : WRITE_BEATS_MAX]});
  end

  // Idle in time after the flush, and idle only with an empty bus
  a_flush_in_time :
  assert property (@(posedge clk) !started || !flushed || flush_age < AGE_W'(DRAIN_LIMIT) ||
      (dma_ctl.rd_idle && dma_ctl.wr_idle));
  a_read_idle_empty :
  assert property (@(posedge clk) !started || !(flushed && dma_ctl.rd_idle) || reads_open == '0);
  a_write_idle_empty :
  assert property (@(posedge clk) !started || !(flushed && dma_ctl.wr_idle) || writes_open == '0);

  c_flush_busy :
  cover property (@(posedge clk) started && dma_ctl.flush && reads_open != '0 && writes_open != '0);

endmodule
