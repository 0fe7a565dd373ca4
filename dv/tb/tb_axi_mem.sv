// AXI4 slave memory for the top-level testbench

module tb_axi_mem
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // write address
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic        awvalid,
    output logic        awready,

    // write data
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wvalid,
    output logic         wready,

    // write response
    output logic [3:0] bid,
    output logic [1:0] bresp,
    output logic       bvalid,
    input  logic       bready,

    // read address
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic        arvalid,
    output logic        arready,

    // read data
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    logic [31:0] address;
    int unsigned beats;
    int unsigned beat;
    logic [1:0] resp;
    logic [31:0] err_first;
    logic [31:0] err_last;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned due;
  } response_t;

  typedef struct {
    logic [1:0] resp;
    logic [31:0] first;
    logic [31:0] last;
    bit on_read;
    bit by_beat;
    int remaining;
    int skip;
  } fault_t;

  typedef struct {
    logic [127:0] data;
    logic [127:0] mask;
    bit writable;
  } kv_rule_t;

  logic [127:0] lines[bit [27:0]];
  kv_rule_t kv_rules[bit [27:0]];
  bit kv_written[bit [27:0]];

  burst_t read_queue[$];
  burst_t write_queue[$];
  response_t b_queue[$];
  fault_t faults[$];

  int unsigned rd_lat = 20;
  int unsigned lat_jitter = 0;
  int unsigned r_gap_pct = 0;
  int unsigned bp_pct = 0;
  int unsigned w_bp_pct = 0;
  int unsigned aw_hold = 0;
  int unsigned aw_waited = 0;
  int unsigned b_delay = 0;

  longint unsigned cycle = 0;
  longint unsigned last_read_due = 0;
  longint unsigned bytes_read = 0;
  longint unsigned bytes_written = 0;
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  int unsigned fault_hits = 0;
  bit random_ids = 1'b0;
  longint unsigned kv_beats_checked = 0;
  int unsigned kv_write_errors = 0;

  // The bus draws come from a generator of our own, seeded from +seed. We do
  // not use $urandom because Verilator's X randomization draws from the same
  // stream, and a coverage build draws there differently from a plain one.
  longint unsigned draw_state = 64'd1;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) draw_state = longint'(unsigned'(seed));
    void'($value$plusargs("rd_lat=%d", rd_lat));
    void'($value$plusargs("lat_jitter=%d", lat_jitter));
    void'($value$plusargs("r_gap_pct=%d", r_gap_pct));
    void'($value$plusargs("bp_pct=%d", bp_pct));
    // Without +w_bp_pct the write readies draw from bp_pct like the others.
    w_bp_pct = bp_pct;
    void'($value$plusargs("w_bp_pct=%d", w_bp_pct));
    void'($value$plusargs("aw_hold=%d", aw_hold));
    b_delay = bp_pct == 0 && w_bp_pct == 0 ? 0 : 8;
    void'($value$plusargs("b_delay=%d", b_delay));
    random_ids = $test$plusargs("random_ids");
  end

  // file helpers

  // Returns the number of lines read, or -1 when the file cannot be opened.
  function automatic int load(string path);
    int fd;
    int count;
    string text;
    logic [31:0] address;
    logic [127:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    count = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      if ($sscanf(text, "%h %h", address, value) != 2) continue;
      lines[address[31:4]] = swap_bytes(value);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  function automatic int load_faults(string path);
    int fd;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        text, fd
    ) > 0) begin
      add_fault(text);
    end
    $fclose(fd);
    return faults.size();
  endfunction

  // one line of errors.txt, a comment or a short line is passed over
  function automatic void add_fault(string text);
    string  words [$];
    fault_t fault;
    split_words(text, words);
    if (words.size() < 4 || words[0][0] == "#") return;
    fault.resp = words[0] == "DECERR" ? RESP_DECERR : RESP_SLVERR;
    fault.first = 32'(hex_value(words[1]));
    fault.last = 32'(hex_value(words[2]));
    fault.on_read = words[3] == "R" || words[3] == "RBEAT";
    fault.by_beat = words[3] == "RBEAT";
    fault.remaining = words.size() > 4 ? int'(decimal_value(words[4])) : -1;
    fault.skip = words.size() > 5 ? int'(decimal_value(words[5])) : 0;
    faults.push_back(fault);
    $display("[axi_mem] %s on %s bursts touching %08h..%08h%s%s", words[0], words[3], fault.first,
             fault.last, words.size() > 4 ? $sformatf(", first %0d only", fault.remaining) : "",
             fault.skip != 0 ? $sformatf(" after %0d clean ones", fault.skip) : "");
  endfunction

  // K/V lines

  // A line that the job loop never spills may not be written at all. Any
  // other line is written once per job, with its record under the mask,
  // because each position is spilled by one step only and a spill copies
  // finished records.
  function automatic void kv_rule(logic [31:0] address, logic [127:0] data, logic [127:0] mask,
                                  bit writable);
    kv_rules[address[31:4]] = '{data: data, mask: mask, writable: writable};
  endfunction

  function automatic void check_kv_write(logic [27:0] index, logic [127:0] value);
    kv_rule_t rule;
    string problem;
    if (!kv_rules.exists(index)) return;
    rule = kv_rules[index];
    kv_beats_checked++;
    if (!rule.writable) problem = "a line that no step spills";
    else if (kv_written.exists(index)) problem = "a second write to the line";
    else if (((value ^ rule.data) & rule.mask) != 0)
      problem = {
        $sformatf("%032h, expected %032h", swap_bytes(value), swap_bytes(rule.data)),
        $sformatf(" under mask %032h", swap_bytes(rule.mask))
      };
    else problem = "";
    kv_written[index] = 1'b1;
    if (problem == "") return;
    if (kv_write_errors++ < 8)
      $display("[axi_mem] cycle %0d: K/V write to %08h: %s", cycle, {index, 4'h0}, problem);
  endfunction

  function automatic logic [127:0] peek(logic [31:0] address);
    return lines.exists(address[31:4]) ? lines[address[31:4]] : '0;
  endfunction

  // Every fault range is inclusive at both ends. A counted fault expires after
  // answering that many bursts, so a later job can read the same bytes cleanly.
  // A fault with a skip count first lets that many bursts through with OKAY.
  // An RBEAT fault answers only the beats inside its range, the others of the
  // burst get OKAY.
  function automatic logic [1:0] burst_resp(logic [31:0] address, int unsigned beats, bit on_read,
                                            output logic [31:0] err_first,
                                            output logic [31:0] err_last);
    longint unsigned first = longint'(address);
    longint unsigned last = first + 16 * beats - 1;
    err_first = '0;
    err_last  = '1;
    foreach (faults[i]) begin
      if (faults[i].on_read != on_read || faults[i].remaining == 0) continue;
      if (last < longint'(faults[i].first) || first > longint'(faults[i].last)) continue;
      if (faults[i].skip > 0) begin
        faults[i].skip--;
        continue;
      end
      if (faults[i].remaining > 0) faults[i].remaining--;
      fault_hits++;
      if (faults[i].by_beat) begin
        err_first = faults[i].first;
        err_last  = faults[i].last;
      end
      $display("[axi_mem] cycle %0d: %s burst at %08h answered with %s", cycle,
               string'(on_read ? "read" : "write"), address,
               string'(faults[i].resp == RESP_DECERR ? "DECERR" : "SLVERR"));
      return faults[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic bit beat_in_fault(burst_t burst);
    logic [31:0] address = burst.address + 16 * burst.beat;
    return address + 15 >= burst.err_first && address <= burst.err_last;
  endfunction

  // splitmix64
  function automatic int unsigned draw();
    longint unsigned mixed;
    draw_state += 64'h9e37_79b9_7f4a_7c15;
    mixed = draw_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63:32];
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent != 0 && (draw() % 100) < percent;
  endfunction

  function automatic int unsigned outstanding_reads();
    return read_queue.size();
  endfunction

  function automatic int unsigned outstanding_writes();
    return write_queue.size() + b_queue.size();
  endfunction

  // channel engine

  always @(posedge clk) begin
    burst_t burst;
    response_t response;
    logic [27:0] index;
    logic [127:0] merged;

    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      kv_written.delete();
      aw_waited = 0;
      b_queue.delete();
      last_read_due = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rresp   <= RESP_OKAY;
      rdata   <= '0;
      rid     <= '0;
      bvalid  <= 1'b0;
      bresp   <= RESP_OKAY;
      bid     <= '0;
    end else begin
      cycle++;

      // read address
      if (arvalid && arready) begin
        burst.address = araddr;
        burst.beats = int'(arlen) + 1;
        burst.beat = 0;
        burst.resp = burst_resp(araddr, burst.beats, 1'b1, burst.err_first, burst.err_last);
        burst.due = cycle + rd_lat + (lat_jitter == 0 ? 0 : draw() % (lat_jitter + 1));
        if (burst.due < last_read_due) burst.due = last_read_due;
        last_read_due = burst.due;
        read_queue.push_back(burst);
        read_bursts++;
      end
      arready <= !chance(bp_pct);

      // read data, in request order
      if (rvalid && rready) begin
        bytes_read += 16;
        read_queue[0].beat++;
        if (read_queue[0].beat == read_queue[0].beats) void'(read_queue.pop_front());
      end
      if (!rvalid || rready) begin
        if (read_queue.size() != 0 && read_queue[0].due <= cycle && !chance(r_gap_pct)) begin
          burst = read_queue[0];
          rdata  <= peek(burst.address + 16 * burst.beat);
          rresp  <= beat_in_fault(burst) ? burst.resp : RESP_OKAY;
          rlast  <= burst.beat + 1 == burst.beats;
          rid    <= random_ids ? 4'(draw()) : 4'd0;
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      // write address
      if (awvalid && awready) begin
        burst.address = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.beat = 0;
        burst.resp = burst_resp(awaddr, burst.beats, 1'b0, burst.err_first, burst.err_last);
        burst.due = 0;
        write_queue.push_back(burst);
        write_bursts++;
      end
      // The draw comes first so that +aw_hold leaves the random stream alone.
      aw_waited = awvalid && !awready ? aw_waited + 1 : 0;
      awready <= !chance(w_bp_pct) && aw_waited >= aw_hold;

      // write data, a burst that gets an error response is dropped
      if (wvalid && wready) begin
        bytes_written += 16;
        burst  = write_queue[0];
        index  = 28'((burst.address + 16 * burst.beat) >> 4);
        merged = peek({index, 4'h0});
        for (int i = 0; i < 16; i++) if (wstrb[i]) merged[8*i+:8] = wdata[8*i+:8];
        check_kv_write(index, merged);
        if (burst.resp == RESP_OKAY) lines[index] = merged;
        write_queue[0].beat++;
        if (write_queue[0].beat == burst.beats) begin
          response.resp = burst.resp;
          response.due  = cycle + (b_delay == 0 ? 0 : draw() % (b_delay + 1));
          b_queue.push_back(response);
          void'(write_queue.pop_front());
        end
      end

      // W is taken only behind an accepted address
      wready <= write_queue.size() != 0 && !chance(w_bp_pct);

      // write response
      if (bvalid && bready) void'(b_queue.pop_front());
      if (!bvalid || bready) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
          bresp  <= b_queue[0].resp;
          bid    <= random_ids ? 4'(draw()) : 4'd0;
          bvalid <= 1'b1;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
