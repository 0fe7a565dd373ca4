// Assertions for sn_dma: AXI handshakes, burst shape, client beat counts and
// the error merge
module sn_dma_chk
  import sn_pkg::*;
#(
    localparam int RD_CLIENTS = 5,
    localparam int WR_CLIENTS = 4,
    localparam int RD_RING = RD_CLIENTS - 1,
    localparam int WR_RING = WR_CLIENTS - 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [31:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic [3:0] m_axi_awid,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [15:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [1:0] m_axi_bresp,
    input logic [31:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic [3:0] m_axi_arid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [1:0] m_axi_rresp,

    input logic [RD_CLIENTS-1:0] rd_req_valid,
    input logic [RD_CLIENTS-1:0] rd_req_ready,
    input logic [RD_CLIENTS-1:0][DMA_WORDS_W-1:0] rd_req_words,
    input logic [RD_CLIENTS-1:0] rd_data_valid,
    input logic [RD_CLIENTS-1:0] rd_data_last,

    input logic [WR_CLIENTS-1:0] wr_req_valid,
    input logic [WR_CLIENTS-1:0] wr_req_ready,
    input logic [WR_CLIENTS-1:0][DMA_BEATS_W-1:0] wr_req_beats,
    input logic [WR_CLIENTS-1:0] wr_data_valid,
    input logic [WR_CLIENTS-1:0] wr_data_ready,
    input logic [WR_CLIENTS-1:0] wr_data_last,

    input logic rd_err,
    input logic rd_ring_err,
    input code_e rd_err_code,
    input logic [ADDR_W-1:0] rd_err_addr,
    input src_e rd_err_src,
    input logic wr_err,
    input code_e wr_err_code,
    input logic [ADDR_W-1:0] wr_err_addr,
    input src_e wr_err_src,
    input logic err_q,
    input code_e err_code_q,
    input logic [ADDR_W-1:0] err_addr_q,
    input src_e err_src_q,
    input logic wr_ring_err,
    input logic wr_ring_resp,
    input logic ring_err_q,
    input logic ring_hold_valid
);

  localparam int OUTSTANDING_MAX = 16;
  localparam int LEN_SLOTS = 32;
  localparam int OPEN_W = 24;

  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_end;
  logic [8:0] ar_end;
  logic [8:0] aw_end;

  logic [5:0] reads_open;
  logic [3:0] aw_len_q[LEN_SLOTS];
  logic [4:0] len_wr_ptr;
  logic [4:0] len_rd_ptr;
  logic [5:0] len_count;
  logic [3:0] w_index;

  logic [RD_CLIENTS-1:0][OPEN_W-1:0] rd_beats_open;
  logic [RD_CLIENTS-1:0][OPEN_W-1:0] rd_reqs_open;
  logic [RD_CLIENTS-1:0][OPEN_W-1:0] rd_beats_new;
  logic [WR_CLIENTS-1:0][OPEN_W-1:0] wr_beats_open;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;
  assign r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign ar_end  = {1'b0, m_axi_araddr[11:4]} + 9'(m_axi_arlen[3:0]) + 9'd1;
  assign aw_end  = {1'b0, m_axi_awaddr[11:4]} + 9'(m_axi_awlen[3:0]) + 9'd1;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  a_ready_high :
  assert property (@(posedge clk) rst_n |-> m_axi_rready && m_axi_bready);

  // Handshake stability
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_arvalid && !m_axi_arready) |=>
      (m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  )));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_awvalid && !m_axi_awready) |=>
      (m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  )));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_wvalid && !m_axi_wready) |=>
      (m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  )));

  // Burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_araddr[3:0] == 4'h0) && (m_axi_arlen[7:4] == 4'h0) && (ar_end <= 9'd256) &&
      (m_axi_arsize == 3'd4) && (m_axi_arburst == 2'b01) && (m_axi_arcache == 4'b0011) &&
      (m_axi_arprot == 3'd0) && (m_axi_arid == 4'd0));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awaddr[3:0] == 4'h0) && (m_axi_awlen[7:4] == 4'h0) && (aw_end <= 9'd256) &&
      (m_axi_awsize == 3'd4) && (m_axi_awburst == 2'b01) && (m_axi_awcache == 4'b0011) &&
      (m_axi_awprot == 3'd0) && (m_axi_awid == 4'd0));

  // Read bursts in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + 6'(ar_take) - 6'(r_end);
    end
  end

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 6'(OUTSTANDING_MAX));

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> (reads_open != '0));

  // W beats follow their AW and match its length
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_wr_ptr <= '0;
      len_rd_ptr <= '0;
      len_count <= '0;
      w_index <= '0;
    end else begin
      if (aw_take) begin
        aw_len_q[len_wr_ptr] <= m_axi_awlen[3:0];
        len_wr_ptr <= len_wr_ptr + 5'd1;
      end
      if (w_take) begin
        w_index <= m_axi_wlast ? 4'd0 : w_index + 4'd1;
        if (m_axi_wlast) begin
          len_rd_ptr <= len_rd_ptr + 5'd1;
        end
      end
      len_count <= len_count + 6'(aw_take) - 6'(w_take && m_axi_wlast);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (len_count != '0));

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |->
      (m_axi_wlast == (w_index == aw_len_q[len_rd_ptr])));

  a_w_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) len_count < 6'(LEN_SLOTS));

  // Client beats only against open requests
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_client
    assign rd_beats_new[c] = (rd_req_valid[c] && rd_req_ready[c]) ?
        ((OPEN_W'(rd_req_words[c]) + OPEN_W'(3)) >> 2) : '0;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        rd_beats_open[c] <= '0;
        rd_reqs_open[c]  <= '0;
      end else begin
        rd_beats_open[c] <= rd_beats_open[c] + rd_beats_new[c] - OPEN_W'(rd_data_valid[c]);
        rd_reqs_open[c] <= rd_reqs_open[c] + OPEN_W'(rd_req_valid[c] && rd_req_ready[c]) -
            OPEN_W'(rd_data_valid[c] && rd_data_last[c]);
      end
    end

    a_rd_beat_open :
    assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid[c] |->
        (rd_beats_open[c] != '0) && (rd_reqs_open[c] != '0));

    a_rd_final_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_data_valid[c] && (rd_beats_open[c] == OPEN_W'(1))) |-> rd_data_last[c]);

    a_rd_words :
    assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid[c] |->
        (rd_req_words[c] != '0));
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr_client
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        wr_beats_open[c] <= '0;
      end else begin
        wr_beats_open[c] <= wr_beats_open[c] +
            ((wr_req_valid[c] && wr_req_ready[c]) ? OPEN_W'(wr_req_beats[c]) : '0) -
            OPEN_W'(wr_data_valid[c] && wr_data_ready[c]);
      end
    end

    a_wr_ready_open :
    assert property (@(posedge clk) disable iff (!rst_n) wr_data_ready[c] |->
        (wr_beats_open[c] != '0));

    a_wr_last :
    assert property (@(posedge clk) disable iff (!rst_n) (wr_data_valid[c] && wr_data_ready[c]) |->
        (wr_data_last[c] == (wr_beats_open[c] == OPEN_W'(1))));

    a_wr_beats :
    assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid[c] |->
        (wr_req_beats[c] != '0));
  end

  // The ring beat has its own holding register, so only job clients share the collector
  a_wr_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_data_ready[WR_RING-1:0]));

  // Ring clients. sn_cmd keeps every ring transfer clear of a flush: none is
  // taken in the flush cycle and none is open when the flush rises, apart
  // from the last beat or response report that closes it in that cycle.
  logic [OPEN_W-1:0] ring_wr_open;
  logic ring_rd_closing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_wr_open <= '0;
    end else begin
      ring_wr_open <= ring_wr_open + OPEN_W'(wr_req_valid[WR_RING] && wr_req_ready[WR_RING]) -
          OPEN_W'(wr_ring_resp);
    end
  end

  assign ring_rd_closing = rd_data_valid[RD_RING] && rd_data_last[RD_RING];

  a_ring_rd_no_flush_take :
  assert property (@(posedge clk) disable iff (!rst_n) flush |->
      !(rd_req_valid[RD_RING] && rd_req_ready[RD_RING]));

  a_ring_wr_no_flush_take :
  assert property (@(posedge clk) disable iff (!rst_n) flush |->
      !(wr_req_valid[WR_RING] && wr_req_ready[WR_RING]));

  a_ring_rd_clear_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |->
      (rd_reqs_open[RD_RING] == OPEN_W'(ring_rd_closing)));

  a_ring_wr_clear_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |->
      (ring_wr_open == OPEN_W'(wr_ring_resp)));

  // The holding register takes a status write of exactly one beat
  a_ring_wr_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid[WR_RING] |->
      (wr_req_beats[WR_RING] == DMA_BEATS_W'(1)));

  // Errors of the two kinds stay apart, and every ring error comes out
  a_ring_err_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_err && rd_ring_err) &&
      !(wr_err && wr_ring_err));

  a_ring_err_out :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_ring_err || wr_ring_err) |=> ring_err_q);

  a_ring_err_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_ring_err && wr_ring_err && ring_hold_valid));

  c_ring_err_hold :
  cover property (@(posedge clk) disable iff (!rst_n) rd_ring_err && wr_ring_err);

  // Job errors leave with their own code, address and source. A write error
  // that meets a read error comes out after it, and one that meets both a
  // read error and a held write error is dropped.
  typedef struct packed {
    code_e code;
    logic [ADDR_W-1:0] addr;
    src_e src;
  } report_t;

  report_t rd_report;
  report_t wr_report;
  report_t held_report;
  report_t due_report;
  logic held_valid;

  assign rd_report = '{code: rd_err_code, addr: rd_err_addr, src: rd_err_src};
  assign wr_report = '{code: wr_err_code, addr: wr_err_addr, src: wr_err_src};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (rd_err) begin
      due_report <= rd_report;
      if (wr_err && !held_valid) begin
        held_valid  <= 1'b1;
        held_report <= wr_report;
      end
    end else if (held_valid) begin
      due_report  <= held_report;
      held_valid  <= wr_err;
      held_report <= wr_report;
    end else if (wr_err) begin
      due_report <= wr_report;
    end
  end

  a_err_report :
  assert property (@(posedge clk) disable iff (!rst_n) err_q |->
      ({err_code_q, err_addr_q, err_src_q} == due_report));

  c_err_src_seq1 :
  cover property (@(posedge clk) disable iff (!rst_n) err_q && (err_src_q == SRC_SEQ1));

  // Error responses
  c_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      (m_axi_rvalid && m_axi_rready && (m_axi_rresp == 2'b11)) ||
      (m_axi_bvalid && m_axi_bready && (m_axi_bresp == 2'b11)));

  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      (m_axi_rvalid && m_axi_rready && (m_axi_rresp == 2'b10)) ||
      (m_axi_bvalid && m_axi_bready && (m_axi_bresp == 2'b10)));

endmodule

bind sn_dma sn_dma_chk u_sn_dma_chk (.*);
