// AXI4 master for the engine's bus clients. Reads go through sn_dma_rd, which
// splits and issues bursts, and sn_dma_realign, which shifts each returning
// stream to its request's word offset. Writes go through sn_dma_wr. Here we
// flatten the client interfaces, fix the constant AXI fields, merge response
// errors and hold every valid and ready low during reset. Every head write is
// one logits row, and a cmd write is a token write while sn_cmd says so. The
// ring clients (descriptor reads and status writes of both rings) are served
// ahead of the job clients, and their errors are merged apart onto ring_err.
// Each request's traffic source travels with its bursts to err_src and
// resp_src. Ring traffic is always shared.
module sn_dma
  import sn_pkg::*;
#(
    // Words of a beat built on the data paths, fewer only in the layout build
    parameter int BUILT_WORDS = BEAT_W / 32
) (
    input logic clk,
    input logic rst_n,

    // AXI4 master, write address
    output logic [3:0] m_axi_awid,
    output logic [31:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,

    // AXI4 master, write data
    output logic [127:0] m_axi_wdata,
    output logic [15:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,

    // AXI4 master, write response
    input logic [3:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,

    // AXI4 master, read address
    output logic [3:0] m_axi_arid,
    output logic [31:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,

    // AXI4 master, read data
    input logic [3:0] m_axi_rid,
    input logic [127:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    sn_dma_ctl_if.dma ctl,
    sn_perf_if.dma perf,

    // Read clients
    sn_dma_rd_if.dma rd_cmd,
    sn_dma_rd_if.dma rd_wld,
    sn_dma_rd_if.dma rd_head,
    sn_dma_rd_if.dma rd_spm,
    sn_dma_rd_if.dma rd_ring,

    // Write clients
    sn_dma_wr_if.dma wr_cmd,
    sn_dma_wr_if.dma wr_head,
    sn_dma_wr_if.dma wr_spm,
    sn_dma_wr_if.dma wr_ring
);

  localparam int RD_CLIENTS = 5;
  localparam int WR_CLIENTS = 4;
  localparam int RD_CLIENT_W = $clog2(RD_CLIENTS);
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;
  localparam logic [WR_CLIENTS-1:0] ROW_CLIENTS = 4'b0010;

  logic flush;

  // Flattened read clients, index 0 cmd, 1 wld, 2 head, 3 spm, 4 ring
  logic [RD_CLIENTS-1:0] rd_req_valid;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [RD_CLIENTS-1:0][ADDR_W-1:0] rd_req_addr;
  logic [RD_CLIENTS-1:0][DMA_WORDS_W-1:0] rd_req_words;
  src_e [RD_CLIENTS-1:0] rd_req_src;
  logic [RD_CLIENTS-1:0] rd_data_valid;
  logic [RD_CLIENTS-1:0][BEAT_W-1:0] rd_data;
  logic [RD_CLIENTS-1:0] rd_data_last;
  logic [RD_CLIENTS-1:0] rd_data_err;

  // Flattened write clients, index 0 cmd, 1 head, 2 spm, 3 ring
  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [WR_CLIENTS-1:0][ADDR_W-1:0] wr_req_addr;
  logic [WR_CLIENTS-1:0][DMA_BEATS_W-1:0] wr_req_beats;
  src_e [WR_CLIENTS-1:0] wr_req_src;
  logic [WR_CLIENTS-1:0] wr_data_valid;
  logic [WR_CLIENTS-1:0] wr_data_ready;
  logic [WR_CLIENTS-1:0][BEAT_W-1:0] wr_data;
  logic [WR_CLIENTS-1:0][BEAT_BYTES-1:0] wr_strb;
  logic [WR_CLIENTS-1:0] wr_data_last;
  logic [WR_CLIENTS-1:0] wr_req_token;

  // Read path
  logic ar_valid;
  logic beat_valid;
  logic [RD_CLIENT_W-1:0] beat_client;
  logic beat_first;
  logic beat_last;
  logic [1:0] beat_offset;
  logic beat_extra;
  logic [1:0] beat_tail;
  logic [BEAT_W-1:0] beat_data;
  logic beat_err;
  logic rd_err;
  logic rd_ring_err;
  code_e rd_err_code;
  logic [ADDR_W-1:0] rd_err_addr;
  src_e rd_err_src;
  logic rd_unit_idle;
  logic rd_path_idle;
  logic realign_idle;

  // Write path
  logic aw_valid;
  logic w_valid;
  logic wr_err;
  logic wr_ring_err;
  code_e wr_err_code;
  logic [ADDR_W-1:0] wr_err_addr;
  src_e wr_err_src;
  logic wr_unit_idle;
  logic wr_path_idle;
  logic wr_ring_resp;
  logic wr_resp_ok;

  // Error merge
  logic err_q;
  code_e err_code_q;
  logic [ADDR_W-1:0] err_addr_q;
  src_e err_src_q;
  logic wr_hold_valid;
  code_e wr_hold_code;
  logic [ADDR_W-1:0] wr_hold_addr;
  src_e wr_hold_src;

  // Ring error merge
  logic ring_err_q;
  code_e ring_err_code_q;
  logic ring_hold_valid;
  code_e ring_hold_code;
  logic ring_quiet;

  logic unused_inputs;

  assign flush = ctl.flush;

  // Client flattening
  assign rd_req_valid = {
    rd_ring.req_valid, rd_spm.req_valid, rd_head.req_valid, rd_wld.req_valid, rd_cmd.req_valid
  };
  assign rd_req_addr = {
    rd_ring.req_addr, rd_spm.req_addr, rd_head.req_addr, rd_wld.req_addr, rd_cmd.req_addr
  };
  assign rd_req_words = {
    rd_ring.req_words, rd_spm.req_words, rd_head.req_words, rd_wld.req_words, rd_cmd.req_words
  };
  assign rd_req_src = {SRC_SHARED, rd_spm.req_src, rd_head.req_src, rd_wld.req_src, rd_cmd.req_src};

  assign rd_cmd.req_ready = rd_req_ready[0];
  assign rd_cmd.data_valid = rd_data_valid[0];
  assign rd_cmd.data = rd_data[0];
  assign rd_cmd.data_last = rd_data_last[0];
  assign rd_cmd.data_err = rd_data_err[0];

  assign rd_wld.req_ready = rd_req_ready[1];
  assign rd_wld.data_valid = rd_data_valid[1];
  assign rd_wld.data = rd_data[1];
  assign rd_wld.data_last = rd_data_last[1];
  assign rd_wld.data_err = rd_data_err[1];

  assign rd_head.req_ready = rd_req_ready[2];
  assign rd_head.data_valid = rd_data_valid[2];
  assign rd_head.data = rd_data[2];
  assign rd_head.data_last = rd_data_last[2];
  assign rd_head.data_err = rd_data_err[2];

  assign rd_spm.req_ready = rd_req_ready[3];
  assign rd_spm.data_valid = rd_data_valid[3];
  assign rd_spm.data = rd_data[3];
  assign rd_spm.data_last = rd_data_last[3];
  assign rd_spm.data_err = rd_data_err[3];

  assign rd_ring.req_ready = rd_req_ready[4];
  assign rd_ring.data_valid = rd_data_valid[4];
  assign rd_ring.data = rd_data[4];
  assign rd_ring.data_last = rd_data_last[4];
  assign rd_ring.data_err = rd_data_err[4];

  assign wr_req_valid = {wr_ring.req_valid, wr_spm.req_valid, wr_head.req_valid, wr_cmd.req_valid};
  assign wr_req_addr = {wr_ring.req_addr, wr_spm.req_addr, wr_head.req_addr, wr_cmd.req_addr};
  assign wr_req_beats = {wr_ring.req_beats, wr_spm.req_beats, wr_head.req_beats, wr_cmd.req_beats};
  assign wr_req_src = {SRC_SHARED, wr_spm.req_src, wr_head.req_src, wr_cmd.req_src};
  assign wr_data_valid = {
    wr_ring.data_valid, wr_spm.data_valid, wr_head.data_valid, wr_cmd.data_valid
  };
  assign wr_data = {wr_ring.data, wr_spm.data, wr_head.data, wr_cmd.data};
  assign wr_strb = {wr_ring.strb, wr_spm.strb, wr_head.strb, wr_cmd.strb};
  assign wr_data_last = {wr_ring.data_last, wr_spm.data_last, wr_head.data_last, wr_cmd.data_last};

  assign wr_req_token = {3'b000, ctl.wr_token};

  assign wr_cmd.req_ready = wr_req_ready[0];
  assign wr_cmd.data_ready = wr_data_ready[0];
  assign wr_head.req_ready = wr_req_ready[1];
  assign wr_head.data_ready = wr_data_ready[1];
  assign wr_spm.req_ready = wr_req_ready[2];
  assign wr_spm.data_ready = wr_data_ready[2];
  assign wr_ring.req_ready = wr_req_ready[3];
  assign wr_ring.data_ready = wr_data_ready[3];

  // Read path
  sn_dma_rd #(
      .CLIENTS(RD_CLIENTS),
      .BUILT_WORDS(BUILT_WORDS),
      .HAS_RING(1'b1)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_addr(rd_req_addr),
      .req_words(rd_req_words),
      .req_src(rd_req_src),
      .ar_valid(ar_valid),
      .ar_ready(m_axi_arready),
      .ar_addr(m_axi_araddr),
      .ar_len(m_axi_arlen),
      .r_valid(m_axi_rvalid && rst_n),
      .r_data(m_axi_rdata),
      .r_resp(m_axi_rresp),
      .r_last(m_axi_rlast),
      .beat_valid(beat_valid),
      .beat_client(beat_client),
      .beat_first(beat_first),
      .beat_last(beat_last),
      .beat_offset(beat_offset),
      .beat_extra(beat_extra),
      .beat_tail(beat_tail),
      .beat_data(beat_data),
      .beat_err(beat_err),
      .err(rd_err),
      .ring_err(rd_ring_err),
      .err_code(rd_err_code),
      .err_addr(rd_err_addr),
      .err_src(rd_err_src),
      .rd_beat(perf.rd_beat),
      .idle(rd_unit_idle)
  );

  sn_dma_realign #(
      .CLIENTS(RD_CLIENTS),
      .BUILT_WORDS(BUILT_WORDS)
  ) u_realign (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .beat_valid(beat_valid),
      .beat_client(beat_client),
      .beat_first(beat_first),
      .beat_last(beat_last),
      .beat_offset(beat_offset),
      .beat_extra(beat_extra),
      .beat_tail(beat_tail),
      .beat_data(beat_data),
      .beat_err(beat_err),
      .data_valid(rd_data_valid),
      .data(rd_data),
      .data_last(rd_data_last),
      .data_err(rd_data_err),
      .idle(realign_idle)
  );

  // Write path
  sn_dma_wr #(
      .CLIENTS(WR_CLIENTS),
      .BUILT_WORDS(BUILT_WORDS),
      .HAS_RING(1'b1)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .req_valid(wr_req_valid),
      .req_ready(wr_req_ready),
      .req_addr(wr_req_addr),
      .req_beats(wr_req_beats),
      .req_src(wr_req_src),
      .data_valid(wr_data_valid),
      .data_ready(wr_data_ready),
      .data(wr_data),
      .strb(wr_strb),
      .req_token(wr_req_token),
      .req_row(ROW_CLIENTS),
      .aw_valid(aw_valid),
      .aw_ready(m_axi_awready),
      .aw_addr(m_axi_awaddr),
      .aw_len(m_axi_awlen),
      .w_valid(w_valid),
      .w_ready(m_axi_wready),
      .w_data(m_axi_wdata),
      .w_strb(m_axi_wstrb),
      .w_last(m_axi_wlast),
      .b_valid(m_axi_bvalid && rst_n),
      .b_resp(m_axi_bresp),
      .err(wr_err),
      .ring_err(wr_ring_err),
      .err_code(wr_err_code),
      .err_addr(wr_err_addr),
      .err_src(wr_err_src),
      .resp_token(ctl.resp_token),
      .resp_row(ctl.resp_row),
      .resp_ring(wr_ring_resp),
      .resp_last(ctl.resp_last),
      .resp_ok(wr_resp_ok),
      .resp_src(ctl.resp_src),
      .wr_beat(perf.wr_beat),
      .idle(wr_unit_idle)
  );

  // Constant AXI fields
  assign m_axi_arid = '0;
  assign m_axi_arsize = SIZE_16B;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign m_axi_arprot = '0;
  assign m_axi_awid = '0;
  assign m_axi_awsize = SIZE_16B;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign m_axi_awprot = '0;

  // Valids and readies are gated so they fall in the first reset cycle
  assign m_axi_arvalid = ar_valid && rst_n;
  assign m_axi_awvalid = aw_valid && rst_n;
  assign m_axi_wvalid = w_valid && rst_n;
  assign m_axi_rready = rst_n;
  assign m_axi_bready = rst_n;

  // IDs are not checked, the write data_last follows from the beat count and
  // ring transfers are shared traffic whatever their client says
  assign unused_inputs = ^{m_axi_rid, m_axi_bid, wr_data_last, rd_ring.req_src, wr_ring.req_src};

  // Error merge. A write error that meets a read error waits one cycle in a
  // hold register, and a third error in that cycle is dropped because sn_cmd
  // keeps only the first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q <= 1'b0;
      wr_hold_valid <= 1'b0;
    end else begin
      err_q <= rd_err || wr_err || wr_hold_valid;
      if (rd_err) begin
        if (wr_err && !wr_hold_valid) begin
          wr_hold_valid <= 1'b1;
        end
      end else if (wr_hold_valid) begin
        wr_hold_valid <= wr_err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_err) begin
      err_code_q <= rd_err_code;
      err_addr_q <= rd_err_addr;
      err_src_q  <= rd_err_src;
      if (wr_err && !wr_hold_valid) begin
        wr_hold_code <= wr_err_code;
        wr_hold_addr <= wr_err_addr;
        wr_hold_src  <= wr_err_src;
      end
    end else if (wr_hold_valid) begin
      err_code_q <= wr_hold_code;
      err_addr_q <= wr_hold_addr;
      err_src_q  <= wr_hold_src;
      if (wr_err) begin
        wr_hold_code <= wr_err_code;
        wr_hold_addr <= wr_err_addr;
        wr_hold_src  <= wr_err_src;
      end
    end else if (wr_err) begin
      err_code_q <= wr_err_code;
      err_addr_q <= wr_err_addr;
      err_src_q  <= wr_err_src;
    end
  end

  assign ctl.err = err_q;
  assign ctl.err_code = err_code_q;
  assign ctl.err_addr = err_addr_q;
  assign ctl.err_src = err_src_q;
  assign ctl.resp_ok = wr_resp_ok;

  // Ring error merge, built like the one above. A read error goes first and a
  // write error of the same cycle follows one cycle later. Each ring client
  // has one transfer open at a time, so no third error can meet them here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_err_q <= 1'b0;
      ring_hold_valid <= 1'b0;
    end else begin
      ring_err_q <= rd_ring_err || wr_ring_err || ring_hold_valid;
      if (rd_ring_err) begin
        if (wr_ring_err && !ring_hold_valid) begin
          ring_hold_valid <= 1'b1;
        end
      end else if (ring_hold_valid) begin
        ring_hold_valid <= wr_ring_err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_ring_err) begin
      ring_err_code_q <= rd_err_code;
      if (wr_ring_err && !ring_hold_valid) begin
        ring_hold_code <= wr_err_code;
      end
    end else if (ring_hold_valid) begin
      ring_err_code_q <= ring_hold_code;
      if (wr_ring_err) begin
        ring_hold_code <= wr_err_code;
      end
    end else if (wr_ring_err) begin
      ring_err_code_q <= wr_err_code;
    end
  end

  assign ctl.ring_err = ring_err_q;
  assign ctl.ring_err_code = ring_err_code_q;
  assign ctl.ring_wr_resp = wr_ring_resp;
  assign ctl.ring_wr_ok = wr_resp_ok;

  // Ring errors keep both directions busy until they are out, as job errors do
  assign ring_quiet = !ring_err_q && !ring_hold_valid;
  assign rd_path_idle = rd_unit_idle && ring_quiet;
  assign wr_path_idle = wr_unit_idle && ring_quiet;

  assign ctl.rd_idle = rd_path_idle && realign_idle && !err_q;
  assign ctl.wr_idle = wr_path_idle && !wr_hold_valid && !err_q;

endmodule
