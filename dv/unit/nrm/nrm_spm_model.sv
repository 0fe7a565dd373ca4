// Scratchpad model for sn_nrm: vector reads and writes, code writes, checks
module nrm_spm_model
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic lenient,
    input int ready_pct,
    sn_vec_rd_if.spm vec_rd,
    sn_vec_wr_if.spm vec_wr,
    sn_code_wr_if.spm code_wr
);

  localparam int WORD_W = LANES * ACT_W;

  typedef struct {
    logic [WORD_W-1:0] data;
    longint due;
  } rsp_t;

  typedef struct {
    logic [POS_W-1:0]   row;
    logic [VWORD_W-1:0] word;
    logic [WORD_W-1:0]  data;
  } h_exp_t;

  typedef struct {
    logic [LANES*CODE_W-1:0] code;
    logic [AMAX_W-1:0] amax;
  } code_exp_t;

  logic [WORD_W-1:0] vmem[int];
  int f_reads[longint];
  longint epoch;
  h_exp_t h_expected[$];
  code_exp_t code_expected[int];
  int checks;

  rsp_t pending[$];
  longint now;
  logic rd_ready_q;
  logic wr_ready_q;
  logic code_ready_q;
  logic rsp_valid_q;
  logic [WORD_W-1:0] rsp_data_q;

  function automatic int vkey(input int region, input int row, input int word);
    return region * 65536 + row * 256 + word;
  endfunction

  function automatic int ckey(input int region, input int slot, input int word);
    return region * 65536 + slot * 256 + word;
  endfunction

  function automatic void load(input int region, input int row, input int word,
                               input logic [WORD_W-1:0] data);
    vmem[vkey(region, row, word)] = data;
  endfunction

  function automatic void expect_h(input int row, input int word, input logic [WORD_W-1:0] data);
    h_exp_t entry;
    entry.row  = POS_W'(row);
    entry.word = VWORD_W'(word);
    entry.data = data;
    h_expected.push_back(entry);
  endfunction

  function automatic void expect_code(input int region, input int slot, input int word,
                                      input int amax, input logic [LANES*CODE_W-1:0] code);
    code_exp_t entry;
    entry.code = code;
    entry.amax = AMAX_W'(amax);
    code_expected[ckey(region, slot, word)] = entry;
  endfunction

  function automatic void start_op();
    epoch++;
  endfunction

  function automatic int outstanding();
    return h_expected.size() + code_expected.num();
  endfunction

  assign vec_rd.req_ready = rd_ready_q;
  assign vec_rd.rsp_valid = rsp_valid_q;
  assign vec_rd.rsp_data = rsp_data_q;
  assign vec_wr.ready = wr_ready_q;
  assign code_wr.ready = code_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      now <= now + 1;
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
      code_ready_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      pending.delete();
      if (!rst_n) checks <= 0;
    end else begin
      now <= now + 1;
      rd_ready_q <= ($urandom_range(99) < ready_pct);
      wr_ready_q <= ($urandom_range(99) < ready_pct);
      code_ready_q <= ($urandom_range(99) < ready_pct);

      // H writes, checked in order
      if (vec_wr.valid && vec_wr.ready && lenient) begin
        vmem[vkey(int'(vec_wr.region), int'(vec_wr.row), int'(vec_wr.word))] = vec_wr.data;
      end else if (vec_wr.valid && vec_wr.ready) begin
        h_exp_t want;
        if (vec_wr.region != VREG_H) $fatal(1, "nrm wrote region %0d", vec_wr.region);
        if (h_expected.size() == 0) $fatal(1, "unexpected H write word %0d", vec_wr.word);
        want = h_expected.pop_front();
        if (want.row != vec_wr.row || want.word != vec_wr.word || want.data != vec_wr.data) begin
          $fatal(1, "H mismatch: row %0d word %0d got %h, want row %0d word %0d %h", vec_wr.row,
                 vec_wr.word, vec_wr.data, want.row, want.word, want.data);
        end
        checks <= checks + 1;
        vmem[vkey(int'(vec_wr.region), int'(vec_wr.row), int'(vec_wr.word))] = vec_wr.data;
      end

      // Code writes
      if (code_wr.valid && code_wr.ready && !lenient) begin
        int key;
        code_exp_t want;
        key = ckey(int'(code_wr.region), int'(code_wr.slot), int'(code_wr.word));
        if (!code_expected.exists(key)) begin
          $fatal(1, "unexpected code write region %0d slot %0d word %0d", code_wr.region,
                 code_wr.slot, code_wr.word);
        end
        want = code_expected[key];
        if (!code_wr.amax_valid || want.code != code_wr.code || want.amax != code_wr.amax) begin
          $fatal(1, "code mismatch: slot %0d word %0d got %h m %0d, want %h m %0d", code_wr.slot,
                 code_wr.word, code_wr.code, code_wr.amax, want.code, want.amax);
        end
        // F codes land on the slot's own values, so both passes must have read the word
        if (code_wr.region == CREG_FCODES) begin
          longint fkey;
          fkey = epoch * 65536 + longint'(code_wr.slot) * 256 + longint'(code_wr.word);
          if (!f_reads.exists(fkey) || f_reads[fkey] < 2) begin
            $fatal(1, "F code word %0d of slot %0d written before its values were read",
                   code_wr.word, code_wr.slot);
          end
        end
        code_expected.delete(key);
        checks <= checks + 1;
      end

      // Reads see every write accepted before them
      if (vec_rd.req_valid && vec_rd.req_ready) begin
        int   key;
        rsp_t entry;
        key = vkey(int'(vec_rd.req_region), int'(vec_rd.req_row), int'(vec_rd.req_word));
        if (!vmem.exists(key)) begin
          $fatal(1, "read of unwritten word: region %0d row %0d word %0d", vec_rd.req_region,
                 vec_rd.req_row, vec_rd.req_word);
        end
        if (vec_rd.req_region == VREG_F) begin
          longint fkey;
          fkey = epoch * 65536 + longint'(vec_rd.req_row) * 256 + longint'(vec_rd.req_word);
          f_reads[fkey] = f_reads.exists(fkey) ? f_reads[fkey] + 1 : 1;
        end
        entry.data = vmem[key];
        entry.due  = now + 1 + longint'($urandom_range(3));
        pending.push_back(entry);
      end

      if (pending.size() != 0 && pending[0].due <= now) begin
        rsp_t entry;
        entry = pending.pop_front();
        rsp_valid_q <= 1'b1;
        rsp_data_q  <= entry.data;
      end else begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

endmodule
