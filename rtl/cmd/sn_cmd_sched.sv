// Turn scheduler and session switch. One session holds the units at a time,
// and when they are free we start or resume a waiting job at once, ring 0
// first. At a boundary of the running session we switch if the other session
// is waiting and answer go otherwise, in the same cycle. A switch drains,
// saves the outgoing X rows at a layer boundary, swaps, derives the shape,
// reloads the tables on a tag miss, restores the incoming rows and resumes.
// A batched job saves and restores the live rows of each sequence, sequence 0
// first, each range in its own blocks.
module sn_cmd_sched
  import sn_pkg::*;
#(
    localparam int CTX_W = LAYER_W + 3 * COUNT_W + 8,
    localparam int TAG_W = ADDR_W + (LAYER_W + 1) + (HEAD_W + 1) + FDIM_W + VOCAB_W + COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // Sessions
    input logic [RINGS-1:0] start_req,
    output logic [RINGS-1:0] start_gnt,
    input logic [RINGS-1:0] fault,
    input logic [RINGS-1:0] release_units,
    input logic [RINGS-1:0][ADDR_W-1:0] save_addr,
    input logic [RINGS-1:0][TAG_W-1:0] tag_of,
    output logic held,
    output logic run_sel,
    output logic [RINGS-1:0] own,
    output logic [RINGS-1:0] own_next,
    output logic [RINGS-1:0] parked,
    output logic [RINGS-1:0] waiting,

    // Step and window ends of the running job
    input logic job_bnd_req,
    output logic job_bnd_go,
    output logic [RINGS-1:0] job_resume,

    // Layer boundaries
    input logic layer_bnd_req,
    output logic layer_bnd_go,
    output logic layer_bnd_park,
    input logic [CTX_W-1:0] park_ctx,
    output logic layer_resume,
    output logic [CTX_W-1:0] resume_ctx,

    // Job shape of the incoming session, and the window C of the session that
    // holds the units, where sequence 1's rows start
    output logic shape_start,
    input logic shape_done,
    input logic [COUNT_W-1:0] window,

    // Drain state
    input logic halt,
    input logic flush,
    input logic dma_rd_idle,
    input logic dma_wr_idle,
    input logic panels_empty,
    input logic tile_empty,

    // Operations of the switch on the shared op bus, and the table loads
    // seen on it
    output logic sw_bus,
    output op_t  sw_op,
    output logic sw_wld_valid,
    input  logic wld_ready,
    input  logic wld_done,
    output logic sw_spm_valid,
    input  logic spm_ready,
    input  logic spm_done,
    input  logic tbl_take,
    output logic swap
);

  localparam int SETTLE = 3;

  // Context fields
  localparam int CTX_SPILL = LAYER_W + 2 * COUNT_W;
  localparam int CTX_DECODE = CTX_SPILL + 1;
  localparam int CTX_BATCHED = CTX_SPILL + 3;
  localparam int CTX_LIVE = CTX_SPILL + 4;
  localparam int CTX_DECODE1 = CTX_SPILL + 6;
  localparam int CTX_ROWS1 = CTX_SPILL + 8;

  typedef enum logic [3:0] {
    SW_IDLE,
    SW_DRAIN,
    SW_SAVE,
    SW_SAVE_WAIT,
    SW_SAVE_END,
    SW_SWAP,
    SW_SHAPE,
    SW_SHAPE_WAIT,
    SW_TBL,
    SW_TBL_WAIT,
    SW_RESTORE,
    SW_RESTORE_WAIT,
    SW_RESUME,
    SW_BACK
  } sw_e;

  sw_e sw;
  logic in_sel;
  logic held_d;
  logic sel_d;
  logic other;
  logic go;
  logic park;
  logic free_pick;
  logic free_any;
  logic [RINGS-1:0][CTX_W-1:0] ctx;
  logic [COUNT_W-1:0] blk_row;
  logic [COUNT_W-1:0] blk_left;
  logic [BCOUNT_W-1:0] blk_rows;
  logic [1:0] settle;
  logic drained;
  logic issue_ok;

  // Table tag
  logic tag_valid;
  logic [TAG_W-1:0] tag;
  logic tbl_open;
  logic tag_match;
  logic [RINGS-1:0] park_layer;
  logic [COUNT_W-1:0] cur_rows;
  logic cur_decode;
  logic cur_batched;
  logic [SEQS-1:0] cur_live;
  logic [COUNT_W-1:0] cur_rows1;
  logic cur_decode1;
  logic [COUNT_W-1:0] range1_row;
  logic [COUNT_W-1:0] range1_rows;
  logic blk_seq;
  logic blk_more;

  // Waiting sessions. A parked job whose abort has been taken is no longer
  // waiting; its walker goes to the status write on its own.
  for (genvar r = 0; r < RINGS; r++) begin : g_wait
    assign waiting[r] = start_req[r] || (parked[r] && !fault[r]);
  end

  // A boundary parks only when we can take the switch on at once
  assign other = !run_sel;
  assign go = !waiting[other] || !held || (sw != SW_IDLE);
  assign job_bnd_go = go;
  assign layer_bnd_go = go;
  assign layer_bnd_park = !go;
  assign park = !go && (job_bnd_req || layer_bnd_req);

  // Free units: ring 0 first
  assign free_any = !held && (sw == SW_IDLE) && (waiting != '0);
  assign free_pick = !waiting[0];

  always_comb begin
    start_gnt = '0;
    if (free_any && start_req[free_pick]) start_gnt[free_pick] = 1'b1;
    if (sw == SW_SWAP && !halt && waiting[in_sel] && start_req[in_sel]) start_gnt[in_sel] = 1'b1;
  end

  assign swap = (sw == SW_SWAP) && !halt && waiting[in_sel];

  // Ownership of the units
  always_comb begin
    held_d = held;
    sel_d  = run_sel;
    if (release_units[run_sel] && held) held_d = 1'b0;
    if (free_any) begin
      held_d = 1'b1;
      sel_d  = free_pick;
    end
    if (swap) sel_d = in_sel;
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_own
    assign own[r] = held && (run_sel == 1'(r));
    assign own_next[r] = held_d && (sel_d == 1'(r));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      run_sel <= 1'b0;
    end else begin
      held <= held_d;
      run_sel <= sel_d;
    end
  end

  // Drain of the outgoing session
  assign drained  = dma_rd_idle && dma_wr_idle && panels_empty && tile_empty;

  // Blocks of at most 64 rows for the save and the restore
  assign blk_rows = (blk_left > COUNT_W'(BLOCK_MAX)) ? BCOUNT_W'(BLOCK_MAX) : BCOUNT_W'(blk_left);

  // Switch sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sw <= SW_IDLE;
      in_sel <= 1'b0;
      settle <= '0;
    end else begin
      case (sw)
        SW_IDLE: begin
          if (park) begin
            in_sel <= other;
            sw <= SW_DRAIN;
          end else if (free_any && !start_req[free_pick]) begin
            in_sel <= free_pick;
            sw <= SW_SHAPE;
          end
        end

        SW_DRAIN:
        if (halt) begin
          sw <= SW_IDLE;
        end else if (!waiting[in_sel]) begin
          sw <= SW_BACK;
        end else if (drained) begin
          sw <= park_layer[run_sel] ? SW_SAVE : SW_SWAP;
        end

        SW_SAVE:
        if (halt) sw <= SW_IDLE;
        else if (sw_spm_valid && spm_ready) sw <= SW_SAVE_WAIT;
        SW_SAVE_WAIT:
        if (halt) begin
          sw <= SW_IDLE;
        end else if (spm_done) begin
          settle <= 2'(SETTLE - 1);
          sw <= (blk_left == '0) ? SW_SAVE_END : SW_SAVE;
        end
        // Every save write answered. sn_spm ends a save a cycle after sn_dma
        // took its last beat, and sn_dma shows that beat on wr_idle by then.
        SW_SAVE_END:
        if (halt) begin
          sw <= SW_IDLE;
        end else if (settle != '0) begin
          settle <= settle - 1'b1;
        end else if (dma_rd_idle && dma_wr_idle) begin
          sw <= waiting[in_sel] ? SW_SWAP : SW_BACK;
        end

        SW_SWAP:
        if (halt) sw <= SW_IDLE;
        else if (!waiting[in_sel]) sw <= SW_BACK;
        else sw <= start_req[in_sel] ? SW_IDLE : SW_SHAPE;

        SW_SHAPE: sw <= halt ? SW_IDLE : SW_SHAPE_WAIT;
        SW_SHAPE_WAIT:
        if (halt) begin
          sw <= SW_IDLE;
        end else if (shape_done) begin
          if (!tag_match) sw <= SW_TBL;
          else sw <= park_layer[run_sel] ? SW_RESTORE : SW_RESUME;
        end

        SW_TBL:
        if (halt) sw <= SW_IDLE;
        else if (sw_wld_valid && wld_ready) sw <= SW_TBL_WAIT;
        SW_TBL_WAIT:
        if (halt) sw <= SW_IDLE;
        else if (wld_done) sw <= park_layer[run_sel] ? SW_RESTORE : SW_RESUME;

        SW_RESTORE:
        if (halt) sw <= SW_IDLE;
        else if (sw_spm_valid && spm_ready) sw <= SW_RESTORE_WAIT;
        SW_RESTORE_WAIT:
        if (halt) sw <= SW_IDLE;
        else if (spm_done) sw <= (blk_left == '0) ? SW_RESUME : SW_RESTORE;

        SW_RESUME: sw <= SW_IDLE;
        SW_BACK:   sw <= SW_IDLE;
        default:   sw <= SW_IDLE;
      endcase
    end
  end

  // Rows of the save and the restore: every window row of a prefill, the
  // last row alone of a cached decode. A batched job has a range for each
  // live sequence, and sequence 1's starts at X row C.
  assign cur_rows = resume_ctx[COUNT_W-1:0];
  assign cur_decode = resume_ctx[CTX_DECODE];
  assign cur_batched = resume_ctx[CTX_BATCHED];
  assign cur_live = resume_ctx[CTX_LIVE+:SEQS];
  assign cur_rows1 = resume_ctx[CTX_ROWS1+:COUNT_W];
  assign cur_decode1 = resume_ctx[CTX_DECODE1];
  assign range1_row = window + (cur_decode1 ? cur_rows1 - 1'b1 : '0);
  assign range1_rows = cur_decode1 ? COUNT_W'(1) : cur_rows1;

  always_ff @(posedge clk) begin
    if ((sw == SW_DRAIN) || (sw == SW_SHAPE_WAIT) || (sw == SW_TBL_WAIT)) begin
      blk_row  <= cur_decode ? cur_rows - 1'b1 : '0;
      blk_left <= cur_decode ? COUNT_W'(1) : cur_rows;
      blk_seq  <= 1'b0;
      blk_more <= cur_batched && cur_live[1];
      if (cur_batched && !cur_live[0]) begin
        blk_row  <= range1_row;
        blk_left <= range1_rows;
        blk_seq  <= 1'b1;
        blk_more <= 1'b0;
      end
    end else if (sw_spm_valid && spm_ready) begin
      blk_row  <= blk_row + COUNT_W'(blk_rows);
      blk_left <= blk_left - COUNT_W'(blk_rows);
      if (blk_more && (blk_left == COUNT_W'(blk_rows))) begin
        blk_row  <= range1_row;
        blk_left <= range1_rows;
        blk_seq  <= 1'b1;
        blk_more <= 1'b0;
      end
    end
  end

  // Operations of the switch. sn_spm takes a new operation only after the
  // cycle of its previous done, so each block waits in its WAIT state.
  assign sw_bus = (sw != SW_IDLE);
  assign issue_ok = !halt;
  assign sw_wld_valid = (sw == SW_TBL) && issue_ok;
  assign sw_spm_valid = ((sw == SW_SAVE) || (sw == SW_RESTORE)) && issue_ok;

  always_comb begin
    sw_op = '0;
    case (sw)
      SW_TBL:  sw_op.kind = OP_TBL_JOB;
      SW_SAVE, SW_RESTORE: begin
        sw_op.kind  = (sw == SW_SAVE) ? OP_SAVE : OP_RESTORE;
        sw_op.row   = blk_row[POS_W-1:0];
        sw_op.count = blk_rows;
        sw_op.seq   = blk_seq;
        sw_op.addr  = {save_addr[run_sel][ADDR_W-1:4], 4'b0};
      end
      default: ;
    endcase
  end

  assign shape_start = (sw == SW_SHAPE) && !halt;

  // Resume of the incoming session, or of the outgoing one when the
  // incoming went away before the swap
  always_comb begin
    job_resume   = '0;
    layer_resume = 1'b0;
    if ((sw == SW_RESUME) || (sw == SW_BACK)) begin
      if (park_layer[run_sel]) layer_resume = 1'b1;
      else job_resume[run_sel] = 1'b1;
    end
  end
  assign resume_ctx = ctx[run_sel];

  // Parked sessions and their layer contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked <= '0;
      park_layer <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (fault[r]) parked[r] <= 1'b0;
      end
      if (park) begin
        parked[run_sel] <= 1'b1;
        park_layer[run_sel] <= layer_bnd_req;
      end
      if ((sw == SW_RESUME) || (sw == SW_BACK)) parked[run_sel] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (park && layer_bnd_req) ctx[run_sel] <= park_ctx;
  end

  // Table tag
  assign tag_match = tag_valid && (tag == tag_of[run_sel]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
      tbl_open  <= 1'b0;
    end else if (tbl_take) begin
      tag_valid <= 1'b0;
      tbl_open  <= 1'b1;
    end else if (flush) begin
      tbl_open <= 1'b0;
    end else if (tbl_open && wld_done) begin
      tag_valid <= 1'b1;
      tbl_open  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_open && wld_done) tag <= tag_of[run_sel];
  end

endmodule
