// Accumulators and drain of sn_tmx. Two panel buffers of 64 rows x 64 sums
// alternate between accumulating and draining. Each buffer is split by row
// parity into two single-port RAMs, and the issue side walks the block rows
// up and down on alternate tiles, so back-to-back updates either touch rows
// of opposite parity or the same row, which takes the sum just written
// instead of the RAM. A read-modify-write thus completes every cycle at any
// block size. The drain reads one row at a time and sends it as beats of
// eight sums in the fixed epilogue order.
module sn_tmx_acc
  import sn_pkg::*;
#(
    parameter int BUILT_ROWS = TILE_ROWS,  // fewer only in the layout build
    localparam int TAG_ROW_W = 6,
    localparam int SUM_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Panel claim by the issue side
    input logic claim_valid,
    input logic claim_acc,
    input logic [POS_W-1:0] claim_row,
    input logic claim_seq,
    input logic [BCOUNT_W-1:0] claim_split,
    input logic [POS_W-1:0] claim_row1,
    input logic [SLOT_W-1:0] claim_slot,
    input logic [BCOUNT_W-1:0] claim_count,
    input matrix_e claim_matrix,
    input logic [LAYER_W-1:0] claim_layer,
    input logic [FDIM_W-1:0] claim_out_base,
    input logic [BCOUNT_W-1:0] claim_out_rows,
    input logic claim_last,
    output logic [1:0] acc_free,

    // Array stages
    input logic s2_valid,
    input logic [TAG_ROW_W-1:0] s2_row,
    input logic s2_acc,
    input logic s2_init,
    input logic s3_valid,
    input logic [TAG_ROW_W-1:0] s3_row,
    input logic s3_acc,
    input logic s3_init,
    input logic s3_panel_end,
    input logic [AMAX_W-1:0] s3_amax,
    input logic [BUILT_ROWS-1:0][SUM_W-1:0] s3_sum,

    // Epilogue beats
    output logic epi_valid,
    input logic epi_ready,
    output epi_beat_t epi_beat
);

  localparam int ROW_W = BUILT_ROWS * DOT_W;
  localparam int HALF_ROWS = TILE_ROWS / 2;
  localparam int HALF_AW = $clog2(HALF_ROWS);
  localparam int BEAT_W_K = 3;

  typedef enum logic [1:0] {
    ACC_FREE,
    ACC_BUSY,
    ACC_FULL
  } acc_state_e;

  acc_state_e [1:0] state;

  // Panel descriptions. The second slot range is kept as the X row that
  // block row 0 would have in it, so a drained row takes one add in either
  // range. A single range gets a split past the last block row.
  logic [1:0][POS_W-1:0] panel_row;
  logic [1:0] panel_seq;
  logic [1:0][BCOUNT_W-1:0] panel_split;
  logic [1:0][POS_W-1:0] panel_row1_base;
  logic [1:0][SLOT_W-1:0] panel_slot;
  logic [1:0][BCOUNT_W-1:0] panel_count;
  matrix_e [1:0] panel_matrix;
  logic [1:0][LAYER_W-1:0] panel_layer;
  logic [1:0][FDIM_W-1:0] panel_out_base;
  logic [1:0][BCOUNT_W-1:0] panel_out_rows;
  logic [1:0] panel_last;

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      if (claim_valid && claim_acc == 1'(a)) begin
        panel_row[a] <= claim_row;
        panel_seq[a] <= claim_seq;
        panel_split[a] <= (claim_split == '0) ? BCOUNT_W'(TILE_ROWS) : claim_split;
        panel_row1_base[a] <= claim_row1 - POS_W'(claim_split);
        panel_slot[a] <= claim_slot;
        panel_count[a] <= claim_count;
        panel_matrix[a] <= claim_matrix;
        panel_layer[a] <= claim_layer;
        panel_out_base[a] <= claim_out_base;
        panel_out_rows[a] <= claim_out_rows;
        panel_last[a] <= claim_last;
      end
    end
  end

  // Drain control, declared here for the buffer state
  logic drain_sel;
  logic cap;
  logic cap_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= {ACC_FREE, ACC_FREE};
    end else begin
      for (int a = 0; a < 2; a++) begin
        if (claim_valid && claim_acc == 1'(a)) begin
          state[a] <= ACC_BUSY;
        end else if (s3_valid && s3_panel_end && s3_acc == 1'(a)) begin
          state[a] <= ACC_FULL;
        end else if (cap && cap_end && drain_sel == 1'(a)) begin
          state[a] <= ACC_FREE;
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      acc_free[a] = (state[a] == ACC_FREE);
    end
  end

  // Accumulator RAMs, indexed [buffer][row parity]. A layout build with few
  // rows pads the RAM word past the flop limit of sn_ram_sp (4096 bits), so
  // the RAMs stay on macros as in the product.
  localparam int RAM_W = (ROW_W * HALF_ROWS > 4096) ? ROW_W : 4096 / HALF_ROWS + 1;

  logic [1:0][1:0] ram_en;
  logic [1:0][1:0] ram_we;
  logic [1:0][1:0][HALF_AW-1:0] ram_addr;
  logic [1:0][1:0][RAM_W-1:0] ram_rdata;
  logic [RAM_W-1:0] ram_wdata;

  logic fwd2;
  logic rd2;
  logic fwd3;
  logic drain_rd;
  logic [TAG_ROW_W-1:0] drain_row;
  logic [BCOUNT_W-1:0] rd_next;

  assign fwd2 = s2_valid && s3_valid && (s2_row == s3_row) && (s2_acc == s3_acc);
  assign rd2  = s2_valid && !s2_init && !fwd2;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < 2; p++) begin
        ram_en[a][p]   = 1'b0;
        ram_we[a][p]   = 1'b0;
        ram_addr[a][p] = '0;
        if (s3_valid && s3_acc == 1'(a) && s3_row[0] == 1'(p)) begin
          ram_en[a][p]   = 1'b1;
          ram_we[a][p]   = 1'b1;
          ram_addr[a][p] = s3_row[TAG_ROW_W-1:1];
        end else if (rd2 && s2_acc == 1'(a) && s2_row[0] == 1'(p)) begin
          ram_en[a][p]   = 1'b1;
          ram_addr[a][p] = s2_row[TAG_ROW_W-1:1];
        end else if (drain_rd && drain_sel == 1'(a) && rd_next[0] == 1'(p)) begin
          ram_en[a][p]   = 1'b1;
          ram_addr[a][p] = rd_next[TAG_ROW_W-1:1];
        end
      end
    end
  end

  for (genvar a = 0; a < 2; a++) begin : g_acc
    for (genvar p = 0; p < 2; p++) begin : g_parity
      sn_ram_sp #(
          .WIDTH(RAM_W),
          .DEPTH(HALF_ROWS)
      ) u_ram (
          .clk(clk),
          .en(ram_en[a][p]),
          .we(ram_we[a][p]),
          .addr(ram_addr[a][p]),
          .wdata(ram_wdata),
          .rdata(ram_rdata[a][p])
      );
    end
  end

  // Read-modify-write
  logic [BUILT_ROWS-1:0][DOT_W-1:0] old_sum;
  logic [BUILT_ROWS-1:0][DOT_W-1:0] new_sum;
  logic [BUILT_ROWS-1:0][DOT_W-1:0] fwd_sum;

  always_ff @(posedge clk) begin
    fwd3 <= fwd2;
    if (s3_valid) begin
      fwd_sum <= new_sum;
    end
  end

  always_comb begin
    for (int o = 0; o < BUILT_ROWS; o++) begin
      if (s3_init) begin
        old_sum[o] = '0;
      end else if (fwd3) begin
        old_sum[o] = fwd_sum[o];
      end else begin
        old_sum[o] = ram_rdata[s3_acc][s3_row[0]][o*DOT_W+:DOT_W];
      end
      new_sum[o] = old_sum[o] + DOT_W'($signed(s3_sum[o]));
    end
  end

  assign ram_wdata = RAM_W'(new_sum);

  // Row maxima, written with the first tile of a panel
  logic [1:0][AMAX_W-1:0] amax_rdata;

  for (genvar a = 0; a < 2; a++) begin : g_amax
    sn_ram_tp #(
        .WIDTH(AMAX_W),
        .DEPTH(TILE_ROWS)
    ) u_amax (
        .clk(clk),
        .re(drain_rd && drain_sel == 1'(a)),
        .raddr(TAG_ROW_W'(rd_next)),
        .rdata(amax_rdata[a]),
        .we(s3_valid && s3_init && s3_acc == 1'(a)),
        .waddr(s3_row),
        .wdata(s3_amax)
    );
  end

  // Drain reads. The RAM output holds until the next read of that RAM, and
  // a draining buffer has no other reader, so a row can wait there until
  // the row register frees up.
  logic rd_pend;

  assign drain_rd = (state[drain_sel] == ACC_FULL) && !rd_pend && (rd_next < panel_count[drain_sel]);
  assign cap_end = (BCOUNT_W'(drain_row) == panel_count[drain_sel] - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_sel <= 1'b0;
      rd_pend   <= 1'b0;
      rd_next   <= '0;
    end else begin
      if (drain_rd) begin
        rd_pend <= 1'b1;
        rd_next <= rd_next + 1'b1;
      end else if (cap) begin
        rd_pend <= 1'b0;
        if (cap_end) begin
          drain_sel <= !drain_sel;
          rd_next   <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_rd) begin
      drain_row <= TAG_ROW_W'(rd_next);
    end
  end

  // Row register and beat selection
  logic row_valid;
  logic [TILE_ROWS-1:0][DOT_W-1:0] row_sum;
  logic [AMAX_W-1:0] row_amax;
  logic [POS_W-1:0] row_row;
  logic row_seq;
  logic [SLOT_W-1:0] row_slot;
  matrix_e row_matrix;
  logic [LAYER_W-1:0] row_layer;
  logic [FDIM_W-1:0] row_out_base;
  logic row_pair;
  logic [BEAT_W_K-1:0] row_beats;
  logic row_last;
  logic [BEAT_W_K-1:0] beat;
  logic push;
  logic push_end;
  logic queue_ready;
  logic second_range;

  assign push = row_valid && queue_ready;
  assign push_end = push && (beat == row_beats);
  assign cap = rd_pend && (!row_valid || push_end);
  assign second_range = (BCOUNT_W'(drain_row) >= panel_split[drain_sel]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      row_valid <= 1'b0;
      beat <= '0;
    end else begin
      if (cap) begin
        row_valid <= 1'b1;
      end else if (push_end) begin
        row_valid <= 1'b0;
      end
      if (push) begin
        beat <= push_end ? '0 : beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cap) begin
      row_sum <= (TILE_ROWS * DOT_W)'(ram_rdata[drain_sel][drain_row[0]][ROW_W-1:0]);
      row_amax <= amax_rdata[drain_sel];
      row_row <= (second_range ? panel_row1_base[drain_sel] : panel_row[drain_sel]) +
          POS_W'(drain_row);
      row_seq <= second_range || panel_seq[drain_sel];
      row_slot <= panel_slot[drain_sel] + SLOT_W'(drain_row);
      row_matrix <= panel_matrix[drain_sel];
      row_layer <= panel_layer[drain_sel];
      row_out_base <= panel_out_base[drain_sel];
      row_pair <= (panel_matrix[drain_sel] == MAT_GATE);
      row_beats <= (panel_matrix[drain_sel] == MAT_GATE) ?
          BEAT_W_K'((panel_out_rows[drain_sel] >> 2) - 1'b1) :
          BEAT_W_K'((panel_out_rows[drain_sel] >> 3) - 1'b1);
      row_last <= panel_last[drain_sel] && cap_end;
    end
  end

  // Beat k of a paired row takes gate group k/2 for even k and up group k/2
  // for odd k. Up rows sit in the upper half of the tile.
  logic [BEAT_W_K-1:0] group;
  logic [5:0] first_out;
  logic [LANES-1:0][ACT_W-1:0] value;
  epi_beat_t queue_in;
  logic [1:0] queue_count;
  matrix_e beat_matrix;

  assign group = row_pair ? (beat >> 1) : beat;
  assign first_out = row_pair ? {beat[0], group[1:0], 3'd0} : {group, 3'd0};
  assign beat_matrix = row_pair ? (beat[0] ? MAT_UP : MAT_GATE) : row_matrix;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      value[l] = ACT_W'($signed(row_sum[first_out+6'(l)]));
    end
  end

  assign queue_in = '{
          value: value,
          tags: '{
              seq: row_seq,
              row: row_row,
              slot: row_slot,
              col: row_out_base + FDIM_W'({group, 3'd0}),
              matrix: beat_matrix,
              layer: row_layer,
              amax: row_amax,
              last: row_last && (beat == row_beats)
          }
      };

  sn_fifo #(
      .WIDTH($bits(epi_beat_t)),
      .DEPTH(2)
  ) u_epi_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(push),
      .in_ready(queue_ready),
      .in_data(queue_in),
      .out_valid(epi_valid),
      .out_ready(epi_ready),
      .out_data(epi_beat),
      .count(queue_count)
  );

endmodule
