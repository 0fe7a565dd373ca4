// Formal top: both ring walkers with their fault collectors and the ring bus
// arbiter, wired as in sn_cmd, for the abort of a parked job
module sched_ring_formal
  import sn_pkg::*;
#(
    parameter  int C_CAP       = 4,
    parameter  int H_CAP       = 1,
    parameter  int F_CAP       = 16,
    parameter  int P_ROPE_CAP  = 4,
    parameter  int WAIT        = 2,
    parameter  int ABORT_LIMIT = 28,
    localparam int UNITS       = 6,
    localparam int AGE_W       = 7
) (
    input logic clk,
    input logic rst_n,

    // Ring registers
    input logic [RINGS-1:0] ring_enable,
    input logic [RINGS-1:0] ring_layer_switch,
    input logic [RINGS-1:0][ADDR_W-1:6] ring_base,
    input logic [RINGS-1:0][15:0] ring_head,
    input logic [RINGS-1:0][15:0] ring_tail,
    input logic [RINGS-1:0] ring_abort,

    // Bus choices
    input logic [3:0] ready_choice,
    input logic [BEAT_W-1:0] desc_choice,
    input logic [1:0] beat_choice,
    input logic resp_choice,
    input logic [RINGS-1:0] idle_choice,

    // Scheduler and job choices
    input logic [RINGS-1:0] own_next,
    input logic [RINGS-1:0] start_gnt,
    input logic [RINGS-1:0] job_done,
    input logic [RINGS-1:0][SEQ_W-1:0] generated,
    input logic [RINGS-1:0][SEQ_W-1:0] scored,
    input logic [RINGS-1:0] token_err,
    input logic [RINGS-1:0][UNITS-1:0] unit_fault,
    input logic [RINGS-1:0] wr_open_choice
);

  localparam logic [4:0] R_IDLE = 5'd0;
  localparam logic [4:0] R_RUN = 5'd8;
  localparam logic [4:0] R_DRAIN = 5'd9;

  // Walkers, collectors and the arbiter, as sn_cmd connects them
  logic [RINGS-1:0] own;
  logic [RINGS-1:0] busy;
  logic [RINGS-1:0] complete;
  logic [RINGS-1:0] bus_want;
  logic [RINGS-1:0] bus_gnt;
  logic [RINGS-1:0] bus_open;
  logic bus_block;
  logic ring_open;
  logic [RINGS-1:0] rd_valid;
  logic [RINGS-1:0][ADDR_W-1:0] rd_addr;
  logic [RINGS-1:0][DMA_WORDS_W-1:0] rd_words;
  logic [RINGS-1:0] wr_valid;
  logic [RINGS-1:0][ADDR_W-1:0] wr_addr;
  logic [RINGS-1:0][DMA_BEATS_W-1:0] wr_beats;
  logic [RINGS-1:0] wr_data_valid;
  logic [RINGS-1:0][BEAT_W-1:0] wr_data;
  logic [RINGS-1:0][BEAT_BYTES-1:0] wr_strb;
  logic [RINGS-1:0] wr_last;
  logic [RINGS-1:0] arm;
  logic [RINGS-1:0] arm_bus;
  logic [RINGS-1:0] clear;
  logic [RINGS-1:0] fetching;
  logic [RINGS-1:0][ADDR_W-1:0] slot_addr;
  logic [RINGS-1:0] fault;
  logic [RINGS-1:0] flush_pending;
  logic [RINGS-1:0] flush;
  logic [RINGS-1:0] code_open;
  code_e fault_code[RINGS];
  logic [RINGS-1:0][31:0] fault_detail;
  logic [RINGS-1:0] fault_ring_err;
  src_e fault_src[RINGS];
  logic [RINGS-1:0] start_req;
  logic [RINGS-1:0] release_units;
  logic [RINGS-1:0] job_start;
  logic [RINGS-1:0] wr_open;
  logic rd_idle;
  logic wr_idle;
  logic ring_wr_resp;

  sn_dma_rd_if rd_ring ();
  sn_dma_wr_if wr_ring ();

  assign bus_block = (flush_pending != '0) || (flush != '0);
  assign ring_open = bus_open != '0;

  sn_cmd_ring_arb u_ring_arb (
      .clk(clk),
      .rst_n(rst_n),
      .want(bus_want),
      .gnt(bus_gnt),
      .rd_valid(rd_valid),
      .rd_addr(rd_addr),
      .rd_words(rd_words),
      .wr_valid(wr_valid),
      .wr_addr(wr_addr),
      .wr_beats(wr_beats),
      .wr_data_valid(wr_data_valid),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_last(wr_last),
      .dma_rd(rd_ring.client),
      .dma_wr(wr_ring.client)
  );

  for (genvar s = 0; s < RINGS; s++) begin : g_ses
    sn_cmd_ring #(
        .C_CAP(C_CAP),
        .H_CAP(H_CAP),
        .F_CAP(F_CAP),
        .P_ROPE_CAP(P_ROPE_CAP)
    ) u_ring (
        .clk(clk),
        .rst_n(rst_n),
        .ring_enable(ring_enable[s]),
        .ring_layer_switch(ring_layer_switch[s]),
        .ring_base(ring_base[s]),
        .ring_head(ring_head[s]),
        .ring_tail(ring_tail[s]),
        .busy(busy[s]),
        .complete(complete[s]),
        .complete_code(),
        .complete_detail(),
        .complete_ring_err(),
        .bus_want(bus_want[s]),
        .bus_gnt(bus_gnt[s]),
        .bus_block(bus_block),
        .bus_open(bus_open[s]),
        .rd_req_valid(rd_valid[s]),
        .rd_req_ready(rd_ring.req_ready),
        .rd_req_addr(rd_addr[s]),
        .rd_req_words(rd_words[s]),
        .rd_data_valid(rd_ring.data_valid && bus_gnt[s]),
        .rd_data(rd_ring.data),
        .rd_data_last(rd_ring.data_last),
        .rd_data_err(rd_ring.data_err),
        .wr_req_valid(wr_valid[s]),
        .wr_req_ready(wr_ring.req_ready),
        .wr_req_addr(wr_addr[s]),
        .wr_req_beats(wr_beats[s]),
        .wr_data_valid(wr_data_valid[s]),
        .wr_data_ready(wr_ring.data_ready && bus_gnt[s]),
        .wr_data(wr_data[s]),
        .wr_strb(wr_strb[s]),
        .wr_data_last(wr_last[s]),
        .wr_resp(ring_wr_resp && bus_gnt[s]),
        .wr_resp_ok(1'b1),
        .dma_rd_idle(rd_idle),
        .dma_wr_idle(wr_idle),
        .arm(arm[s]),
        .arm_bus(arm_bus[s]),
        .clear(clear[s]),
        .fetching(fetching[s]),
        .slot_addr(slot_addr[s]),
        .fault(fault[s]),
        .flush_pending(flush_pending[s]),
        .code_open(code_open[s]),
        .fault_code(fault_code[s]),
        .fault_detail(fault_detail[s]),
        .fault_ring_err(fault_ring_err[s]),
        .fault_src(fault_src[s]),
        .mode(),
        .kv_en(),
        .layers(),
        .heads(),
        .ffn(),
        .vocab(),
        .window_cap(),
        .p_rope(),
        .prompt(),
        .count(),
        .image(),
        .tokens(),
        .logits(),
        .kv(),
        .random(),
        .layer_switch(),
        .save_addr(),
        .batched(),
        .prompt1(),
        .count1(),
        .tokens1(),
        .logits1(),
        .kv1(),
        .random1(),
        .start_req(start_req[s]),
        .start_gnt(start_gnt[s]),
        .own(own[s]),
        .release_units(release_units[s]),
        .job_start(job_start[s]),
        .job_done(job_done[s]),
        .generated(generated[s]),
        .generated1('0),
        .scored(scored[s])
    );

    sn_cmd_fault #(
        .UNITS(UNITS)
    ) u_fault (
        .clk(clk),
        .rst_n(rst_n),
        .arm(arm[s]),
        .arm_bus(arm_bus[s]),
        .clear(clear[s]),
        .owner(own_next[s]),
        .fetching(fetching[s]),
        .slot_addr(slot_addr[s]),
        .desc_err(1'b0),
        .ring_err(1'b0),
        .ring_err_code(CODE_NONE),
        .unit_fault(own[s] ? unit_fault[s] : '0),
        .unit_code('0),
        .unit_data('0),
        .dma_err(1'b0),
        .dma_err_code(CODE_NONE),
        .dma_err_addr('0),
        .dma_err_src(SRC_SHARED),
        .token_err(token_err[s]),
        .token_err_index('0),
        .token_err_seq(1'b0),
        .ring_abort(ring_abort[s]),
        .flush_hold(ring_open || wr_open[s]),
        .fault(fault[s]),
        .fault_code(fault_code[s]),
        .fault_detail(fault_detail[s]),
        .fault_ring_err(fault_ring_err[s]),
        .fault_src(fault_src[s]),
        .flush(flush[s]),
        .flush_pending(flush_pending[s]),
        .code_open(code_open[s])
    );
  end

  // Reset in the first cycle only
  logic started = 1'b0;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) checking <= 1'b1;
  end

  assume property (@(posedge clk) rst_n == started);

  // Ring registers: the base fixed, the head held while a job runs
  logic [RINGS-1:0] busy_q;
  logic [RINGS-1:0][ADDR_W-1:6] base_q;
  logic [RINGS-1:0][15:0] head_q;

  always_ff @(posedge clk) begin
    busy_q <= busy;
    base_q <= ring_base;
    head_q <= ring_head;
  end

  // Ownership follows the scheduler: one owner at a time, a job takes the
  // units only with its start grant or as a parked job, an owner keeps them
  // until its drain frees them, and a faulted job never takes them
  logic [RINGS-1:0] state_run;
  logic [RINGS-1:0] state_drain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own <= '0;
    end else begin
      own <= own_next;
    end
  end

  assume property (@(posedge clk) !(own_next[0] && own_next[1]));

  for (genvar r = 0; r < RINGS; r++) begin : g_env
    assign state_run[r]   = g_ses[r].u_ring.state == R_RUN;
    assign state_drain[r] = g_ses[r].u_ring.state == R_DRAIN;

    assume property (@(posedge clk) !started || ring_base[r] == base_q[r]);
    assume property (@(posedge clk) !(busy[r] && busy_q[r]) || ring_head[r] == head_q[r]);
    assume property (@(posedge clk) !start_gnt[r] || start_req[r]);
    assume property (@(posedge clk)
        !own_next[r] || own[r] || job_start[r] || (state_run[r] && !fault[r]));
    assume property (@(posedge clk)
        !own[r] || own_next[r] || release_units[r] || !(state_run[r] || state_drain[r]));
    assume property (@(posedge clk) !own[r] || state_run[r] || state_drain[r]);
    assume property (@(posedge clk) !job_done[r] || (own[r] && state_run[r]));
    assume property (@(posedge clk) !token_err[r] || own[r]);
  end

  // Ring reads: a beat for every four words within WAIT cycles
  logic [1:0] desc_left;
  logic [AGE_W-1:0] rd_age;

  assign rd_ring.req_ready = (desc_left == '0) && (ready_choice[0] || rd_age == AGE_W'(WAIT));
  assign rd_ring.data_valid = (desc_left != '0) && (beat_choice[0] || rd_age == AGE_W'(WAIT));
  assign rd_ring.data_last = (desc_left == 2'd1);
  assign rd_ring.data_err = 1'b0;
  assign rd_ring.data = desc_choice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_left <= '0;
      rd_age <= '0;
    end else begin
      if (rd_ring.req_valid && rd_ring.req_ready) desc_left <= 2'((rd_ring.req_words + 3) >> 2);
      else if (rd_ring.data_valid) desc_left <= desc_left - 1'b1;
      if ((rd_ring.req_valid && !rd_ring.req_ready) || (desc_left != '0 && !rd_ring.data_valid)) begin
        rd_age <= rd_age + 1'b1;
      end else begin
        rd_age <= '0;
      end
    end
  end

  // Ring writes: the status beat taken and answered within WAIT cycles each
  logic ring_wr_idle;

  sched_wr_slave #(
      .WAIT (WAIT),
      .AGE_W(AGE_W)
  ) u_ring_wr (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(wr_ring.req_valid),
      .req_ready(wr_ring.req_ready),
      .data_valid(wr_ring.data_valid),
      .data_ready(wr_ring.data_ready),
      .resp(ring_wr_resp),
      .idle(ring_wr_idle),
      .req_choice(ready_choice[1]),
      .data_choice(ready_choice[2]),
      .resp_choice(resp_choice)
  );

  // Job bus of the owner: idle flags and an open token write, each low or
  // high for at most WAIT cycles in a row
  logic [AGE_W-1:0] idle_age;
  logic [RINGS-1:0][AGE_W-1:0] open_age;

  assign rd_idle = (idle_choice[0] || idle_age == AGE_W'(WAIT)) && (desc_left == '0);
  assign wr_idle = (idle_choice[1] || idle_age == AGE_W'(WAIT)) && ring_wr_idle;

  always_ff @(posedge clk) begin
    if (!rst_n || (rd_idle && wr_idle)) begin
      idle_age <= '0;
    end else if (idle_age != AGE_W'(WAIT)) begin
      idle_age <= idle_age + 1'b1;
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_open
    assign wr_open[r] = own[r] && wr_open_choice[r] && open_age[r] != AGE_W'(WAIT);

    always_ff @(posedge clk) begin
      if (!rst_n || !wr_open[r]) begin
        open_age[r] <= '0;
      end else begin
        open_age[r] <= open_age[r] + 1'b1;
      end
    end
  end

  // Abort of a parked job: one that runs without the units and has no fault
  logic [RINGS-1:0] abort_open;
  logic [RINGS-1:0][AGE_W-1:0] abort_age;

  for (genvar r = 0; r < RINGS; r++) begin : g_abort
    always_ff @(posedge clk) begin
      if (!rst_n || complete[r]) begin
        abort_open[r] <= 1'b0;
        abort_age[r]  <= '0;
      end else if (ring_abort[r] && state_run[r] && !own[r] && !own_next[r] && !fault[r] &&
                   !abort_open[r]) begin
        abort_open[r] <= 1'b1;
        abort_age[r]  <= AGE_W'(1);
      end else if (abort_open[r] && abort_age[r] != '1) begin
        abort_age[r] <= abort_age[r] + 1'b1;
      end
    end

    // The aborted job completes within ABORT_LIMIT cycles of the abort and
    // never flushes the session that holds the units
    a_parked_abort_time :
    assert property (@(posedge clk) !checking || !abort_open[r] ||
        abort_age[r] < AGE_W'(ABORT_LIMIT));
    a_parked_abort_quiet :
    assert property (@(posedge clk) !checking || !abort_open[r] ||
        (!flush_pending[r] && !flush[r]));
    a_parked_abort_status :
    assert property (@(posedge clk) !checking || !abort_open[r] || abort_age[r] > AGE_W'(6) ||
        ((g_ses[r].u_ring.state == 5'd10) == (abort_age[r] == AGE_W'(6))));

    c_parked_abort_done :
    cover property (@(posedge clk) checking && abort_open[r] && complete[r]);
  end

endmodule
