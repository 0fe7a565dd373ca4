// Scratchpad model for sn_head: code buffer reads and X writes
module head_spm_model
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic lenient,
    input int ready_pct,
    sn_code_rd_if.spm code_rd,
    sn_vec_wr_if.spm vec_wr
);

  localparam int WORD_W = LANES * ACT_W;
  localparam int SLICE_BITS = TILE_COLS * CODE_W;

  typedef struct {
    logic [SLICE_BITS-1:0] code;
    logic [AMAX_W-1:0] amax;
    longint due;
  } rsp_t;

  typedef struct {
    logic [POS_W-1:0]   row;
    logic [VWORD_W-1:0] word;
    logic [WORD_W-1:0]  data;
  } x_exp_t;

  logic [SLICE_BITS-1:0] slices[int];
  logic [AMAX_W-1:0] maxima[int];
  x_exp_t x_expected[$];
  rsp_t pending[$];
  longint now;
  int checks;
  logic code_ready_q;
  logic rsp_valid_q;
  rsp_t rsp_q;
  logic wr_ready_q;

  function automatic void set_slice(input int slot, input int slice, input int amax,
                                    input logic [SLICE_BITS-1:0] code);
    slices[slot*64+slice] = code;
    maxima[slot] = AMAX_W'(amax);
  endfunction

  function automatic void expect_x(input int row, input int word, input logic [WORD_W-1:0] data);
    x_exp_t entry;
    entry.row  = POS_W'(row);
    entry.word = VWORD_W'(word);
    entry.data = data;
    x_expected.push_back(entry);
  endfunction

  assign code_rd.req_ready = code_ready_q;
  assign code_rd.rsp_valid = rsp_valid_q;
  assign code_rd.rsp_code = rsp_q.code;
  assign code_rd.rsp_amax = rsp_q.amax;
  assign vec_wr.ready = wr_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      now <= now + 1;
      if (!rst_n) checks <= 0;
      code_ready_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
      wr_ready_q   <= 1'b0;
      pending.delete();
    end else begin
      now <= now + 1;
      code_ready_q <= ($urandom_range(99) < ready_pct);
      wr_ready_q <= ($urandom_range(99) < ready_pct);

      if (code_rd.req_valid && code_rd.req_ready) begin
        rsp_t entry;
        int   key;
        key = int'(code_rd.req_slot) * 64 + int'(code_rd.req_slice);
        if (code_rd.req_region != CREG_CODEBUF) $fatal(1, "head read the F codes");
        if (!slices.exists(key)) begin
          $fatal(1, "read of unwritten slice %0d of slot %0d", code_rd.req_slice, code_rd.req_slot);
        end
        entry.code = slices[key];
        entry.amax = maxima[int'(code_rd.req_slot)];
        entry.due  = now + 1 + longint'($urandom_range(3));
        pending.push_back(entry);
      end

      if (pending.size() != 0 && pending[0].due <= now) begin
        rsp_q <= pending.pop_front();
        rsp_valid_q <= 1'b1;
      end else begin
        rsp_valid_q <= 1'b0;
      end

      if (vec_wr.valid && vec_wr.ready && !lenient) begin
        x_exp_t want;
        if (vec_wr.region != VREG_X) $fatal(1, "head wrote region %0d", vec_wr.region);
        if (x_expected.size() == 0) $fatal(1, "unexpected X write word %0d", vec_wr.word);
        want = x_expected.pop_front();
        if (want.row != vec_wr.row || want.word != vec_wr.word || want.data != vec_wr.data) begin
          $fatal(1, "X mismatch: row %0d word %0d got %h, want row %0d word %0d %h", vec_wr.row,
                 vec_wr.word, vec_wr.data, want.row, want.word, want.data);
        end
        checks <= checks + 1;
      end
    end
  end

endmodule
