// Epilogue sink. Q beats go to the A buffer, O and down beats are added to
// their X words with saturation, and each gate beat is turned into SiLU and
// multiplied into the up beat that follows it, which goes to the F store.
// Beats wait in a two-entry input FIFO and are admitted only when the write
// FIFO is sure to have room. X reads are issued on admission so the add
// waits for as short a time as possible.
module sn_ffn
  import sn_pkg::*;
#(
    // Fewer copies, and so fewer lanes, for the layout build only
    parameter int COPIES = LANES / 2,
    // Lanes below HALF, which read the table in stage 2. The layout build can
    // leave them out.
    parameter bit LOW_LANES = 1'b1
) (
    input logic clk,
    input logic rst_n,
    sn_job_if.unit job,
    sn_tbl_if.owner tbl,
    sn_epi_if.sink epi_in,
    sn_vec_rd_if.client vec_rd,
    sn_vec_wr_if.client vec_wr,
    sn_sink_if.sink sink
);

  localparam int HALF = LANES / 2;
  localparam int BUILT_LANES = LOW_LANES ? 2 * COPIES : COPIES;
  localparam int PER_WORD = 8;
  localparam int TABLE_WORDS = (TABLE_ENTRIES + PER_WORD - 1) / PER_WORD;
  localparam int TABLE_AW = $clog2(TABLE_WORDS);
  localparam int J_W = $clog2(TABLE_ENTRIES);
  localparam int SIG_ONE = 65536;
  localparam int GATE_PROD_W = ACT_W + TBL_W + 1;
  localparam int UP_PROD_W = 2 * ACT_W;
  localparam int STAGES = 8;
  localparam int DEPTH = 16;
  localparam int OCC_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [BUILT_LANES-1:0][ACT_W-1:0] value;
    logic [POS_W-1:0] row;
    logic [SLOT_W-1:0] slot;
    logic [VWORD_W-1:0] word;
    matrix_e matrix;
    logic last;
  } beat_t;

  typedef struct packed {
    vreg_e region;
    logic [POS_W-1:0] row;
    logic [VWORD_W-1:0] word;
    logic [BUILT_LANES-1:0][ACT_W-1:0] data;
    logic last;
  } write_t;

  function automatic logic is_residual(input matrix_e matrix);
    return (matrix == MAT_O) || (matrix == MAT_DOWN);
  endfunction

  localparam int WIDE_W = UP_PROD_W;

  function automatic logic [ACT_W-1:0] saturate(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(ACT_MAX)) begin
      return ACT_W'(ACT_MAX);
    end
    if (value < WIDE_W'(ACT_MIN)) begin
      return ACT_W'(ACT_MIN);
    end
    return ACT_W'(value);
  endfunction

  // Copy c serves lane c and lane HALF + c, so a smaller build keeps both
  // table read stages. Without LOW_LANES only lane HALF + c is built.
  function automatic int built_lane(input int lane);
    if (!LOW_LANES) begin
      return HALF + lane;
    end
    return (lane < COPIES) ? lane : HALF + lane - COPIES;
  endfunction

  logic flush;
  assign flush = job.flush;

  // Built lanes in
  logic [BUILT_LANES-1:0][ACT_W-1:0] epi_value;
  logic [BUILT_LANES-1:0][ACT_W-1:0] rsp_value;

  always_comb begin
    for (int lane = 0; lane < BUILT_LANES; lane++) begin
      epi_value[lane] = epi_in.beat.value[built_lane(lane)];
      rsp_value[lane] = vec_rd.rsp_data[built_lane(lane)];
    end
  end

  // Input register
  // Beats enter through a two-entry FIFO, so epi_in.ready and the X read
  // come from flops. It still takes a beat every cycle.
  beat_t in_beat;
  beat_t head;
  logic head_valid;
  logic accept;
  logic [1:0] unused_in_count;

  assign in_beat = '{
          value: epi_value,
          row: epi_in.beat.tags.row,
          slot: epi_in.beat.tags.slot,
          word: VWORD_W'(epi_in.beat.tags.col >> 3),
          matrix: epi_in.beat.tags.matrix,
          last: epi_in.beat.tags.last
      };

  sn_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(epi_in.valid),
      .in_ready(epi_in.ready),
      .in_data(in_beat),
      .out_valid(head_valid),
      .out_ready(accept),
      .out_data(head),
      .count(unused_in_count)
  );

  // Admission and X reads
  logic [OCC_W-1:0] occupancy;
  logic room;
  logic write_pop;
  logic gate_retire;

  assign room = (occupancy < OCC_W'(DEPTH));
  assign vec_rd.req_valid = head_valid && room && is_residual(head.matrix);
  assign vec_rd.req_region = VREG_X;
  assign vec_rd.req_row = head.row;
  assign vec_rd.req_word = head.word;
  assign accept = head_valid && room && (!is_residual(head.matrix) || vec_rd.req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCC_W'(accept) - OCC_W'(write_pop) - OCC_W'(gate_retire);
    end
  end

  logic pending_in_ready;
  logic pending_valid;
  beat_t pending;
  logic [OCC_W-1:0] pending_count;
  logic old_in_ready;
  logic old_valid;
  logic [BUILT_LANES-1:0][ACT_W-1:0] old_value;
  logic [OCC_W-1:0] old_count;
  logic issue;

  sn_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(DEPTH)
  ) u_pending_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(accept),
      .in_ready(pending_in_ready),
      .in_data(head),
      .out_valid(pending_valid),
      .out_ready(issue),
      .out_data(pending),
      .count(pending_count)
  );

  sn_fifo #(
      .WIDTH(BUILT_LANES * ACT_W),
      .DEPTH(DEPTH)
  ) u_old_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(vec_rd.rsp_valid),
      .in_ready(old_in_ready),
      .in_data(rsp_value),
      .out_valid(old_valid),
      .out_ready(issue && is_residual(pending.matrix)),
      .out_data(old_value),
      .count(old_count)
  );

  // Issue. A gate beat uses the table ports for two cycles, so two gate
  // beats never issue back to back.
  logic gate_issued;

  assign issue = pending_valid && (!is_residual(
      pending.matrix
  ) || old_valid) && !((pending.matrix == MAT_GATE) && gate_issued);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gate_issued <= 1'b0;
    end else begin
      gate_issued <= issue && (pending.matrix == MAT_GATE);
    end
  end

  logic [STAGES:1] stage_valid;
  beat_t beat_q[1:STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], issue};
    end
  end

  // Stage 1: residual sums and table indices
  logic [BUILT_LANES-1:0][  J_W-1:0] index_q2;
  logic [BUILT_LANES-1:0][ACT_W-6:0] rounded;

  for (genvar lane = 0; lane < BUILT_LANES; lane++) begin : g_index
    sn_rnd_pow2 #(
        .IN_W (ACT_W),
        .SHIFT(6)
    ) u_round64 (
        .num(beat_q[1].value[lane]),
        .quo(rounded[lane])
    );
  end

  always_ff @(posedge clk) begin
    beat_q[1] <= pending;
    if (is_residual(pending.matrix)) begin
      for (int lane = 0; lane < BUILT_LANES; lane++) begin
        beat_q[1].value[lane] <=
            saturate(WIDE_W'(signed'(pending.value[lane])) + WIDE_W'(signed'(old_value[lane])));
      end
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      beat_q[stage] <= beat_q[stage-1];
    end
    for (int lane = 0; lane < BUILT_LANES; lane++) begin
      logic [ACT_W-6:0] magnitude;
      magnitude = rounded[lane][ACT_W-6] ? -rounded[lane] : rounded[lane];
      index_q2[lane] <= (magnitude > (ACT_W - 5)'(EXP_LIMIT)) ? J_W'(EXP_LIMIT) : J_W'(magnitude);
    end
  end

  // SIGMOID copies, eight entries to a word. Entries arrive in index order,
  // so a word is written once its last entry (or entry 1024) is in.
  logic [PER_WORD-1:0][TBL_W-1:0] collect;
  logic table_we;
  logic [TABLE_AW-1:0] table_waddr;
  logic [PER_WORD-1:0][TBL_W-1:0] table_wdata;
  logic sig_write;

  assign sig_write = tbl.valid && (tbl.id == TBL_SIGMOID) &&
      (tbl.index < TBL_INDEX_W'(TABLE_ENTRIES));

  always_ff @(posedge clk) begin
    if (sig_write) begin
      collect[tbl.index[2:0]] <= tbl.data[TBL_W-1:0];
    end
  end

  always_comb begin
    table_wdata = collect;
    table_wdata[tbl.index[2:0]] = tbl.data[TBL_W-1:0];
  end

  assign table_we = sig_write &&
      ((tbl.index[2:0] == 3'd7) || (tbl.index == TBL_INDEX_W'(TABLE_ENTRIES - 1)));
  assign table_waddr = TABLE_AW'(tbl.index >> 3);

  // Stage 2 reads lanes 0 to 3, stage 3 lanes 4 to 7
  logic gate_q2;
  logic gate_q3;
  logic [COPIES-1:0][PER_WORD-1:0][TBL_W-1:0] table_rdata;
  logic [COPIES-1:0][TABLE_AW-1:0] table_raddr;
  logic table_read;
  logic [BUILT_LANES-1:0][J_W-1:0] index_q3;
  logic [COPIES-1:0][2:0] pick_q4;
  logic [BUILT_LANES-1:0][TBL_W:0] weight_q5;

  assign gate_q2 = stage_valid[2] && (beat_q[2].matrix == MAT_GATE);
  assign gate_q3 = stage_valid[3] && (beat_q[3].matrix == MAT_GATE);
  assign table_read = gate_q2 || gate_q3;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    sn_ram_sp #(
        .WIDTH(PER_WORD * TBL_W),
        .DEPTH(TABLE_WORDS)
    ) u_sigmoid (
        .clk(clk),
        .en(table_we || table_read),
        .we(table_we),
        .addr(table_raddr[copy]),
        .wdata(table_wdata),
        .rdata(table_rdata[copy])
    );
  end

  if (LOW_LANES) begin : g_both_reads
    logic [COPIES-1:0][2:0] pick_q3;
    logic [BUILT_LANES-1:0][TBL_W-1:0] entry_q4;

    always_comb begin
      for (int copy = 0; copy < COPIES; copy++) begin
        if (table_we) begin
          table_raddr[copy] = table_waddr;
        end else if (gate_q3) begin
          table_raddr[copy] = TABLE_AW'(index_q3[COPIES+copy] >> 3);
        end else begin
          table_raddr[copy] = TABLE_AW'(index_q2[copy] >> 3);
        end
      end
    end

    always_ff @(posedge clk) begin
      index_q3 <= index_q2;
      for (int copy = 0; copy < COPIES; copy++) begin
        pick_q3[copy] <= index_q2[copy][2:0];
        pick_q4[copy] <= index_q3[COPIES+copy][2:0];
      end
    end

    // Stage 3 holds the low lanes, stage 4 has all eight and forms s
    always_ff @(posedge clk) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        entry_q4[copy] <= table_rdata[copy][pick_q3[copy]];
      end
    end

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < BUILT_LANES; lane++) begin
        logic [TBL_W-1:0] entry;
        entry = (lane < COPIES) ? entry_q4[lane % COPIES] :
            table_rdata[lane%COPIES][pick_q4[lane%COPIES]];
        weight_q5[lane] <= beat_q[4].value[lane][ACT_W-1] ? (TBL_W + 1)'(SIG_ONE) - (TBL_W + 1)'(entry) :
            (TBL_W + 1)'(entry);
      end
    end
  end else begin : g_high_reads
    // Only the stage 3 lanes are built. The stage 2 slot of the port keeps
    // its select and reads word 0, as the tie-off of the missing lane.
    always_comb begin
      for (int copy = 0; copy < COPIES; copy++) begin
        if (table_we) begin
          table_raddr[copy] = table_waddr;
        end else if (gate_q3) begin
          table_raddr[copy] = TABLE_AW'(index_q3[copy] >> 3);
        end else begin
          table_raddr[copy] = '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      index_q3 <= index_q2;
      for (int copy = 0; copy < COPIES; copy++) begin
        pick_q4[copy] <= index_q3[copy][2:0];
      end
    end

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < BUILT_LANES; lane++) begin
        logic [TBL_W-1:0] entry;
        entry = table_rdata[lane][pick_q4[lane]];
        weight_q5[lane] <= beat_q[4].value[lane][ACT_W-1] ? (TBL_W + 1)'(SIG_ONE) - (TBL_W + 1)'(entry) :
            (TBL_W + 1)'(entry);
      end
    end
  end

  // Stage 5: gate times s
  logic signed [BUILT_LANES-1:0][GATE_PROD_W-1:0] gate_prod_q6;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BUILT_LANES; lane++) begin
      gate_prod_q6[lane] <= GATE_PROD_W'(signed'(beat_q[5].value[lane])) *
          GATE_PROD_W'(signed'({1'b0, weight_q5[lane]}));
    end
  end

  // Stage 6: SiLU, held for the up beat
  logic [BUILT_LANES-1:0][GATE_PROD_W-16:0] silu_rounded;
  logic [BUILT_LANES-1:0][ACT_W-1:0] silu_hold;

  for (genvar lane = 0; lane < BUILT_LANES; lane++) begin : g_silu
    sn_rnd_pow2 #(
        .IN_W (GATE_PROD_W),
        .SHIFT(16)
    ) u_round65536 (
        .num(gate_prod_q6[lane]),
        .quo(silu_rounded[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_valid[6] && (beat_q[6].matrix == MAT_GATE)) begin
      for (int lane = 0; lane < BUILT_LANES; lane++) begin
        silu_hold[lane] <= saturate(WIDE_W'(signed'(silu_rounded[lane])));
      end
    end
  end

  // Stage 7: SiLU times up
  logic signed [BUILT_LANES-1:0][UP_PROD_W-1:0] up_prod_q8;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BUILT_LANES; lane++) begin
      up_prod_q8[lane] <= UP_PROD_W'(signed'(silu_hold[lane])) *
          UP_PROD_W'(signed'(beat_q[7].value[lane]));
    end
  end

  // Stage 8: ff, and every write into the FIFO
  logic [BUILT_LANES-1:0][UP_PROD_W-12:0] ff_rounded;
  write_t write_in;
  logic write_push;
  logic write_in_ready;
  logic write_valid;
  write_t write_head;
  logic [OCC_W-1:0] write_count;

  for (genvar lane = 0; lane < BUILT_LANES; lane++) begin : g_ff
    sn_rnd_pow2 #(
        .IN_W (UP_PROD_W),
        .SHIFT(12)
    ) u_round4096 (
        .num(up_prod_q8[lane]),
        .quo(ff_rounded[lane])
    );
  end

  always_comb begin
    write_in.row  = POS_W'(beat_q[STAGES].slot);
    write_in.word = beat_q[STAGES].word;
    write_in.last = beat_q[STAGES].last;
    write_in.data = beat_q[STAGES].value;
    case (beat_q[STAGES].matrix)
      MAT_Q:  write_in.region = VREG_A;
      MAT_UP: write_in.region = VREG_F;
      default: begin
        write_in.region = VREG_X;
        write_in.row = beat_q[STAGES].row;
      end
    endcase
    if (beat_q[STAGES].matrix == MAT_UP) begin
      for (int lane = 0; lane < BUILT_LANES; lane++) begin
        write_in.data[lane] = saturate(WIDE_W'(signed'(ff_rounded[lane])));
      end
    end
  end

  assign write_push  = stage_valid[STAGES] && (beat_q[STAGES].matrix != MAT_GATE);
  assign gate_retire = stage_valid[STAGES] && (beat_q[STAGES].matrix == MAT_GATE);

  sn_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(DEPTH)
  ) u_write_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(write_push),
      .in_ready(write_in_ready),
      .in_data(write_in),
      .out_valid(write_valid),
      .out_ready(vec_wr.ready),
      .out_data(write_head),
      .count(write_count)
  );

  // Built lanes out
  logic [LANES-1:0][ACT_W-1:0] write_value;

  always_comb begin
    write_value = '0;
    for (int lane = 0; lane < BUILT_LANES; lane++) begin
      write_value[built_lane(lane)] = write_head.data[lane];
    end
  end

  assign vec_wr.valid = write_valid;
  assign vec_wr.region = write_head.region;
  assign vec_wr.row = write_head.row;
  assign vec_wr.word = write_head.word;
  assign vec_wr.data = write_value;

  assign write_pop = write_valid && vec_wr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sink.last_done <= 1'b0;
    end else begin
      sink.last_done <= write_pop && write_head.last;
    end
  end

endmodule
