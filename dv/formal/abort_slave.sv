// AXI4 slave for the abort proof, with every answer inside a fixed wait
module abort_slave #(
    parameter int READY_WAIT = 2,
    parameter int RESP_WAIT  = 3
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the slave
    input logic ar_ready_choice,
    input logic aw_ready_choice,
    input logic w_ready_choice,
    input logic r_choice,
    input logic b_choice,
    input logic [1:0] r_resp_choice,
    input logic [127:0] r_data_choice,
    input logic [1:0] b_resp_choice,

    input logic m_axi_arvalid,
    input logic [7:0] m_axi_arlen,
    output logic m_axi_arready,
    output logic m_axi_rvalid,
    output logic [127:0] m_axi_rdata,
    output logic [1:0] m_axi_rresp,
    output logic m_axi_rlast,
    input logic m_axi_rready,

    input logic m_axi_awvalid,
    output logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wlast,
    output logic m_axi_wready,
    output logic m_axi_bvalid,
    output logic [1:0] m_axi_bresp,
    input logic m_axi_bready,

    output logic [3:0] read_beat,
    output logic [5:0] reads_open,
    output logic [5:0] writes_open
);

  localparam int SLOTS = 16;
  localparam int WAIT_W = 3;

  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;

  logic [WAIT_W-1:0] ar_wait;
  logic [WAIT_W-1:0] aw_wait;
  logic [WAIT_W-1:0] w_wait;
  logic [WAIT_W-1:0] r_wait;
  logic [WAIT_W-1:0] b_wait;

  logic [3:0] read_len[SLOTS];
  logic [3:0] read_head;
  logic [3:0] read_tail;
  logic [5:0] resp_owed;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;

  // Readies within READY_WAIT cycles of a valid
  assign m_axi_arready = ar_ready_choice || (ar_wait == WAIT_W'(READY_WAIT));
  assign m_axi_awready = aw_ready_choice || (aw_wait == WAIT_W'(READY_WAIT));
  assign m_axi_wready = w_ready_choice || (w_wait == WAIT_W'(READY_WAIT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= '0;
      aw_wait <= '0;
      w_wait  <= '0;
    end else begin
      ar_wait <= (m_axi_arvalid && !m_axi_arready) ? ar_wait + 1'b1 : '0;
      aw_wait <= (m_axi_awvalid && !m_axi_awready) ? aw_wait + 1'b1 : '0;
      w_wait  <= (m_axi_wvalid && !m_axi_wready) ? w_wait + 1'b1 : '0;
    end
  end

  // Read bursts in order, each beat within RESP_WAIT cycles of being owed
  assign m_axi_rvalid = (reads_open != '0) && (r_choice || (r_wait == WAIT_W'(RESP_WAIT)));
  assign m_axi_rlast  = (read_beat == read_len[read_head]);
  assign m_axi_rdata  = r_data_choice;
  assign m_axi_rresp  = r_resp_choice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_head <= '0;
      read_tail <= '0;
      read_beat <= '0;
      reads_open <= '0;
      r_wait <= '0;
    end else begin
      if (ar_take) begin
        read_tail <= read_tail + 1'b1;
      end
      if (r_take) begin
        read_beat <= m_axi_rlast ? '0 : read_beat + 1'b1;
        if (m_axi_rlast) begin
          read_head <= read_head + 1'b1;
        end
      end
      reads_open <= reads_open + 6'(ar_take) - 6'(r_take && m_axi_rlast);
      r_wait <= ((reads_open != '0) && !r_take) ? r_wait + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      read_len[read_tail] <= m_axi_arlen[3:0];
    end
  end

  // Write responses in order, each within RESP_WAIT cycles of its last beat
  assign m_axi_bvalid = (resp_owed != '0) && (b_choice || (b_wait == WAIT_W'(RESP_WAIT)));
  assign m_axi_bresp  = b_resp_choice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_owed <= '0;
      writes_open <= '0;
      b_wait <= '0;
    end else begin
      resp_owed <= resp_owed + 6'(w_take && m_axi_wlast) - 6'(b_take);
      writes_open <= writes_open + 6'(aw_take) - 6'(b_take);
      b_wait <= ((resp_owed != '0) && !b_take) ? b_wait + 1'b1 : '0;
    end
  end

endmodule
