// Memory model behind sn_dma for sn_head: realigned reads with latency,
// logit writes checked against the rows of the operation, random stalls on
// every channel
module head_mem_model
  import sn_pkg::*;
#(
    parameter int MEM_WORDS = 1 << 21
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input int latency,
    input int ready_pct,
    sn_dma_rd_if.dma rd,
    sn_dma_wr_if.dma wr
);

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic last;
    longint due;
  } beat_t;

  logic [31:0] mem[MEM_WORDS];
  beat_t beats[$];
  longint now;
  logic rd_ready_q;
  logic data_valid_q;
  logic [BEAT_W-1:0] data_q;
  logic data_last_q;
  logic wr_req_ready_q;
  logic wr_data_ready_q;
  logic wr_open;
  int wr_word;
  int wr_left;
  int read_requests;

  // Traffic tags and logit rows of the running operation
  src_e rd_src_want;
  int row_base[2];
  src_e row_src[2];
  int row_bytes;
  int rows;
  int wr_requests;
  int wr_beats_seen[2];

  function automatic void load(input string path);
    $readmemh(path, mem);
  endfunction

  function automatic logic [31:0] peek(input int byte_addr);
    return mem[byte_addr/4];
  endfunction

  // A single row must come as one request for the whole row, as in 1.1
  function automatic void expect_rows(input src_e read_src, input int count, input int base0,
                                      input int base1, input src_e src0, input src_e src1,
                                      input int bytes);
    rd_src_want = read_src;
    rows = count;
    row_base[0] = base0;
    row_base[1] = base1;
    row_src[0] = src0;
    row_src[1] = src1;
    row_bytes = bytes;
    wr_requests = 0;
    wr_beats_seen[0] = 0;
    wr_beats_seen[1] = 0;
  endfunction

  function automatic void check_write(input int addr, input int beats, input src_e src);
    int row;
    row = -1;
    for (int r = 0; r < rows; r++) begin
      if (addr >= row_base[r] && addr + 16 * beats <= row_base[r] + row_bytes) row = r;
    end
    if (row < 0) $fatal(1, "write of %0d beats at %h outside the logit rows", beats, addr);
    if (src != row_src[row]) $fatal(1, "write at %h tagged %0d, want %0d", addr, src, row_src[row]);
    if (rows == 1 && (addr != row_base[0] || 16 * beats != row_bytes)) begin
      $fatal(1, "single row written as %0d beats at %h", beats, addr);
    end
    wr_beats_seen[row] += beats;
    wr_requests++;
  endfunction

  assign rd.req_ready = rd_ready_q;
  assign rd.data_valid = data_valid_q;
  assign rd.data = data_q;
  assign rd.data_last = data_last_q;
  assign rd.data_err = 1'b0;
  assign wr.req_ready = wr_req_ready_q && !wr_open;
  assign wr.data_ready = wr_data_ready_q && wr_open;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      now <= now + 1;
      rd_ready_q <= 1'b0;
      data_valid_q <= 1'b0;
      data_last_q <= 1'b0;
      wr_req_ready_q <= 1'b0;
      wr_data_ready_q <= 1'b0;
      wr_open <= 1'b0;
      read_requests <= 0;
      beats.delete();
    end else begin
      now <= now + 1;
      rd_ready_q <= ($urandom_range(99) < ready_pct);
      wr_req_ready_q <= ($urandom_range(99) < ready_pct);
      wr_data_ready_q <= ($urandom_range(99) < ready_pct);

      // Reads: word 0 of the request lands in bits 31:0 of the first beat
      if (rd.req_valid && rd.req_ready) begin
        int words;
        int first;
        int count;
        if (rd.req_addr[1:0] != 2'b00) $fatal(1, "read address %h not word aligned", rd.req_addr);
        if (rd.req_src != rd_src_want) begin
          $fatal(1, "read at %h tagged %0d, want %0d", rd.req_addr, rd.req_src, rd_src_want);
        end
        words = int'(rd.req_words);
        first = int'(rd.req_addr >> 2);
        count = (words + 3) / 4;
        if (first + words > MEM_WORDS) $fatal(1, "read past the memory model");
        for (int b = 0; b < count; b++) begin
          beat_t beat;
          beat.data = '0;
          for (int lane = 0; lane < 4; lane++) begin
            if (4 * b + lane < words) beat.data[32*lane+:32] = mem[first+4*b+lane];
          end
          beat.last = (b == count - 1);
          beat.due  = now + longint'(latency);
          beats.push_back(beat);
        end
        read_requests <= read_requests + 1;
      end

      // Other clients take some data cycles
      if (beats.size() != 0 && beats[0].due <= now && $urandom_range(99) < 85) begin
        beat_t beat;
        beat = beats.pop_front();
        data_valid_q <= 1'b1;
        data_q <= beat.data;
        data_last_q <= beat.last;
      end else begin
        data_valid_q <= 1'b0;
        data_last_q  <= 1'b0;
      end

      // Writes
      if (wr.req_valid && wr.req_ready) begin
        if (wr.req_addr[3:0] != 4'd0) $fatal(1, "write address %h not aligned", wr.req_addr);
        if (wr.req_beats == '0) $fatal(1, "empty write request");
        check_write(int'(wr.req_addr), int'(wr.req_beats), wr.req_src);
        wr_open <= 1'b1;
        wr_word <= int'(wr.req_addr >> 2);
        wr_left <= int'(wr.req_beats);
      end
      if (wr.data_valid && wr.data_ready) begin
        if (wr.strb != '1) $fatal(1, "logit beat with partial strobes");
        if (wr.data_last != (wr_left == 1)) $fatal(1, "data_last on the wrong beat");
        for (int lane = 0; lane < 4; lane++) mem[wr_word+lane] <= wr.data[32*lane+:32];
        wr_word <= wr_word + 4;
        wr_left <= wr_left - 1;
        if (wr_left == 1) wr_open <= 1'b0;
      end
    end
  end

endmodule
