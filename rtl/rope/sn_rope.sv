// Epilogue rotation of Q and K. A head arrives as four beats, and pair i is
// (x[i], x[i+16]), so beats 0 and 1 wait in a small buffer until their
// partners (beats 2 and 3) are in, and keep a copy for when the partners
// leave. The cos and sin tables hold eight entries per word, which is what
// one beat needs. The angle is the row's position in its sequence, its X row
// less C for sequence 1. Other matrices pass through in order.
module sn_rope
  import sn_pkg::*;
#(
    parameter int P_ROPE_CAP  = P_ROPE_MAX,
    // Fewer lanes for the layout build only, lanes 0 to BUILT_LANES - 1 kept
    parameter int BUILT_LANES = LANES
) (
    input logic clk,
    input logic rst_n,
    sn_job_if.unit job,
    sn_tbl_if.owner tbl,
    sn_epi_if.sink epi_in,
    sn_epi_if.source epi_out
);

  localparam int PER_WORD = 8;
  localparam int TABLE_WORDS = P_ROPE_CAP * ROPE_PAIRS / PER_WORD;
  localparam int TABLE_AW = $clog2(TABLE_WORDS);
  localparam int TABLE_ENTRIES_ROPE = P_ROPE_CAP * ROPE_PAIRS;
  localparam int PROD_W = ACT_W + ROPE_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int ROUND_W = SUM_W - 15 + 1;
  localparam int BUFFER = 8;
  localparam int BUF_AW = $clog2(BUFFER);
  localparam int LATENCY = 5;
  localparam int DEPTH = LATENCY + 3;
  localparam int OCC_W = $clog2(DEPTH + 1);

  function automatic logic is_rotated(input matrix_e matrix);
    return (matrix == MAT_Q) || (matrix == MAT_K);
  endfunction

  logic flush;
  assign flush = job.flush;

  // Tables, collected eight entries at a time per id
  logic [PER_WORD-1:0][ROPE_W-1:0] cos_collect;
  logic [PER_WORD-1:0][ROPE_W-1:0] sin_collect;
  logic [PER_WORD-1:0][ROPE_W-1:0] cos_wdata;
  logic [PER_WORD-1:0][ROPE_W-1:0] sin_wdata;
  logic cos_entry;
  logic sin_entry;
  logic cos_we;
  logic sin_we;
  logic [TABLE_AW-1:0] table_waddr;

  assign cos_entry = tbl.valid && (tbl.id == TBL_COS) &&
      (tbl.index < TBL_INDEX_W'(TABLE_ENTRIES_ROPE));
  assign sin_entry = tbl.valid && (tbl.id == TBL_SIN) &&
      (tbl.index < TBL_INDEX_W'(TABLE_ENTRIES_ROPE));
  assign cos_we = cos_entry && (tbl.index[2:0] == 3'd7);
  assign sin_we = sin_entry && (tbl.index[2:0] == 3'd7);
  assign table_waddr = TABLE_AW'(tbl.index >> 3);

  always_ff @(posedge clk) begin
    if (cos_entry) begin
      cos_collect[tbl.index[2:0]] <= tbl.data[ROPE_W-1:0];
    end
    if (sin_entry) begin
      sin_collect[tbl.index[2:0]] <= tbl.data[ROPE_W-1:0];
    end
  end

  always_comb begin
    cos_wdata = cos_collect;
    sin_wdata = sin_collect;
    cos_wdata[PER_WORD-1] = tbl.data[ROPE_W-1:0];
    sin_wdata[PER_WORD-1] = tbl.data[ROPE_W-1:0];
  end

  // Input buffer. Each beat's position is kept beside it, so the table
  // address at issue needs no subtract.
  epi_beat_t buffer_mem[BUFFER];
  logic [POS_W-1:0] buffer_pos[BUFFER];
  logic [POS_W-1:0] in_pos;
  logic [BUF_AW-1:0] write_ptr;
  logic [BUF_AW-1:0] read_ptr;
  logic [BUF_AW:0] buffer_count;
  logic accept;
  logic issue;

  assign epi_in.ready = (buffer_count != (BUF_AW + 1)'(BUFFER));
  assign accept = epi_in.valid && epi_in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr <= '0;
      read_ptr <= '0;
      buffer_count <= '0;
    end else begin
      write_ptr <= write_ptr + BUF_AW'(accept);
      read_ptr <= read_ptr + BUF_AW'(issue);
      buffer_count <= buffer_count + (BUF_AW + 1)'(accept) - (BUF_AW + 1)'(issue);
    end
  end

  assign in_pos = epi_in.beat.tags.row - (epi_in.beat.tags.seq ? POS_W'(job.job.c) : '0);

  always_ff @(posedge clk) begin
    if (accept) begin
      buffer_mem[write_ptr] <= epi_in.beat;
      buffer_pos[write_ptr] <= in_pos;
    end
  end

  // Issue. The first half of a head needs its partner two entries on; the
  // second half takes the copy saved when the first half left. Table writes
  // own the RAM port for their cycle.
  epi_beat_t head;
  logic [LANES-1:0][ACT_W-1:0] partner_ahead;
  logic [1:0] head_word;
  logic head_rotated;
  logic [OCC_W-1:0] occupancy;
  logic out_pop;
  logic [1:0][LANES-1:0][ACT_W-1:0] first_half;
  logic [LANES-1:0][ACT_W-1:0] partner;

  assign head = buffer_mem[read_ptr];
  assign partner_ahead = buffer_mem[read_ptr+BUF_AW'(2)].value;
  assign head_word = head.tags.col[4:3];
  assign head_rotated = is_rotated(head.tags.matrix);
  assign partner = head_word[1] ? first_half[head_word[0]] : partner_ahead;

  always_comb begin
    issue = (buffer_count != '0) && (occupancy < OCC_W'(DEPTH));
    if (head_rotated) begin
      if (cos_we || sin_we) begin
        issue = 1'b0;
      end
      if (!head_word[1] && (buffer_count < (BUF_AW + 1)'(3))) begin
        issue = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue && head_rotated && !head_word[1]) begin
      first_half[head_word[0]] <= head.value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCC_W'(issue) - OCC_W'(out_pop);
    end
  end

  logic [LATENCY-1:1] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-2:1], issue};
    end
  end

  // cos and sin for pairs 0 to 7 or 8 to 15 of the row
  logic [TABLE_AW-1:0] cos_addr;
  logic [TABLE_AW-1:0] sin_addr;
  logic [TABLE_AW-1:0] read_addr;
  logic [PER_WORD-1:0][ROPE_W-1:0] cos_rdata;
  logic [PER_WORD-1:0][ROPE_W-1:0] sin_rdata;
  logic table_read;

  assign read_addr  = TABLE_AW'({buffer_pos[read_ptr], head_word[0]});
  assign table_read = issue && head_rotated;
  assign cos_addr   = cos_we ? table_waddr : read_addr;
  assign sin_addr   = sin_we ? table_waddr : read_addr;

  sn_ram_sp #(
      .WIDTH(PER_WORD * ROPE_W),
      .DEPTH(TABLE_WORDS)
  ) u_cos (
      .clk(clk),
      .en(cos_we || table_read),
      .we(cos_we),
      .addr(cos_addr),
      .wdata(cos_wdata),
      .rdata(cos_rdata)
  );

  sn_ram_sp #(
      .WIDTH(PER_WORD * ROPE_W),
      .DEPTH(TABLE_WORDS)
  ) u_sin (
      .clk(clk),
      .en(sin_we || table_read),
      .we(sin_we),
      .addr(sin_addr),
      .wdata(sin_wdata),
      .rdata(sin_rdata)
  );

  // Stage 1: the beat and its partner values while the tables are read
  epi_beat_t beat_q[1:LATENCY-1];
  logic [LANES-1:0][ACT_W-1:0] partner_q1;
  logic [LANES-1:0][ACT_W-1:0] partner_q2;
  logic second_half_q[1:LATENCY-1];

  always_ff @(posedge clk) begin
    beat_q[1] <= head;
    partner_q1 <= partner;
    second_half_q[1] <= head_word[1];
    partner_q2 <= partner_q1;
    for (int stage = 2; stage < LATENCY; stage++) begin
      beat_q[stage] <= beat_q[stage-1];
      second_half_q[stage] <= second_half_q[stage-1];
    end
  end

  // Stage 2: table words registered
  logic [PER_WORD-1:0][ROPE_W-1:0] cos_q2;
  logic [PER_WORD-1:0][ROPE_W-1:0] sin_q2;

  always_ff @(posedge clk) begin
    cos_q2 <= cos_rdata;
    sin_q2 <= sin_rdata;
  end

  // Stage 3: own value times cos, partner times sin
  logic [LANES-1:0][PROD_W-1:0] own_prod_q3;
  logic [LANES-1:0][PROD_W-1:0] partner_prod_q3;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      own_prod_q3[lane] <= PROD_W'(signed'(beat_q[2].value[lane])) * PROD_W'(signed'(cos_q2[lane]));
      partner_prod_q3[lane] <= PROD_W'(signed'(partner_q2[lane])) * PROD_W'(signed'(sin_q2[lane]));
    end
  end

  // Stage 4: a c - b s for the first half, b c + a s for the second
  logic [LANES-1:0][SUM_W-1:0] sum_q4;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (second_half_q[3]) begin
        sum_q4[lane] <= SUM_W'(signed'(own_prod_q3[lane])) + SUM_W'(signed'(partner_prod_q3[lane]));
      end else begin
        sum_q4[lane] <= SUM_W'(signed'(own_prod_q3[lane])) - SUM_W'(signed'(partner_prod_q3[lane]));
      end
    end
  end

  // Last stage: R by 2^15 and S, straight into the FIFO
  logic [LANES-1:0][ROUND_W-1:0] rounded;
  epi_beat_t out_in;
  logic out_push;
  logic out_in_ready;
  logic out_valid;
  logic [OCC_W-1:0] out_count;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_round
    sn_rnd_pow2 #(
        .IN_W (SUM_W),
        .SHIFT(15)
    ) u_round32768 (
        .num(sum_q4[lane]),
        .quo(rounded[lane])
    );
  end

  always_comb begin
    out_in = beat_q[LATENCY-1];
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= BUILT_LANES) begin
        out_in.value[lane] = '0;
      end else if (is_rotated(beat_q[LATENCY-1].tags.matrix)) begin
        if (signed'(rounded[lane]) > signed'(ROUND_W'(ACT_MAX))) begin
          out_in.value[lane] = ACT_W'(ACT_MAX);
        end else if (signed'(rounded[lane]) < signed'(ROUND_W'(ACT_MIN))) begin
          out_in.value[lane] = ACT_W'(ACT_MIN);
        end else begin
          out_in.value[lane] = ACT_W'(rounded[lane]);
        end
      end
    end
  end

  assign out_push = stage_valid[LATENCY-1];

  sn_fifo #(
      .WIDTH($bits(epi_beat_t)),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(out_push),
      .in_ready(out_in_ready),
      .in_data(out_in),
      .out_valid(out_valid),
      .out_ready(epi_out.ready),
      .out_data(epi_out.beat),
      .count(out_count)
  );

  assign out_pop = out_valid && epi_out.ready;
  assign epi_out.valid = out_valid;

endmodule
