// Formal top: an abort drains sn_cmd and sn_dma and completes in time
module abort_formal
  import sn_pkg::*;
#(
    parameter int C_CAP = 4,
    parameter int H_CAP = 1,
    parameter int F_CAP = 16,
    parameter int P_ROPE_CAP = 4,
    parameter int READY_WAIT = 0,
    parameter int RESP_WAIT = 0,
    parameter int READ_WORDS_MAX = 8,
    parameter int WRITE_BEATS_MAX = 2,
    parameter int ABORT_LIMIT = 19,
    parameter int LOOP_PHASE = 0,
    parameter int DONE_WAIT = 0
) (
    input logic clk,
    input logic rst_n,

    // Ring registers
    input logic ring_enable,
    input logic [ADDR_W-1:6] ring_base,
    input logic [15:0] ring_head,
    input logic [15:0] ring_tail,
    input logic ring_abort,

    // Slave choices
    input logic ar_ready_choice,
    input logic aw_ready_choice,
    input logic w_ready_choice,
    input logic r_choice,
    input logic b_choice,
    input logic [1:0] r_resp_choice,
    input logic [127:0] r_data_choice,
    input logic [1:0] b_resp_choice,

    // Unit choices, index 0 wld, 1 tmx, 2 nrm, 3 att, 4 head, 5 spm
    input logic [5:0] ready_choice,
    input logic [5:0] done_choice,
    input logic [5:0][31:0] done_data_choice,
    input logic [5:0] fault_choice,
    input logic [5:0][7:0] fault_code_choice,
    input logic [5:0][31:0] fault_data_choice,
    input logic sink_kv_choice,
    input logic sink_ffn_choice,

    // Bus clients of the units, index 0 wld, 1 head, 2 spm for reads and
    // 0 head, 1 spm for writes
    input logic [2:0] rd_valid_choice,
    input logic [2:0][ADDR_W-1:0] rd_addr_choice,
    input logic [2:0][DMA_WORDS_W-1:0] rd_words_choice,
    input logic [1:0] wr_valid_choice,
    input logic [1:0][ADDR_W-1:0] wr_addr_choice,
    input logic [1:0][DMA_BEATS_W-1:0] wr_beats_choice,
    input logic [1:0] wr_data_valid_choice
);

  localparam int STATUS_OFFSET = 48;
  localparam int AGE_W = 8;
  // Job loop phase of the abort, 0 for none
  localparam int PHASE_NONE = 0;
  localparam int PHASE_MATMUL = 1;
  localparam int PHASE_ATTEND = 2;
  localparam int PHASE_SPILL = 3;
  localparam int PHASE_FILL = 4;
  localparam int PHASE_LOGITS = 5;
  localparam bit IN_LOOP = (LOOP_PHASE != PHASE_NONE);
  localparam bit LOOP_KV = (LOOP_PHASE == PHASE_SPILL) || (LOOP_PHASE == PHASE_FILL);
  localparam int LOOP_COUNT = (LOOP_PHASE == PHASE_FILL) ? 2 : 1;

  // We force bit 12 of every unit write address in the loop tasks, which keeps
  // unit writes off the status block of the ring slot at 0. An assumption to
  // the same end slowed these tasks down badly.
  localparam logic [ADDR_W-1:0] WRITE_FLOOR = IN_LOOP ? ADDR_W'(32'h0000_1000) : '0;

  sn_ring_if ring ();
  sn_ring_if ring1 ();
  sn_perf_if perf ();
  sn_job_if job_bus ();
  sn_dma_ctl_if dma_ctl ();
  sn_op_if op_wld ();
  sn_op_if op_tmx ();
  sn_op_if op_nrm ();
  sn_op_if op_att ();
  sn_op_if op_head ();
  sn_op_if op_spm ();
  sn_sink_if sink_ffn ();
  sn_sink_if sink_kv ();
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
  logic [127:0] read_data;
  logic [5:0] unit_active;
  logic flush;
  logic desc_done;
  logic spm_fill_held;
  logic head_logits_held;
  logic spm_reads;
  logic spm_writes;

  // Design under proof
  sn_cmd #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP),
      .P_ROPE_CAP(P_ROPE_CAP)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .ring0(ring.cmd),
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
      .r_data_choice(read_data),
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

  // Every read returns a small descriptor, beat by beat, with a few free bits
  // in MODE, KV_EN, P and N. Token reads see the same words, so lanes above
  // the vocabulary give bad tokens.
  //
  // The job loop tasks fix a greedy job with P 1 and N 1 (N 2 for the fill,
  // which needs a cached decode step), KV_EN set only for the spill and the
  // fill. Reads after the descriptor return token 0 there, because a set
  // KV_EN bit would read as a bad token and end the job before its loop.
  always_comb begin
    read_data = '0;
    case (read_beat)
      4'd0: begin
        read_data[1:0] = IN_LOOP ? 2'(MODE_GREEDY) : r_data_choice[1:0];
        read_data[8] = IN_LOOP ? LOOP_KV : r_data_choice[8];
        read_data[39:32] = 8'd1;
        read_data[47:40] = 8'd1;
        read_data[63:48] = 16'd16;
        read_data[79:64] = 16'd64;
        read_data[95:80] = 16'd2;
        read_data[111:96] = 16'd2;
      end
      4'd1: begin
        read_data[1:0] = IN_LOOP ? 2'd1 : r_data_choice[17:16];
        read_data[17:16] = IN_LOOP ? 2'(LOOP_COUNT) : r_data_choice[19:18];
        read_data[63:32] = 32'h0000_1000;
        read_data[95:64] = 32'h0000_2000;
        read_data[127:96] = 32'h0000_3000;
      end
      default: begin
        read_data[31:0]  = 32'h0000_4000;
        read_data[63:32] = 32'h0000_5000;
      end
    endcase
    if (IN_LOOP && desc_done) begin
      read_data = '0;
    end
  end

  // Free units. The empty flags of wld and tmx follow their models and
  // matter only to a session switch.
  assign flush = job_bus.flush;
  assign job_bus.panels_empty = !unit_active[0];
  assign job_bus.tile_empty = !unit_active[1];

  abort_unit #(
      .DONE_WAIT(DONE_WAIT)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .op(op_wld.unit),
      .ready_choice(ready_choice[0]),
      .done_choice(done_choice[0]),
      .done_data_choice(done_data_choice[0]),
      .fault_choice(fault_choice[0]),
      .fault_code_choice(fault_code_choice[0]),
      .fault_data_choice(fault_data_choice[0]),
      .active(unit_active[0])
  );

  abort_unit #(
      .DONE_WAIT(DONE_WAIT)
  ) u_tmx (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .op(op_tmx.unit),
      .ready_choice(ready_choice[1]),
      .done_choice(done_choice[1]),
      .done_data_choice(done_data_choice[1]),
      .fault_choice(fault_choice[1]),
      .fault_code_choice(fault_code_choice[1]),
      .fault_data_choice(fault_data_choice[1]),
      .active(unit_active[1])
  );

  abort_unit #(
      .DONE_WAIT(DONE_WAIT)
  ) u_nrm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .op(op_nrm.unit),
      .ready_choice(ready_choice[2]),
      .done_choice(done_choice[2]),
      .done_data_choice(done_data_choice[2]),
      .fault_choice(fault_choice[2]),
      .fault_code_choice(fault_code_choice[2]),
      .fault_data_choice(fault_data_choice[2]),
      .active(unit_active[2])
  );

  abort_unit #(
      .DONE_WAIT(DONE_WAIT)
  ) u_att (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .op(op_att.unit),
      .ready_choice(ready_choice[3]),
      .done_choice(done_choice[3]),
      .done_data_choice(done_data_choice[3]),
      .fault_choice(fault_choice[3]),
      .fault_code_choice(fault_code_choice[3]),
      .fault_data_choice(fault_data_choice[3]),
      .active(unit_active[3])
  );

  abort_unit #(
      .DONE_WAIT(DONE_WAIT)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .op(op_head.unit),
      .ready_choice(ready_choice[4]),
      .done_choice(done_choice[4]),
      .done_data_choice(done_data_choice[4]),
      .fault_choice(fault_choice[4]),
      .fault_code_choice(fault_code_choice[4]),
      .fault_data_choice(fault_data_choice[4]),
      .active(unit_active[4])
  );

  abort_unit #(
      .DONE_WAIT(DONE_WAIT)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .op(op_spm.unit),
      .ready_choice(ready_choice[5]),
      .done_choice(done_choice[5]),
      .done_data_choice(done_data_choice[5]),
      .fault_choice(fault_choice[5]),
      .fault_code_choice(fault_code_choice[5]),
      .fault_data_choice(fault_data_choice[5]),
      .active(unit_active[5])
  );

  // Epilogue sinks, one last_done per matmul they receive
  logic tmx_take;
  logic tmx_to_kv;
  logic [3:0] kv_pending;
  logic [3:0] ffn_pending;

  assign tmx_take = op_tmx.valid && op_tmx.ready;
  assign tmx_to_kv = (op_tmx.op.matrix == MAT_K) || (op_tmx.op.matrix == MAT_V);
  assign sink_kv.last_done = sink_kv_choice && (kv_pending != '0);
  assign sink_ffn.last_done = sink_ffn_choice && (ffn_pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      kv_pending  <= '0;
      ffn_pending <= '0;
    end else begin
      kv_pending  <= kv_pending + 4'(tmx_take && tmx_to_kv) - 4'(sink_kv.last_done);
      ffn_pending <= ffn_pending + 4'(tmx_take && !tmx_to_kv) - 4'(sink_ffn.last_done);
    end
  end

  // Unit bus clients drive only while their unit holds an operation. In the
  // loop tasks spm reads only for a fill and writes only for a spill, as
  // sn_spm_spill does.
  assign spm_reads = unit_active[5] && (!IN_LOOP || spm_fill_held);
  assign spm_writes = unit_active[5] && (!IN_LOOP || !spm_fill_held);

  assign rd_wld.req_valid = rd_valid_choice[0] && unit_active[0];
  assign rd_wld.req_addr = rd_addr_choice[0];
  assign rd_wld.req_words = rd_words_choice[0];
  assign rd_head.req_valid = rd_valid_choice[1] && unit_active[4];
  assign rd_head.req_addr = rd_addr_choice[1];
  assign rd_head.req_words = rd_words_choice[1];
  assign rd_spm.req_valid = rd_valid_choice[2] && spm_reads;
  assign rd_spm.req_addr = rd_addr_choice[2];
  assign rd_spm.req_words = rd_words_choice[2];

  assign wr_head.req_valid = wr_valid_choice[0] && unit_active[4];
  assign wr_head.req_addr = wr_addr_choice[0] | WRITE_FLOOR;
  assign wr_head.req_beats = wr_beats_choice[0];
  assign wr_head.data_valid = wr_data_valid_choice[0] && unit_active[4];
  assign wr_head.data = '0;
  assign wr_head.strb = '1;
  assign wr_head.data_last = 1'b0;
  assign wr_spm.req_valid = wr_valid_choice[1] && spm_writes;
  assign wr_spm.req_addr = wr_addr_choice[1] | WRITE_FLOOR;
  assign wr_spm.req_beats = wr_beats_choice[1];
  assign wr_spm.data_valid = wr_data_valid_choice[1] && spm_writes;
  assign wr_spm.data = '0;
  assign wr_spm.strb = '1;
  assign wr_spm.data_last = 1'b0;

  // Ring registers as sn_csr keeps them
  assign ring.enable = ring_enable;
  assign ring.layer_switch = 1'b0;
  assign ring.base = ring_base;
  assign ring.size = '0;
  assign ring.head = ring_head;
  assign ring.tail = ring_tail;
  assign ring.abort = ring_abort;

  // Ring 1 stays disabled, so ring 0 holds the units for every job
  assign ring1.enable = 1'b0;
  assign ring1.layer_switch = 1'b0;
  assign ring1.base = '0;
  assign ring1.size = '0;
  assign ring1.head = '0;
  assign ring1.tail = '0;
  assign ring1.abort = 1'b0;

  // Reset in the first cycle only, the ring base fixed and the head held
  // while a job runs
  logic started = 1'b0;
  logic busy_q;
  logic [ADDR_W-1:6] ring_base_q;
  logic [15:0] ring_head_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    busy_q <= ring.busy;
    ring_base_q <= ring_base;
    ring_head_q <= ring_head;
  end

  assume property (@(posedge clk) rst_n == started);

  // Aborts before the last beat of the fetch are left to the fetch task, which
  // runs with slave waits and a later limit. The fetch of a batched job with
  // an aligned SEQ1 ends with the last beat of its sequence block.
  logic fetch_first;
  logic fetch_batched;
  logic block_due;

  always_ff @(posedge clk) begin
    if (!rst_n || !ring.busy) begin
      desc_done <= 1'b0;
      fetch_first <= 1'b1;
      fetch_batched <= 1'b0;
      block_due <= 1'b0;
    end else if (rd_ring.data_valid) begin
      fetch_first <= 1'b0;
      if (fetch_first) begin
        fetch_batched <= (rd_ring.data[7:0] == 8'(MODE_BATCH_GREEDY)) ||
            (rd_ring.data[7:0] == 8'(MODE_BATCH_SAMPLED));
      end
      if (rd_ring.data_last) begin
        if (!block_due && fetch_batched && rd_ring.data[99:96] == '0) block_due <= 1'b1;
        else desc_done <= 1'b1;
      end
    end
  end

`ifndef ABORT_IN_FETCH
  assume property (@(posedge clk) !(ring_abort && ring.busy && !desc_done));
`endif
  assume property (@(posedge clk) !started || ring_base == ring_base_q);
  assume property (@(posedge clk) !(ring.busy && busy_q) || ring_head == ring_head_q);

  // Short client requests keep the bus traffic inside the depth of the proof
  for (genvar client = 0; client < 3; client++) begin : g_read_size
    assume property (@(posedge clk) rd_words_choice[client] inside {[1 : READ_WORDS_MAX]});
  end
  for (genvar client = 0; client < 2; client++) begin : g_write_size
    assume property (@(posedge clk) wr_beats_choice[client] inside {[1 : WRITE_BEATS_MAX]});
  end

  // Abort age, status write and drain
  logic [ADDR_W-1:0] status_addr;
  logic aw_take;
  logic status_sent;
  logic abort_open;
  logic [AGE_W-1:0] abort_age;

  assign status_addr = {ring_base + (ADDR_W - 6)'(ring_head), 6'(STATUS_OFFSET)};
  assign aw_take = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk) begin
    if (!rst_n || ring.complete) begin
      status_sent <= 1'b0;
    end else if (ring.busy && aw_take && m_axi_awaddr == status_addr && m_axi_awlen == '0) begin
      status_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ring.complete) begin
      abort_open <= 1'b0;
      abort_age  <= '0;
    end else if (ring.abort && ring.busy && !abort_open) begin
      abort_open <= 1'b1;
      abort_age  <= AGE_W'(1);
    end else if (abort_open && abort_age != '1) begin
      abort_age <= abort_age + 1'b1;
    end
  end

  a_abort_in_time :
  assert property (@(posedge clk) !started || !abort_open || abort_age < AGE_W'(ABORT_LIMIT));
  a_abort_drained :
  assert property (@(posedge clk) !started || !(abort_open && ring.complete) ||
      (reads_open == '0 && writes_open == '0 && status_sent));
  a_abort_status_last :
  assert property (@(posedge clk) !started || !(abort_open && status_sent) || !aw_take);

  c_abort_done :
  cover property (@(posedge clk) started && abort_open && ring.complete);

  // Job loop phases. sn_spm takes spills and fills and head takes embeds and
  // logits rows, so we note the kind of each operation they take.
  logic phase_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spm_fill_held <= 1'b0;
      head_logits_held <= 1'b0;
    end else begin
      if (op_spm.valid && op_spm.ready) spm_fill_held <= (op_spm.op.kind == OP_FILL);
      if (op_head.valid && op_head.ready) head_logits_held <= (op_head.op.kind == OP_HEAD);
    end
  end

  always_comb begin
    case (LOOP_PHASE)
      PHASE_MATMUL: phase_open = unit_active[1];
      PHASE_ATTEND: phase_open = unit_active[3];
      PHASE_SPILL: phase_open = unit_active[5] && !spm_fill_held;
      PHASE_FILL: phase_open = unit_active[5] && spm_fill_held;
      PHASE_LOGITS: phase_open = unit_active[4] && head_logits_held;
      default: phase_open = 1'b0;
    endcase
  end

  // The loop tasks run one job from reset with every unit ready, done in the
  // cycle after its take and quiet on the bus, until the phase first opens.
  // From then on the units and sinks are free again, with every done at most
  // DONE_WAIT cycles late. Without this the proof does not reach the loop.
  logic phase_seen;
  logic opening;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_seen <= 1'b0;
    end else if (phase_open) begin
      phase_seen <= 1'b1;
    end
  end

  assign opening = !phase_seen && !phase_open;

  if (IN_LOOP) begin : g_loop
    assume property (@(posedge clk) !ring_abort || (ring.busy && phase_open));
    assume property (@(posedge clk) fault_choice == '0);
    assume property (@(posedge clk) r_resp_choice == '0 && b_resp_choice == '0);
    assume property (@(posedge clk) ring_enable && ring_base == '0);
    assume property (@(posedge clk) ring_head == '0 && ring_tail == 16'd1);
    assume property (@(posedge clk) !opening || (ready_choice == '1 && done_choice == '1));
    assume property (@(posedge clk) !opening || (sink_kv_choice && sink_ffn_choice));
    assume property (@(posedge clk) !opening || (rd_valid_choice == '0 && wr_valid_choice == '0));

    c_abort_in_phase :
    cover property (@(posedge clk) started && ring_abort && !abort_open);
  end

endmodule
