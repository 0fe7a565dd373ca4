// Hold stage and arbitration of the scratchpad. A client request that fires
// and loses its region waits in its own hold register and is granted ahead of
// new requests, and accept stays low until nothing is held. Each region then
// takes one read and one write per cycle in fixed priority order, except that
// the fill port claims its array first.
module sn_spm_arb
  import sn_pkg::*;
#(
    parameter  int VEC_LANES = LANES,
    // Port numbers, set by sn_spm
    parameter  int READERS,
    parameter  int WRITERS,
    parameter  int RD_SPILL,
    parameter  int WR_CODE,
    parameter  int WR_KV,
    parameter  int WR_FILL,
    localparam int VEC_BITS  = LANES * ACT_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Client requests, read ports and write ports in priority order
    input logic [READERS-1:0] in_rd_valid,
    input spm_array_e [READERS-1:0] in_rd_target,
    input logic [READERS-1:0][POS_W-1:0] in_rd_row,
    input logic [READERS-1:0][VWORD_W-1:0] in_rd_index,
    input logic [READERS-1:0] in_rd_is_v,

    input logic [WRITERS-1:0] in_wr_valid,
    input spm_array_e [WRITERS-1:0] in_wr_target,
    input logic [WRITERS-1:0][POS_W-1:0] in_wr_row,
    input logic [WRITERS-1:0][VWORD_W-1:0] in_wr_index,
    input logic [WRITERS-1:0][VEC_BITS-1:0] in_wr_data,
    input logic [WRITERS-1:0] in_wr_is_v,
    input logic [WRITERS-1:0] in_wr_amax_valid,
    input logic [WRITERS-1:0][AMAX_W-1:0] in_wr_amax,

    output logic accept,
    output logic spill_rd_ready,
    output logic [READERS-1:0] rd_fire,
    output spm_array_e [READERS-1:0] rd_target,

    // Granted request of each region
    input logic [SPM_ARRAYS-1:0] array_room,
    output logic [SPM_ARRAYS-1:0] array_rd_req,
    output logic [SPM_ARRAYS-1:0][POS_W-1:0] array_rd_row,
    output logic [SPM_ARRAYS-1:0][VWORD_W-1:0] array_rd_index,
    output logic [SPM_ARRAYS-1:0] array_wr_req,
    output logic [SPM_ARRAYS-1:0][POS_W-1:0] array_wr_row,
    output logic [SPM_ARRAYS-1:0][VWORD_W-1:0] array_wr_index,
    output logic [SPM_ARRAYS-1:0][VEC_BITS-1:0] array_wr_data,
    output logic [READERS-1:0] kv_rd_sel,
    output logic [WRITERS-1:0] kv_wr_sel,

    // Side data of the granted K/V and code requests
    output logic kv_rd_is_v,
    output logic kv_wr_is_v,
    output logic kv_wr_amax_valid,
    output logic [AMAX_W-1:0] kv_wr_amax,
    output logic code_wr_amax_valid,
    output logic [AMAX_W-1:0] code_wr_amax
);

  localparam int VEC_BUILT = VEC_LANES * ACT_W;
  localparam logic [VEC_BITS-1:0] VEC_MASK = {VEC_BITS{1'b1}} >> (VEC_BITS - VEC_BUILT);
  localparam int CODE_BITS = LANES * CODE_W;

  localparam int CLIENT_READERS = RD_SPILL;
  localparam int CLIENT_WRITERS = WR_FILL;

  // Hold registers
  logic [READERS-1:0] rd_held;
  spm_array_e [READERS-1:0] rd_held_target;
  logic [READERS-1:0][POS_W-1:0] rd_held_row;
  logic [READERS-1:0][VWORD_W-1:0] rd_held_index;
  logic [READERS-1:0] rd_held_is_v;
  logic [WRITERS-1:0] wr_held;
  spm_array_e [WRITERS-1:0] wr_held_target;
  logic [WRITERS-1:0][POS_W-1:0] wr_held_row;
  logic [WRITERS-1:0][VWORD_W-1:0] wr_held_index;
  logic [WRITERS-1:0][VEC_BITS-1:0] wr_held_data;
  logic [WRITERS-1:0] wr_held_is_v;
  logic [WRITERS-1:0] wr_held_amax_valid;
  logic [WRITERS-1:0][AMAX_W-1:0] wr_held_amax;

  // Data bits each writer can set. Masking the held copy lets synthesis drop
  // the hold flops of the bits that are always zero.
  function automatic logic [VEC_BITS-1:0] writer_mask(input int port);
    case (port)
      WR_CODE, WR_KV: return VEC_BITS'({CODE_BITS{1'b1}});
      WR_FILL: return VEC_BITS'({BEAT_W{1'b1}});
      default: return VEC_MASK;
    endcase
  endfunction

  // Requests offered to the arbiters
  logic [READERS-1:0] rd_valid;
  logic [READERS-1:0][POS_W-1:0] rd_row;
  logic [READERS-1:0][VWORD_W-1:0] rd_index;
  logic [READERS-1:0] rd_is_v;
  logic [WRITERS-1:0] wr_valid;
  logic [WRITERS-1:0] wr_ready;
  logic [WRITERS-1:0] wr_fire;
  spm_array_e [WRITERS-1:0] wr_target;
  logic [WRITERS-1:0][POS_W-1:0] wr_row;
  logic [WRITERS-1:0][VWORD_W-1:0] wr_index;
  logic [WRITERS-1:0][VEC_BITS-1:0] wr_data;
  logic [WRITERS-1:0] wr_is_v;
  logic [WRITERS-1:0] wr_amax_valid;
  logic [WRITERS-1:0][AMAX_W-1:0] wr_amax;

  always_comb begin
    for (int port = 0; port < READERS; port++) begin
      if (rd_held[port]) begin
        rd_valid[port]  = 1'b1;
        rd_target[port] = rd_held_target[port];
        rd_row[port]    = rd_held_row[port];
        rd_index[port]  = rd_held_index[port];
        rd_is_v[port]   = rd_held_is_v[port];
      end else begin
        rd_valid[port]  = in_rd_valid[port] && accept;
        rd_target[port] = in_rd_target[port];
        rd_row[port]    = in_rd_row[port];
        rd_index[port]  = in_rd_index[port];
        rd_is_v[port]   = in_rd_is_v[port];
      end
    end
    for (int port = 0; port < WRITERS; port++) begin
      if (wr_held[port]) begin
        wr_valid[port]      = 1'b1;
        wr_target[port]     = wr_held_target[port];
        wr_row[port]        = wr_held_row[port];
        wr_index[port]      = wr_held_index[port];
        wr_data[port]       = wr_held_data[port] & writer_mask(port);
        wr_is_v[port]       = wr_held_is_v[port];
        wr_amax_valid[port] = wr_held_amax_valid[port];
        wr_amax[port]       = wr_held_amax[port];
      end else begin
        wr_valid[port]      = in_wr_valid[port] && (accept || (port == WR_FILL));
        wr_target[port]     = in_wr_target[port];
        wr_row[port]        = in_wr_row[port];
        wr_index[port]      = in_wr_index[port];
        wr_data[port]       = in_wr_data[port];
        wr_is_v[port]       = in_wr_is_v[port];
        wr_amax_valid[port] = in_wr_amax_valid[port];
        wr_amax[port]       = in_wr_amax[port];
      end
    end
  end

  // The spill and the fill never wait here. The spill is offered only while
  // the clients are, and the fill goes first on its array.
  logic [READERS-1:0] rd_hold;
  logic [WRITERS-1:0] wr_hold;

  assign rd_hold = rd_valid & ~rd_fire & READERS'((1 << CLIENT_READERS) - 1);
  assign wr_hold = wr_valid & ~wr_fire & WRITERS'((1 << CLIENT_WRITERS) - 1);

  // A flush drops held requests, as the clients drop theirs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept  <= 1'b0;
      rd_held <= '0;
      wr_held <= '0;
    end else if (flush) begin
      accept  <= 1'b1;
      rd_held <= '0;
      wr_held <= '0;
    end else begin
      accept  <= (rd_hold == '0) && (wr_hold == '0);
      rd_held <= rd_hold;
      wr_held <= wr_hold;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < READERS; port++) begin
      if (!rd_held[port]) begin
        rd_held_target[port] <= in_rd_target[port];
        rd_held_row[port]    <= in_rd_row[port];
        rd_held_index[port]  <= in_rd_index[port];
        rd_held_is_v[port]   <= in_rd_is_v[port];
      end
    end
    for (int port = 0; port < WRITERS; port++) begin
      if (!wr_held[port]) begin
        wr_held_target[port]     <= in_wr_target[port];
        wr_held_row[port]        <= in_wr_row[port];
        wr_held_index[port]      <= in_wr_index[port];
        wr_held_data[port]       <= in_wr_data[port];
        wr_held_is_v[port]       <= in_wr_is_v[port];
        wr_held_amax_valid[port] <= in_wr_amax_valid[port];
        wr_held_amax[port]       <= in_wr_amax[port];
      end
    end
  end

  // Arbitration, one read and one write per region and cycle
  logic [SPM_ARRAYS-1:0][READERS-1:0] array_rd_sel;
  logic [SPM_ARRAYS-1:0][WRITERS-1:0] array_wr_sel;
  logic [SPM_ARRAYS-1:0] rd_taken;
  logic [SPM_ARRAYS-1:0] wr_taken;
  logic [READERS-1:0] rd_ready;

  always_comb begin
    rd_taken = '0;
    array_rd_sel = '0;
    for (int port = 0; port < READERS; port++) begin
      rd_ready[port] = rst_n && array_room[rd_target[port]] && !rd_taken[rd_target[port]];
      rd_fire[port]  = rd_valid[port] && rd_ready[port];
      if (rd_fire[port]) begin
        array_rd_sel[rd_target[port]][port] = 1'b1;
      end
      if (rd_valid[port]) begin
        rd_taken[rd_target[port]] = 1'b1;
      end
    end
  end

  // Fill data cannot be held back, so the fill claims its array ahead of
  // every other writer. That is the K/V array for a fill and X for a restore.
  // The job loop keeps the array to itself meanwhile, which keeps its room up.
  always_comb begin
    wr_taken = '0;
    array_wr_sel = '0;
    wr_ready[WR_FILL] = rst_n && array_room[wr_target[WR_FILL]];
    wr_fire[WR_FILL] = wr_valid[WR_FILL] && wr_ready[WR_FILL];
    if (wr_fire[WR_FILL]) begin
      array_wr_sel[wr_target[WR_FILL]][WR_FILL] = 1'b1;
    end
    if (wr_valid[WR_FILL]) begin
      wr_taken[wr_target[WR_FILL]] = 1'b1;
    end
    for (int port = 0; port < WR_FILL; port++) begin
      wr_ready[port] = rst_n && array_room[wr_target[port]] && !wr_taken[wr_target[port]];
      wr_fire[port]  = wr_valid[port] && wr_ready[port];
      if (wr_fire[port]) begin
        array_wr_sel[wr_target[port]][port] = 1'b1;
      end
      if (wr_valid[port]) begin
        wr_taken[wr_target[port]] = 1'b1;
      end
    end
  end

  assign spill_rd_ready = accept && rd_ready[RD_SPILL];
  assign kv_rd_sel = array_rd_sel[ARRAY_KV];
  assign kv_wr_sel = array_wr_sel[ARRAY_KV];

  // Granted request of each region
  always_comb begin
    for (int array = 0; array < SPM_ARRAYS; array++) begin
      array_rd_req[array]   = |array_rd_sel[array];
      array_rd_row[array]   = '0;
      array_rd_index[array] = '0;
      for (int port = 0; port < READERS; port++) begin
        if (array_rd_sel[array][port]) begin
          array_rd_row[array]   = rd_row[port];
          array_rd_index[array] = rd_index[port];
        end
      end

      array_wr_req[array]   = |array_wr_sel[array];
      array_wr_row[array]   = '0;
      array_wr_index[array] = '0;
      array_wr_data[array]  = '0;
      for (int port = 0; port < WRITERS; port++) begin
        if (array_wr_sel[array][port]) begin
          array_wr_row[array]   = wr_row[port];
          array_wr_index[array] = wr_index[port];
          array_wr_data[array]  = wr_data[port];
        end
      end
    end
  end

  // Side data of the granted K/V and code writes
  always_comb begin
    kv_rd_is_v = 1'b0;
    for (int port = 0; port < READERS; port++) begin
      if (array_rd_sel[ARRAY_KV][port]) begin
        kv_rd_is_v = rd_is_v[port];
      end
    end

    kv_wr_is_v = 1'b0;
    kv_wr_amax_valid = 1'b0;
    kv_wr_amax = '0;
    code_wr_amax_valid = 1'b0;
    code_wr_amax = '0;
    for (int port = 0; port < WRITERS; port++) begin
      if (array_wr_sel[ARRAY_KV][port]) begin
        kv_wr_is_v = wr_is_v[port];
        kv_wr_amax_valid = wr_amax_valid[port];
        kv_wr_amax = wr_amax[port];
      end
      if (array_wr_sel[ARRAY_CODE][port]) begin
        code_wr_amax_valid = wr_amax_valid[port];
        code_wr_amax = wr_amax[port];
      end
    end
  end

endmodule
