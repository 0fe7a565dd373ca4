// Stand-in for sn_top, used with TB_STUB to check the testbench itself

module tb_stub_engine #(
    parameter int C_CAP = 256,
    parameter int H_CAP = 16,
    parameter int F_CAP = 1376,
    parameter int P_ROPE_CAP = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic [  3:0] m_axi_awid,
    output logic [ 31:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 31:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    output logic irq
);

  typedef enum logic [3:0] {
    IDLE,
    DESC_AR,
    DESC_R,
    COPY_AR,
    COPY_R,
    COPY_AW,
    COPY_W,
    TOKEN_AW,
    TOKEN_W,
    STATUS_AW,
    STATUS_W,
    WAIT_B,
    FINISH
  } state_t;

  localparam int RINGS = 2;

  state_t state;
  state_t after_b;
  logic ready_q;
  logic rready_q;
  logic bready_q;
  logic [47:0] cycles;
  logic [RINGS-1:0] enable;
  logic [RINGS-1:0] layer_switch;
  logic [31:0] ring_base[RINGS];
  logic [15:0] ring_size[RINGS];
  logic [15:0] ring_tail[RINGS];
  logic [15:0] ring_head[RINGS];
  logic [RINGS-1:0] ready;
  logic next_ring;
  logic ring;
  logic [3:0] irq_status;
  logic [3:0] irq_enable;
  logic [31:0] image;
  logic [31:0] tokens;
  logic [31:0] logits;
  logic [127:0] buffer[16];
  logic [4:0] beat;
  logic [1:0] code_error;

  // registers

  logic access;
  logic mapped;
  logic ring_page;

  assign access = psel && penable && pready;

  // ring 1 repeats CTRL to RING_HEAD 0x80 higher
  assign ring_page = paddr[7];

  // the readies are gated by rst_n, as in the engine
  assign pready = ready_q && rst_n;
  assign m_axi_rready = rready_q && rst_n;
  assign m_axi_bready = bready_q && rst_n;

  always_comb begin
    mapped = 1'b1;
    case (paddr[11:2])
      10'h000: prdata = 32'h534E5055;
      10'h001: prdata = 32'h00010002;
      10'h002, 10'h022: prdata = {28'h0, layer_switch[ring_page], 2'b00, enable[ring_page]};
      10'h003, 10'h023:
      prdata = {
        30'h0, ring_head[ring_page] != ring_tail[ring_page], state != IDLE && ring == ring_page
      };
      10'h004, 10'h024: prdata = ring_base[ring_page];
      10'h005, 10'h025: prdata = {16'h0, ring_size[ring_page]};
      10'h006, 10'h026: prdata = {16'h0, ring_tail[ring_page]};
      10'h007, 10'h027: prdata = {16'h0, ring_head[ring_page]};
      10'h008: prdata = {28'h0, irq_status};
      10'h009: prdata = {28'h0, irq_enable};
      10'h010: prdata = cycles[31:0];
      10'h011: prdata = {16'h0, cycles[47:32]};
      default: begin
        prdata = 32'h0;
        mapped = 1'b0;
      end
    endcase
    pslverr = access && (!mapped || (pwrite && pstrb != 4'hF));
  end

  assign irq = |(irq_status & irq_enable);

  for (genvar r = 0; r < RINGS; r++) begin : g_ready
    assign ready[r] = enable[r] && ring_head[r] != ring_tail[r];
  end
  assign next_ring = ready[1] && (!ready[0] || !ring);

  // Per slot we read the descriptor, copy 256 bytes from IMAGE to LOGITS,
  // write token 1 as BEEF with partial strobes and post an OK status block.
  // Slots run one at a time, and when both rings are ready the ring that ran
  // last waits.

  assign m_axi_arid = 4'd0;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_awid = 4'd0;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      state <= IDLE;
      after_b <= IDLE;
      enable <= '0;
      layer_switch <= '0;
      ring_base <= '{default: '0};
      ring_size <= '{default: '0};
      ring_tail <= '{default: '0};
      ring_head <= '{default: '0};
      ring <= 1'b0;
      irq_status <= '0;
      irq_enable <= '0;
      cycles <= '0;
      beat <= '0;
      code_error <= '0;
      m_axi_arvalid <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid <= 1'b0;
      rready_q <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (state != IDLE) cycles <= cycles + 1;

      if (access && pwrite && !pslverr) begin
        case (paddr[11:2])
          10'h002, 10'h022: begin
            enable[ring_page] <= pwdata[0] && !pwdata[1];
            layer_switch[ring_page] <= pwdata[3];
            if (pwdata[2] && !ring_page) cycles <= '0;
          end
          10'h004, 10'h024: if (!enable[ring_page]) ring_base[ring_page] <= {pwdata[31:6], 6'h0};
          10'h005, 10'h025: if (!enable[ring_page]) ring_size[ring_page] <= pwdata[15:0];
          10'h006, 10'h026: ring_tail[ring_page] <= pwdata[15:0];
          10'h008: irq_status <= irq_status & ~pwdata[3:0];
          10'h009: irq_enable <= pwdata[3:0];
          default: ;
        endcase
      end

      case (state)
        IDLE:
        if (ready != '0) begin
          ring <= next_ring;
          m_axi_araddr <= ring_base[next_ring] + 32'(ring_head[next_ring]) * 64;
          m_axi_arlen <= 8'd3;
          m_axi_arvalid <= 1'b1;
          code_error <= '0;
          state <= DESC_AR;
        end
        DESC_AR:
        if (m_axi_arready) begin
          m_axi_arvalid <= 1'b0;
          rready_q <= 1'b1;
          beat <= '0;
          state <= DESC_R;
        end
        DESC_R:
        if (m_axi_rvalid) begin
          if (m_axi_rresp != 2'b00) code_error <= m_axi_rresp;
          if (beat == 5'd1) begin
            image  <= m_axi_rdata[63:32];
            tokens <= m_axi_rdata[95:64];
            logits <= m_axi_rdata[127:96];
          end
          beat <= beat + 1;
          if (m_axi_rlast) begin
            rready_q <= 1'b0;
            state <= COPY_AR;
          end
        end
        COPY_AR:
        if (!m_axi_arvalid) begin
          m_axi_araddr  <= image;
          m_axi_arlen   <= 8'd15;
          m_axi_arvalid <= 1'b1;
        end else if (m_axi_arready) begin
          m_axi_arvalid <= 1'b0;
          rready_q <= 1'b1;
          beat <= '0;
          state <= COPY_R;
        end
        COPY_R:
        if (m_axi_rvalid) begin
          if (m_axi_rresp != 2'b00) code_error <= m_axi_rresp;
          buffer[beat[3:0]] <= m_axi_rdata;
          beat <= beat + 1;
          if (m_axi_rlast) begin
            rready_q <= 1'b0;
            state <= COPY_AW;
          end
        end
        COPY_AW:
        if (!m_axi_awvalid) begin
          m_axi_awaddr  <= logits;
          m_axi_awlen   <= 8'd15;
          m_axi_awvalid <= 1'b1;
        end else if (m_axi_awready) begin
          m_axi_awvalid <= 1'b0;
          m_axi_wdata <= buffer[0];
          m_axi_wstrb <= '1;
          m_axi_wlast <= 1'b0;
          m_axi_wvalid <= 1'b1;
          beat <= 5'd1;
          state <= COPY_W;
        end
        COPY_W:
        if (m_axi_wready) begin
          if (m_axi_wlast) begin
            m_axi_wvalid <= 1'b0;
            bready_q <= 1'b1;
            after_b <= TOKEN_AW;
            state <= WAIT_B;
          end else begin
            m_axi_wdata <= buffer[beat[3:0]];
            m_axi_wlast <= beat == 5'd15;
            beat <= beat + 1;
          end
        end
        TOKEN_AW:
        if (!m_axi_awvalid) begin
          m_axi_awaddr  <= tokens;
          m_axi_awlen   <= 8'd0;
          m_axi_awvalid <= 1'b1;
        end else if (m_axi_awready) begin
          m_axi_awvalid <= 1'b0;
          m_axi_wdata <= {96'h0, 16'hBEEF, 16'h0};
          m_axi_wstrb <= 16'h000C;
          m_axi_wlast <= 1'b1;
          m_axi_wvalid <= 1'b1;
          state <= TOKEN_W;
        end
        TOKEN_W:
        if (m_axi_wready) begin
          m_axi_wvalid <= 1'b0;
          bready_q <= 1'b1;
          after_b <= STATUS_AW;
          state <= WAIT_B;
        end
        STATUS_AW:
        if (!m_axi_awvalid) begin
          m_axi_awaddr  <= ring_base[ring] + 32'(ring_head[ring]) * 64 + 48;
          m_axi_awlen   <= 8'd0;
          m_axi_awvalid <= 1'b1;
        end else if (m_axi_awready) begin
          m_axi_awvalid <= 1'b0;
          m_axi_wdata <= {32'h0, 32'h0, 32'h1, 32'(code_error == 2'b00 ? 1 : 3 + code_error)};
          m_axi_wstrb <= '1;
          m_axi_wlast <= 1'b1;
          m_axi_wvalid <= 1'b1;
          state <= STATUS_W;
        end
        STATUS_W:
        if (m_axi_wready) begin
          m_axi_wvalid <= 1'b0;
          bready_q <= 1'b1;
          after_b <= FINISH;
          state <= WAIT_B;
        end
        WAIT_B:
        if (m_axi_bvalid) begin
          bready_q <= 1'b0;
          state <= after_b;
        end
        FINISH: begin
          ring_head[ring] <= ring_head[ring] + 1 == ring_size[ring] ? 16'h0 : ring_head[ring] + 1;
          irq_status[2*ring+:2] <= irq_status[2*ring+:2] | (code_error == 2'b00 ? 2'b01 : 2'b10);
          state <= IDLE;
        end
        default: state <= IDLE;
      endcase
    end
  end

endmodule
