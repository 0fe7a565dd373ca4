// Sarria-NPU top level. The twelve units meet here through their interfaces;
// only the APB slave, the AXI4 master, the interrupt, clock and reset leave
// the block. The capacity parameters size the scratchpads and tables and
// bound the shapes a descriptor may ask for.
module sn_top #(
    parameter int C_CAP = sn_pkg::C_MAX,
    parameter int H_CAP = sn_pkg::H_MAX,
    parameter int F_CAP = sn_pkg::F_MAX,
    parameter int P_ROPE_CAP = sn_pkg::P_ROPE_MAX
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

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

    output logic irq
);

  // Control, one ring interface per ring
  sn_ring_if ring0 ();
  sn_ring_if ring1 ();
  sn_perf_if perf ();
  sn_job_if job_bus ();
  sn_dma_ctl_if dma_ctl ();

  // Operations
  sn_op_if op_wld ();
  sn_op_if op_tmx ();
  sn_op_if op_nrm ();
  sn_op_if op_att ();
  sn_op_if op_head ();
  sn_op_if op_spm ();
  sn_sink_if sink_ffn ();
  sn_sink_if sink_kv ();

  // Bus clients
  sn_dma_rd_if rd_cmd ();
  sn_dma_rd_if rd_wld ();
  sn_dma_rd_if rd_head ();
  sn_dma_rd_if rd_spm ();
  sn_dma_rd_if rd_ring ();
  sn_dma_wr_if wr_cmd ();
  sn_dma_wr_if wr_head ();
  sn_dma_wr_if wr_spm ();
  sn_dma_wr_if wr_ring ();

  // Matmul path
  sn_tbl_if tbl ();
  sn_tile_if tile ();
  sn_epi_if epi_acc ();
  sn_epi_if epi_scaled ();
  sn_epi_if epi_rotated ();
  sn_epi_if epi_out ();
  sn_kv_wr_if kv_wr ();

  // Vector path and scratchpad
  sn_vdiv_if vdiv_nrm ();
  sn_vdiv_if vdiv_att ();
  sn_vec_rd_if vec_rd_nrm ();
  sn_vec_rd_if vec_rd_att ();
  sn_vec_rd_if vec_rd_ffn ();
  sn_vec_wr_if vec_wr_nrm ();
  sn_vec_wr_if vec_wr_att ();
  sn_vec_wr_if vec_wr_ffn ();
  sn_vec_wr_if vec_wr_head ();
  sn_code_rd_if code_rd_tmx ();
  sn_code_rd_if code_rd_head ();
  sn_code_wr_if code_wr_nrm ();
  sn_kv_rd_if kv_rd ();

  sn_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ring0(ring0.csr),
      .ring1(ring1.csr),
      .perf(perf.csr)
  );

  sn_cmd #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP),
      .P_ROPE_CAP(P_ROPE_CAP)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .ring0(ring0.cmd),
      .ring1(ring1.cmd),
      .perf(perf.cmd),
      .job(job_bus.cmd),
      .dma_ctl(dma_ctl.cmd),
      .dma_rd(rd_cmd.client),
      .dma_wr(wr_cmd.client),
      .dma_rd_ring(rd_ring.client),
      .dma_wr_ring(wr_ring.client),
      .op_wld(op_wld.cmd),
      .op_tmx(op_tmx.cmd),
      .op_nrm(op_nrm.cmd),
      .op_att(op_att.cmd),
      .op_head(op_head.cmd),
      .op_spm(op_spm.cmd),
      .sink_ffn(sink_ffn.cmd),
      .sink_kv(sink_kv.cmd)
  );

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
      .m_axi_bid(m_axi_bid),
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
      .m_axi_rid(m_axi_rid),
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

  sn_wld #(
      .F_CAP(F_CAP)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.wld),
      .op(op_wld.unit),
      .dma_rd(rd_wld.client),
      .tile(tile.loader),
      .tbl(tbl.loader)
  );

  sn_tmx u_tmx (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.tmx),
      .op(op_tmx.unit),
      .tile(tile.array),
      .code_rd(code_rd_tmx.client),
      .epi(epi_acc.source),
      .perf(perf.tmx)
  );

  sn_rnd u_rnd (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .tbl(tbl.owner),
      .epi_in(epi_acc.sink),
      .epi_scaled(epi_scaled.source),
      .epi_rotated(epi_rotated.sink),
      .epi_out(epi_out.source),
      .kv_wr(kv_wr.source),
      .vdiv_nrm(vdiv_nrm.divider),
      .vdiv_att(vdiv_att.divider)
  );

  sn_rope #(
      .P_ROPE_CAP(P_ROPE_CAP)
  ) u_rope (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .tbl(tbl.owner),
      .epi_in(epi_scaled.sink),
      .epi_out(epi_rotated.source)
  );

  sn_ffn u_ffn (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .tbl(tbl.owner),
      .epi_in(epi_out.sink),
      .vec_rd(vec_rd_ffn.client),
      .vec_wr(vec_wr_ffn.client),
      .sink(sink_ffn.sink)
  );

  sn_nrm #(
      .H_CAP(H_CAP)
  ) u_nrm (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .op(op_nrm.unit),
      .tbl(tbl.owner),
      .vec_rd(vec_rd_nrm.client),
      .vec_wr(vec_wr_nrm.client),
      .code_wr(code_wr_nrm.client),
      .vdiv(vdiv_nrm.client)
  );

  sn_att #(
      .C_CAP(C_CAP)
  ) u_att (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .op(op_att.unit),
      .tbl(tbl.owner),
      .vec_rd(vec_rd_att.client),
      .vec_wr(vec_wr_att.client),
      .kv_rd(kv_rd.client),
      .vdiv(vdiv_att.client)
  );

  sn_head u_head (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .op(op_head.unit),
      .tbl(tbl.owner),
      .dma_rd(rd_head.client),
      .dma_wr(wr_head.client),
      .vec_wr(vec_wr_head.client),
      .code_rd(code_rd_head.client)
  );

  sn_spm #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.unit),
      .op(op_spm.unit),
      .vec_rd_nrm(vec_rd_nrm.spm),
      .vec_rd_att(vec_rd_att.spm),
      .vec_rd_ffn(vec_rd_ffn.spm),
      .vec_wr_nrm(vec_wr_nrm.spm),
      .vec_wr_att(vec_wr_att.spm),
      .vec_wr_ffn(vec_wr_ffn.spm),
      .vec_wr_head(vec_wr_head.spm),
      .code_rd_tmx(code_rd_tmx.spm),
      .code_rd_head(code_rd_head.spm),
      .code_wr_nrm(code_wr_nrm.spm),
      .kv_wr(kv_wr.spm),
      .kv_rd(kv_rd.spm),
      .dma_rd(rd_spm.client),
      .dma_wr(wr_spm.client),
      .sink(sink_kv.sink)
  );

endmodule
