// Top-level testbench of sn_top

`timescale 1ns / 1ps

`ifdef TB_STUB
`define TB_DUT tb_stub_engine
`else
`define TB_DUT sn_top
`endif

module tb_top
  import tb_pkg::*;
#(
    parameter int C_CAP = 256,
    parameter int H_CAP = 16,
    parameter int F_CAP = 1376,
    parameter int P_ROPE_CAP = 256
);

  localparam logic [31:0] ID_VALUE = 32'h534E5055;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_RING_BASE = 12'h010;
  localparam logic [11:0] REG_RING_SIZE = 12'h014;
  localparam logic [11:0] REG_RING_TAIL = 12'h018;
  localparam logic [11:0] REG_RING_HEAD = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_ERR_CODE = 12'h028;
  localparam logic [11:0] REG_ERR_DETAIL = 12'h02C;
  localparam logic [11:0] REG_ERR_SLOT = 12'h030;
  localparam logic [11:0] REG_COUNTERS = 12'h040;
  localparam logic [11:0] REG_CTRL1 = 12'h088;
  localparam logic [11:0] REG_STATUS1 = 12'h08C;
  localparam logic [11:0] REG_RING1_BASE = 12'h090;
  localparam logic [11:0] REG_RING1_SIZE = 12'h094;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [7:0] CODE_OK = 8'd1;
  localparam logic [7:0] CODE_BAD_DESCRIPTOR = 8'd2;
  localparam logic [7:0] CODE_BAD_TOKEN = 8'd3;
  localparam logic [7:0] CODE_AXI_DECERR = 8'd6;
  localparam logic [7:0] CODE_ABORTED = 8'd7;
  localparam int RESET_CYCLES = 4;
  localparam int APB_TIMEOUT = 64;
  localparam int MISMATCH_PRINTS = 50;
  localparam realtime SETTLE = 0.5ns;
  localparam longint unsigned RACE_WAIT = 2_000_000;
  localparam int RACE_SETTLE = 256;

  // clock and reset

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // APB

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // AXI

  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic irq;

  `TB_DUT #(
      .C_CAP(C_CAP),
      .H_CAP(H_CAP),
      .F_CAP(F_CAP),
      .P_ROPE_CAP(P_ROPE_CAP)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .irq(irq)
  );

  tb_axi_mem memory (
      .clk(clk),
      .rst_n(rst_n),
      .awaddr(awaddr),
      .awlen(awlen),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .araddr(araddr),
      .arlen(arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  int unsigned axi_errors;
  int unsigned apb_errors;
  int unsigned reads_peak;

  tb_axi_chk axi_check (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot(awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot(arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready),
      .errors(axi_errors),
      .reads_peak(reads_peak)
  );

  tb_apb_chk apb_check (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pready(pready),
      .errors(apb_errors)
  );

  // test state

  string case_dir = ".";
  string program_lines[$];
  string failure = "";
  bit finishing = 1'b0;
  bit abort_program = 1'b0;
  bit reset_done = 1'b0;
  bit read_counters = 1'b0;
  bit log_writes = 1'b0;
  bit log_reads = 1'b0;
  longint unsigned reset_at = 0;
  longint unsigned reset_at_write = 0;
  int unsigned reset_hold = RESET_CYCLES;
  int unsigned first_reset_hold = 0;
  int unsigned first_reset_edges = 0;
  bit first_reset_over = 1'b0;
  bit reset_at_rd_err = 1'b0;
  longint error_edge = -1;
  bit error_reset_checked = 1'b0;
  longint unsigned max_cycles = 50_000_000;
  longint unsigned max_rd_bytes = 0;
  longint unsigned min_rd_bytes = 0;
  longint unsigned max_wr_bytes = 0;
  longint unsigned doorbell_cycle = 0;
  longint unsigned read_mark = 0;
  longint unsigned write_mark = 0;
  int unsigned irq_waits = 0;
  int outcome_code = -1;
  logic [31:0] ring_base = '0;
  logic [15:0] ring_size = '0;
  logic [31:0] ring1_base = '0;
  logic [15:0] ring1_size = '0;
  string first_access = "";
  logic [2:0] pprot_value = '0;
  logic [31:0] aw_watch = '0;
  bit aw_watch_hit = 1'b0;
  longint unsigned aw_watch_cycle = 0;
  int unsigned min_reads_open = 0;
  bit counter_check = 1'b0;
  bit busy_check = 1'b0;
  longint access_cycle = 0;
  longint abort_access[2] = '{-1, -1};
  longint busy_low = -1;
  longint busy_high = -1;
  bit busy_range = 1'b0;

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
    $display("[tb] cycle %0d: %s", cycle, reason);
  endfunction

  // files

  function automatic void load_program(string path);
    int fd;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      while (text.len() != 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == "\r"))
      text = text.substr(0, text.len() - 2);
      program_lines.push_back(text);
    end
    $fclose(fd);

    // ring placement for naming mismatches, even when the program stops early
    foreach (program_lines[i]) begin
      string words[$];
      split_words(program_lines[i], words);
      if (words.size() < 3 || words[0] != "W") continue;
      if (hex_value(words[1]) == 128'(REG_RING_BASE))
        ring_base = 32'(hex_value(words[2])) & 32'hFFFF_FFC0;
      if (hex_value(words[1]) == 128'(REG_RING_SIZE)) ring_size = 16'(hex_value(words[2]));
      if (hex_value(words[1]) == 128'(REG_RING1_BASE))
        ring1_base = 32'(hex_value(words[2])) & 32'hFFFF_FFC0;
      if (hex_value(words[1]) == 128'(REG_RING1_SIZE)) ring1_size = 16'(hex_value(words[2]));
    end
  endfunction

  function automatic void load_meta(string path);
    int fd;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fgets(
        text, fd
    ) > 0) begin
      if (text.len() >= 10 && text.substr(0, 9) == "counters=1") read_counters = 1'b1;
      if (text.len() > 12 && text.substr(0, 11) == "busy_cycles=") begin
        busy_low  = longint'(decimal_value(text.substr(12, text.len() - 1)));
        busy_high = busy_low;
      end

      // an aborted job gives a range
      if (text.len() > 16 && text.substr(0, 15) == "busy_cycles_min=")
        busy_low = longint'(decimal_value(text.substr(16, text.len() - 1)));
      if (text.len() > 16 && text.substr(0, 15) == "busy_cycles_max=")
        busy_high = longint'(decimal_value(text.substr(16, text.len() - 1)));

      // a fault or data shared between the rings, where the range stands as given
      if (text.len() >= 12 && text.substr(0, 11) == "busy_range=1") busy_range = 1'b1;
    end
    $fclose(fd);
  endfunction

  // APB master

  // Every task here is entered and left just after a falling edge. Inputs to
  // the engine change there, and its outputs are sampled a quarter period
  // later, once they have settled on the new inputs.
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error, output bit ok);
    int waited;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strobe : 4'h0;
    pprot = pprot_value;
    ok = 1'b0;
    read_data = '0;
    error = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    for (waited = 0;; waited++) begin
      #(SETTLE);
      if (pready) break;
      @(negedge clk);
      if (abort_program) return;
      if (waited == APB_TIMEOUT) begin
        fail($sformatf("APB access to %03h got no PREADY", address));
        psel = 1'b0;
        penable = 1'b0;
        return;
      end
    end
    read_data = prdata;
    error = pslverr;
    ok = 1'b1;
    access_cycle = longint'(cycle);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] value, output bit ok);
    bit error;
    apb_access(1'b0, address, 32'h0, 4'h0, value, error, ok);
    if (ok && error) begin
      fail($sformatf("read of %03h returned PSLVERR", address));
      ok = 1'b0;
    end
  endtask

  task automatic dump_registers();
    logic [11:0] addresses[11] = '{
        REG_CTRL,
        REG_STATUS,
        REG_RING_BASE,
        REG_RING_SIZE,
        REG_RING_TAIL,
        REG_RING_HEAD,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_ERR_CODE,
        REG_ERR_DETAIL,
        REG_ERR_SLOT
    };
    string names[11] = '{
        "CTRL",
        "STATUS",
        "RING_BASE",
        "RING_SIZE",
        "RING_TAIL",
        "RING_HEAD",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "ERR_CODE",
        "ERR_DETAIL",
        "ERR_SLOT"
    };
    logic [31:0] value;
    bit error;
    bit ok;
    foreach (addresses[i]) begin
      apb_access(1'b0, addresses[i], 32'h0, 4'h0, value, error, ok);
      if (!ok) return;
      $display("[tb]   %-10s = %08h", names[i], value);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      if (abort_program) return;
    end
  endtask

  task automatic drive_setup(input bit write, input logic [11:0] address, input logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'h0;
    pstrb = write ? 4'hF : 4'h0;
    pprot = pprot_value;
  endtask

  // A RESET line can hold one APB access in the reset pulse. DURING starts its
  // setup phase in the second reset cycle, ACROSS one cycle before rst_n
  // falls, so that the engine samples the setup phase out of reset. The access
  // phase lasts until rst_n rises, and PREADY must stay low all along.
  task automatic pulse_reset(input int hold, input string mode, input bit write,
                             input logic [11:0] address, input logic [31:0] data,
                             input string where, output bit ok);
    ok = 1'b1;
    if (mode == "ACROSS") begin
      drive_setup(write, address, data);
      @(negedge clk);
      penable = 1'b1;
    end else begin
      psel = 1'b0;
      penable = 1'b0;
    end
    rst_n = 1'b0;
    $display("[tb] cycle %0d: %s, %0d read and %0d write bursts in flight", cycle, where,
             memory.outstanding_reads(), memory.outstanding_writes());

    for (int i = 0; i < hold; i++) begin
      if (mode == "DURING" && i == 1) drive_setup(write, address, data);
      if (mode == "DURING" && i == 2) penable = 1'b1;
      #(SETTLE);
      if (pready && ok) begin
        fail($sformatf(
             "%s: PREADY high in reset cycle %0d with psel=%0b penable=%0b", where, i, psel, penable
             ));
        ok = 1'b0;
      end
      @(negedge clk);
    end

    // the next program line starts in the first cycle after reset
    rst_n = 1'b1;
    abort_access = '{-1, -1};
    psel = 1'b0;
    penable = 1'b0;
    read_mark = memory.bytes_read;
    write_mark = memory.bytes_written;
  endtask

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && awaddr == aw_watch) begin
      aw_watch_hit   = 1'b1;
      aw_watch_cycle = cycle;
    end
  end

  // bursts in an address range, and the last handshake on any AXI channel

  bit burst_watch = 1'b0;
  bit burst_watch_read = 1'b0;
  bit burst_watch_touch = 1'b0;
  logic [31:0] burst_watch_first = '0;
  logic [31:0] burst_watch_last = '0;
  int unsigned burst_watch_hits = 0;
  logic [31:0] burst_watch_address = '0;
  longint unsigned last_handshake = 0;
  logic [31:0] last_read_address = '0;
  logic [31:0] last_write_address = '0;
  longint unsigned last_read_cycle = 0;
  longint unsigned last_write_cycle = 0;

  always @(posedge clk) begin
    logic [31:0] address;
    logic [31:0] last;
    bit taken;
    if (rst_n) begin
      if ((arvalid && arready) || (awvalid && awready) || (rvalid && rready) ||
          (wvalid && wready) || (bvalid && bready))
        last_handshake = cycle;
      if (arvalid && arready) begin
        last_read_address = araddr;
        last_read_cycle   = cycle;
        if (log_reads)
          $display(
              "[tb] cycle %0d (doorbell +%0d): read burst %08h, %0d beats",
              cycle,
              cycle - doorbell_cycle,
              araddr,
              int'(arlen) + 1
          );
      end
      if (awvalid && awready) begin
        last_write_address = awaddr;
        last_write_cycle   = cycle;
      end
      taken   = burst_watch_read ? arvalid && arready : awvalid && awready;
      address = burst_watch_read ? araddr : awaddr;
      last    = address + 32'(16 * (int'(burst_watch_read ? arlen : awlen) + 1) - 1);
      if (burst_watch && taken && (burst_watch_touch ? address <= burst_watch_last &&
          last >= burst_watch_first : address >= burst_watch_first &&
          address <= burst_watch_last)) begin
        burst_watch_hits++;
        burst_watch_address = address;
      end
    end
  end

  function automatic bit descriptor_address(logic [31:0] address);
    longint offset = longint'(address) - longint'(ring_base);
    return offset >= 0 && offset < 64 * longint'(ring_size) && offset % 64 < 48;
  endfunction

  // Slots of both rings. A job is known by its key, ring << 16 | slot.

  function automatic logic [31:0] ring_base_of(int ring);
    return ring == 0 ? ring_base : ring1_base;
  endfunction

  function automatic int slot_of(int ring, logic [31:0] address, output int offset);
    longint distance = longint'(address) - longint'(ring_base_of(ring));
    longint slots = ring == 0 ? longint'(ring_size) : longint'(ring1_size);
    offset = -1;
    if (distance < 0 || distance >= 64 * slots) return -1;
    offset = int'(distance % 64);
    return int'(distance / 64);
  endfunction

  function automatic int status_key(logic [31:0] address);
    int offset;
    int slot;
    for (int ring = 0; ring < 2; ring++) begin
      slot = slot_of(ring, address, offset);
      if (slot >= 0 && offset == 48) return ring << 16 | slot;
    end
    return -1;
  endfunction

  function automatic int descriptor_ring(logic [31:0] address);
    int offset;
    for (int ring = 0; ring < 2; ring++) begin
      if (slot_of(ring, address, offset) >= 0 && offset < 48) return ring;
    end
    return -1;
  endfunction

  function automatic logic [31:0] status_address(int key);
    return ring_base_of(key >> 16) + 32'(64 * (key & 'hFFFF) + 48);
  endfunction

  function automatic string key_name(int key);
    return (key >> 16) == 0 ? $sformatf("slot %0d", key & 'hFFFF) :
        $sformatf("ring 1 slot %0d", key & 'hFFFF);
  endfunction

  // IRQ_STATUS and error log clears against the completion

  // A RACE line writes IRQ_STATUS or ERR_CODE in a chosen cycle after the
  // status write of a job, with only the job's bit enabled onto irq. The job
  // completes two cycles after its status write response, or four after an
  // error response, and irq follows in the next cycle.
  typedef struct {
    logic [11:0] register;
    longint write_edge;
    longint response_edge;
    logic [1:0] response;
    longint first_high;
    longint last_high;
    longint watch_end;
    bit kept;
  } race_t;

  longint status_response_edge = -1;
  logic [1:0] status_response = RESP_OKAY;
  logic [7:0] status_response_code = '0;
  logic [31:0] status_response_address = '0;

  race_t races[$];
  bit race_watch = 1'b0;
  longint race_first = -1;
  longint race_last = -1;

  always @(posedge clk) begin
    if (race_watch && irq) begin
      if (race_first < 0) race_first = longint'(cycle);
      race_last = longint'(cycle);
    end
  end

  // host program

  task automatic run_command(input int number, input string text, output bit ok);
    string words[$];
    string command;
    string where;
    logic [31:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] value;
    longint unsigned limit;
    longint unsigned start;
    bit error;
    bit done;
    int fields;

    ok = 1'b1;
    split_words(text, words);
    if (words.size() == 0 || words[0][0] == "#") return;

    // ?CODE runs the rest of the line only when the last OUTCOME found CODE
    if (words[0][0] == "?") begin
      if (outcome_code < 0 || words.size() < 2) begin
        fail($sformatf("apb.txt line %0d '%s': guard without an OUTCOME or a command", number, text
             ));
        ok = 1'b0;
        return;
      end
      if (decimal_value(words[0].substr(1, words[0].len() - 1)) != longint'(outcome_code)) return;
      void'(words.pop_front());
    end
    command = words[0];
    fields = words.size();
    address = fields > 1 ? 32'(hex_value(words[1])) : '0;
    data = fields > 2 ? 32'(hex_value(words[2])) : '0;
    mask = fields > 3 ? 32'(hex_value(words[3])) : '1;
    limit = fields > 1 ? decimal_value(words[1]) : 0;
    where = number == 0 ? $sformatf("+first_access '%s'", text) :
        $sformatf("apb.txt line %0d '%s'", number, text);

    case (command)
      "W", "WE", "WP": begin
        if (fields < 3 || (command == "WP" && fields < 4)) begin
          fail($sformatf("%s: missing operand", where));
          ok = 1'b0;
          return;
        end
        apb_access(1'b1, address[11:0], data, command == "WP" ? mask[3:0] : 4'hF, value, error,
                   done);
        if (!done) begin
          ok = 1'b0;
          return;
        end
        if (error != (command != "W")) begin
          fail($sformatf("%s: PSLVERR=%0b", where, error));
          ok = 1'b0;
          return;
        end
        if (command == "W") begin
          if (log_writes)
            $display(
                "[tb] cycle %0d (doorbell +%0d): APB write %03h %08h",
                cycle,
                cycle - doorbell_cycle,
                address[11:0],
                data
            );
          if (address[11:0] == REG_RING_TAIL) doorbell_cycle = cycle;
          if (address[11:0] == REG_RING_BASE) ring_base = {data[31:6], 6'h0};
          if (address[11:0] == REG_RING_SIZE) ring_size = data[15:0];
          if (address[11:0] == REG_RING1_BASE) ring1_base = {data[31:6], 6'h0};
          if (address[11:0] == REG_RING1_SIZE) ring1_size = data[15:0];
          if (address[11:0] == REG_CTRL && data[2]) begin
            read_mark  = memory.bytes_read;
            write_mark = memory.bytes_written;
          end
          if (address[11:0] == REG_CTRL && data[1]) abort_access[0] = access_cycle;
          if (address[11:0] == REG_CTRL1 && data[1]) abort_access[1] = access_cycle;
        end
      end

      "R", "RE": begin
        if (fields < 3) begin
          fail($sformatf("%s: missing operand", where));
          ok = 1'b0;
          return;
        end
        apb_access(1'b0, address[11:0], 32'h0, 4'h0, value, error, done);
        if (!done) begin
          ok = 1'b0;
          return;
        end
        if (error != (command == "RE")) begin
          fail($sformatf("%s: PSLVERR=%0b", where, error));
          ok = 1'b0;
          return;
        end
        if (((value ^ data) & mask) != 0) begin
          fail($sformatf("%s: read %08h", where, value));
          ok = 1'b0;
          return;
        end
      end

      "WAIT_IRQ": begin
        start = cycle;
        for (longint unsigned waited = 0;; waited++) begin
          @(negedge clk);
          if (abort_program) return;
          if (irq) break;
          if (waited >= limit) begin
            fail($sformatf("%s: no interrupt after %0d cycles", where, limit));
            dump_registers();
            ok = 1'b0;
            return;
          end
        end
        irq_waits++;
        $display("METRIC job_cycles%s=%0d", irq_waits == 1 ? "" : $sformatf("_%0d", irq_waits),
                 cycle - doorbell_cycle);
      end

      // OUTCOME address code...: the code in the status block at address must
      // be one of the list, and it selects the ?CODE lines that follow
      "OUTCOME": begin
        logic [127:0] status;
        if (fields < 3) begin
          fail($sformatf("%s: expected OUTCOME status_address code...", where));
          ok = 1'b0;
          return;
        end
        status = memory.peek(address);
        outcome_code = -1;
        for (int i = 2; i < fields; i++) begin
          if (longint'(status[31:0]) == longint'(decimal_value(words[i])))
            outcome_code = int'(status[31:0]);
        end
        if (outcome_code < 0) begin
          fail($sformatf("%s: the status block holds code %0d", where, status[31:0]));
          ok = 1'b0;
          return;
        end
        $display("[tb] cycle %0d: status block at %08h holds code %0d", cycle, address,
                 outcome_code);
        $display("METRIC outcome_code=%0d", outcome_code);
      end

      // WAIT_IDLE limit [status...]: STATUS, or each status register given,
      // with BUSY and PENDING at 0
      "WAIT_IDLE": begin
        logic [11:0] status_registers[$];
        for (int i = 2; i < fields; i++) status_registers.push_back(12'(hex_value(words[i])));
        if (status_registers.size() == 0) status_registers.push_back(REG_STATUS);
        start = cycle;
        foreach (status_registers[i]) begin
          forever begin
            apb_read(status_registers[i], value, done);
            if (!done) begin
              ok = 1'b0;
              return;
            end
            if (value[1:0] == 2'b00) break;
            if (cycle - start > limit) begin
              fail($sformatf(
                   "%s: %03h still %08h after %0d cycles", where, status_registers[i], value, limit
                   ));
              dump_registers();
              ok = 1'b0;
              return;
            end
            wait_cycles(8);
            if (abort_program) return;
          end
        end
      end

      // WAIT_ABORT limit: every ring written ABORT since the last WAIT_ABORT
      // reads BUSY 0 at the latest limit cycles after the access cycle of its
      // ABORT. Its STATUS is read back to back until then.
      "WAIT_ABORT": begin
        bit rings_left[2];
        for (int ring = 0; ring < 2; ring++) rings_left[ring] = abort_access[ring] >= 0;
        if (!rings_left[0] && !rings_left[1]) begin
          fail($sformatf("%s: no ABORT written before it", where));
          ok = 1'b0;
          return;
        end
        while (rings_left[0] || rings_left[1]) begin
          for (int ring = 0; ring < 2; ring++) begin
            if (!rings_left[ring]) continue;
            apb_read(ring == 0 ? REG_STATUS : REG_STATUS1, value, done);
            if (!done) begin
              ok = 1'b0;
              return;
            end
            if (!value[0]) begin
              rings_left[ring] = 1'b0;
              $display("[tb] cycle %0d: ring %0d written ABORT in cycle %0d reads BUSY 0",
                       access_cycle, ring, abort_access[ring]);
              $display("METRIC abort_ring%0d_cycles=%0d", ring, access_cycle - abort_access[ring]);
            end else if (access_cycle >= abort_access[ring] + longint'(limit)) begin
              fail($sformatf(
                   "%s: ring %0d BUSY still 1 in cycle %0d, %0d cycles after its ABORT",
                   where,
                   ring,
                   access_cycle,
                   access_cycle - abort_access[ring]
                   ));
              dump_registers();
              ok = 1'b0;
              return;
            end
          end
        end
        abort_access = '{-1, -1};
      end

      "RNZ", "RNE": begin
        if (fields < (command == "RNE" ? 3 : 2)) begin
          fail($sformatf("%s: missing operand", where));
          ok = 1'b0;
          return;
        end
        if (command == "RNZ") begin
          mask = fields > 2 ? data : '1;
          data = '0;
        end
        apb_read(address[11:0], value, done);
        if (!done) begin
          ok = 1'b0;
          return;
        end
        if (((value ^ data) & mask) == 0) begin
          fail($sformatf("%s: read %08h", where, value));
          ok = 1'b0;
          return;
        end
      end

      "IRQ": begin
        if (fields != 2 || (words[1] != "0" && words[1] != "1")) begin
          fail($sformatf("%s: expected IRQ 0 or IRQ 1", where));
          ok = 1'b0;
          return;
        end
        #(SETTLE);
        if (irq !== (words[1] == "1")) begin
          fail($sformatf("%s: irq is %0b", where, irq));
          ok = 1'b0;
        end
        @(negedge clk);
      end

      "RESET": begin
        string mode = fields > 2 ? words[2] : "";
        bit write = fields > 3 && words[3] == "W";
        bit access_ok = fields == 2 || (fields == 5 && words[3] == "R") ||
            (fields == 6 && words[3] == "W");
        bit mode_ok = fields == 2 || mode == "ACROSS" || (mode == "DURING" && limit >= 3);
        if (limit == 0 || !access_ok || !mode_ok) begin
          fail($sformatf("%s: expected RESET cycles [DURING|ACROSS W address data|R address]", where
               ));
          ok = 1'b0;
          return;
        end
        address = fields > 4 ? 32'(hex_value(words[4])) : '0;
        data = fields > 5 ? 32'(hex_value(words[5])) : '0;
        pulse_reset(int'(limit), mode, write, address[11:0], data, where, ok);
      end

      "WAIT_AW": begin
        if (fields < 3) begin
          fail($sformatf("%s: missing operand", where));
          ok = 1'b0;
          return;
        end
        limit = decimal_value(words[2]);
        aw_watch = address;
        aw_watch_hit = 1'b0;
        for (longint unsigned waited = 0;; waited++) begin
          @(negedge clk);
          if (abort_program) return;
          if (aw_watch_hit) break;
          if (waited >= limit) begin
            fail($sformatf("%s: no write burst at %08h after %0d cycles", where, address, limit));
            dump_registers();
            ok = 1'b0;
            return;
          end
        end
      end

      // WAIT_BURST AR|AW first last count limit counts bursts that start in
      // the range, WAIT_TOUCH bursts that touch it
      "WAIT_BURST", "WAIT_TOUCH": begin
        if (fields != 6 || (words[1] != "AR" && words[1] != "AW")) begin
          fail($sformatf("%s: expected %s AR|AW first last count limit", where, command));
          ok = 1'b0;
          return;
        end
        burst_watch_touch = command == "WAIT_TOUCH";
        burst_watch_read = words[1] == "AR";
        burst_watch_first = 32'(hex_value(words[2]));
        burst_watch_last = 32'(hex_value(words[3]));
        burst_watch_hits = 0;
        burst_watch = 1'b1;
        limit = decimal_value(words[5]);
        for (longint unsigned waited = 0;; waited++) begin
          @(negedge clk);
          if (abort_program) return;
          if (burst_watch_hits >= int'(decimal_value(words[4]))) break;
          if (waited >= limit) begin
            burst_watch = 1'b0;
            fail($sformatf(
                 "%s: %0d bursts in the range after %0d cycles", where, burst_watch_hits, limit));
            dump_registers();
            ok = 1'b0;
            return;
          end
        end
        burst_watch = 1'b0;
        $display("[tb] cycle %0d: %s burst %0d at %08h in %08h..%08h", cycle, words[1],
                 burst_watch_hits, burst_watch_address, burst_watch_first, burst_watch_last);
      end

      // WAIT_QUIET cycles limit: no handshake on any AXI channel for that long
      "WAIT_QUIET": begin
        longint unsigned quiet;
        if (fields != 3) begin
          fail($sformatf("%s: expected WAIT_QUIET cycles limit", where));
          ok = 1'b0;
          return;
        end
        quiet = limit;
        limit = decimal_value(words[2]);
        start = cycle;
        forever begin
          @(negedge clk);
          if (abort_program) return;
          if (cycle - last_handshake > quiet) break;
          if (cycle - start >= limit) begin
            fail($sformatf("%s: the bus was never quiet for %0d cycles", where, quiet));
            ok = 1'b0;
            return;
          end
        end
        $display("[tb] cycle %0d: no AXI handshake since cycle %0d", cycle, last_handshake);
      end

      "DELAY": begin
        wait_cycles(int'(limit));
      end

      // WAIT_RNE address data mask limit: read until the value differs from data under mask
      "WAIT_RNE": begin
        if (fields != 5) begin
          fail($sformatf("%s: expected WAIT_RNE address data mask limit", where));
          ok = 1'b0;
          return;
        end
        limit = decimal_value(words[4]);
        start = cycle;
        forever begin
          apb_read(address[11:0], value, done);
          if (!done) begin
            ok = 1'b0;
            return;
          end
          if (((value ^ data) & mask) != 0) break;
          if (cycle - start > limit) begin
            fail($sformatf("%s: still %08h after %0d cycles", where, value, limit));
            dump_registers();
            ok = 1'b0;
            return;
          end
          wait_cycles(8);
          if (abort_program) return;
        end
      end

      "RACE": begin
        race_t race;
        longint unsigned offset;
        logic [31:0] status_address;
        if (fields != 5) begin
          fail($sformatf("%s: expected RACE register data status_address offset", where));
          ok = 1'b0;
          return;
        end
        status_address = 32'(hex_value(words[3]));
        offset = decimal_value(words[4]);
        if (address[11:0] != REG_IRQ_STATUS && address[11:0] != REG_ERR_CODE) begin
          fail($sformatf("%s: only IRQ_STATUS and ERR_CODE can be raced", where));
          ok = 1'b0;
          return;
        end
        if (offset < 2) begin
          fail($sformatf("%s: the write needs two cycles after the status write", where));
          ok = 1'b0;
          return;
        end

        race_first = -1;
        race_last = -1;
        race_watch = 1'b1;
        aw_watch = status_address;
        aw_watch_hit = 1'b0;
        for (longint unsigned waited = 0; !aw_watch_hit; waited++) begin
          @(negedge clk);
          if (abort_program) return;
          if (waited >= RACE_WAIT) begin
            fail($sformatf("%s: no status write after %0d cycles", where, RACE_WAIT));
            ok = 1'b0;
            return;
          end
        end

        // setup phase in the cycle before the write edge
        race.write_edge = longint'(aw_watch_cycle + offset);
        while (longint'(cycle) < race.write_edge - 1) @(negedge clk);
        apb_access(1'b1, address[11:0], data, 4'hF, value, error, done);
        if (!done || error || longint'(cycle) != race.write_edge + 1) begin
          fail($sformatf("%s: write not taken at edge %0d", where, race.write_edge));
          ok = 1'b0;
          return;
        end

        wait_cycles(RACE_SETTLE);
        race_watch = 1'b0;
        race.watch_end = longint'(cycle) - 1;
        apb_read(address[11:0], value, done);
        if (!done) begin
          ok = 1'b0;
          return;
        end
        if (status_response_address != status_address ||
            status_response_edge <= longint'(aw_watch_cycle)) begin
          fail($sformatf(
               "%s: the status write got no response within %0d cycles", where, RACE_SETTLE));
          ok = 1'b0;
          return;
        end
        race.register = address[11:0];
        race.response_edge = status_response_edge;
        race.response = status_response;
        race.first_high = race_first;
        race.last_high = race_last;
        race.kept = (value & data) != 0;
        if (race.register == REG_ERR_CODE && race.kept &&
            value[8:0] != {status_response != RESP_OKAY, status_response_code})
          fail($sformatf(
               "%s: ERR_CODE %08h, the status write carried code %0d with response %0d",
               where,
               value,
               status_response_code,
               status_response
               ));
        races.push_back(race);
        $display(
            "[tb] race: %03h written at edge %0d, status response %0d at %0d, irq high from %0d to %0d, %0s",
            race.register, race.write_edge, race.response, race.response_edge, race.first_high,
            race.last_high, race.kept ? "kept" : "cleared");
      end

      default: begin
        fail($sformatf("%s: unknown command", where));
        ok = 1'b0;
      end
    endcase
  endtask

  task automatic run_program(output bit ok);
    ok = 1'b1;
    foreach (program_lines[i]) begin
      run_command(i + 1, program_lines[i], ok);
      if (!ok || abort_program) return;
    end
  endtask

  // reset

  // rst_n rises together with the setup phase of an ID read, or of the
  // +first_access command, so the access falls in the first cycle after reset.
  task automatic reset_engine(input int hold);
    logic [31:0] value;
    bit error;
    bit ok;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    abort_access = '{-1, -1};
    read_mark = memory.bytes_read;
    write_mark = memory.bytes_written;
    if (first_access != "") begin
      run_command(0, first_access, ok);
      return;
    end
    apb_access(1'b0, REG_ID, 32'h0, 4'h0, value, error, ok);
    if (!ok || error || value != ID_VALUE)
      fail($sformatf(
           "ID read in the first cycle after reset: ok=%0b pslverr=%0b data=%08h", ok, error, value
           ));
  endtask

  always @(posedge clk) begin
    bit error_beat;
    error_beat = rst_n && rvalid && rready && rresp != RESP_OKAY;
    if (reset_at_rd_err && error_reset_checked && error_beat)
      fail("read error beat after the reset, the job after it must run clean");
    if (!reset_done && !abort_program && ((reset_at != 0 && cycle == reset_at) ||
        (reset_at_write != 0 && memory.write_bursts == reset_at_write) ||
        (reset_at_rd_err && error_beat))) begin
      abort_program = 1'b1;
      if (reset_at_rd_err) begin
        error_edge = longint'(cycle);
        $display("[tb] cycle %0d: read beat answered with RRESP=%0d", cycle, rresp);
      end
      $display("[tb] cycle %0d: reset with %0d read and %0d write bursts in flight", cycle,
               memory.outstanding_reads(), memory.outstanding_writes());
      $display("METRIC reset_reads_in_flight=%0d", memory.outstanding_reads());
      $display("METRIC reset_writes_in_flight=%0d", memory.outstanding_writes());
    end
  end

  // The reset must take exactly the reset_hold edges after the error beat,
  // or the test would pass on a weaker case than it is named for.
  always @(posedge clk) begin
    longint distance;
    distance = longint'(cycle) - error_edge;
    if (error_edge >= 0 && !error_reset_checked && distance > 0) begin
      if (rst_n != (distance > longint'(reset_hold))) begin
        fail($sformatf(
             "rst_n sampled %0b on edge %0d after the read error beat, low on edges 1 to %0d expected",
             rst_n,
             distance,
             reset_hold
             ));
        error_reset_checked = 1'b1;
      end else if (distance > longint'(reset_hold)) begin
        error_reset_checked = 1'b1;
        $display("[tb] cycle %0d: rst_n sampled low on edges 1 to %0d after the error beat", cycle,
                 reset_hold);
      end
    end
  end

  // power-up reset length
  always @(posedge clk) begin
    if (!first_reset_over && !rst_n) first_reset_edges++;
    else first_reset_over = 1'b1;
  end

  // memory model empty after every reset, one edge long included
  logic rst_n_before = 1'b1;

  always @(posedge clk) begin
    if (rst_n && !rst_n_before && (memory.outstanding_reads() != 0 ||
        memory.outstanding_writes() != 0 || rvalid || bvalid))
      fail($sformatf(
           "memory model still holds %0d read and %0d write bursts after reset, rvalid=%0b bvalid=%0b",
           memory.outstanding_reads(),
           memory.outstanding_writes(),
           rvalid,
           bvalid
           ));
    rst_n_before = rst_n;
  end

  // result compare

  function automatic int descriptor_word(int ring, int slot, int word);
    logic [127:0] line = memory.peek(ring_base_of(ring) + 64 * slot + 16 * (word / 4));
    return line[32*(word%4)+:32];
  endfunction

  // Names what a word of memory holds, from the descriptors in the ring and
  // the sequence blocks of batched jobs. A word of the token sequence gives
  // its first token index instead.
  function automatic string locate(logic [31:0] address, output longint token);
    string found;
    token = -1;
    for (int ring = 0; ring < 2; ring++) begin
      int slots = ring == 0 ? int'(ring_size) : int'(ring1_size);
      for (int slot = 0; slot < slots && slot < 4096; slot++) begin
        int mode = descriptor_word(ring, slot, 0) & 'hFF;
        int vocabulary = descriptor_word(ring, slot, 2) & 'hFFFF;
        logic [31:0] counts = descriptor_word(ring, slot, 4);
        logic [31:0] tokens = descriptor_word(ring, slot, 6);
        logic [31:0] logits = descriptor_word(ring, slot, 7);
        logic [31:0] block = descriptor_word(ring, slot, 11);
        logic [127:0] entry;
        longint offset;
        string name = key_name(ring << 16 | slot);

        offset = longint'(address) - longint'(ring_base_of(ring) + 64 * slot);
        if (offset >= 0 && offset < 64)
          return offset < 48 ? $sformatf(
              "%s descriptor byte %0d", name, offset
          ) : $sformatf(
              "%s status word %0d", name, (offset - 48) / 4
          );
        if (vocabulary == 0) continue;

        found = locate_sequence(address, name, mode, vocabulary, counts, tokens, logits, token);
        if (found != "") return found;
        if ((mode != 3 && mode != 4) || block[3:0] != 0) continue;
        entry = memory.peek(block);
        name = {name, " sequence 1"};
        found = locate_sequence(address, name, mode, vocabulary, entry[31:0], entry[63:32],
                                entry[95:64], token);
        if (found != "") return found;
      end
    end
    return "";
  endfunction

  function automatic string locate_sequence(
      logic [31:0] address, string name, int mode, int vocabulary, logic [31:0] counts,
      logic [31:0] tokens, logic [31:0] logits, output longint token);
    longint prompt = longint'(counts[15:0]);
    longint count = longint'(counts[31:16]);
    longint rows = mode == 2 ? prompt - 1 : count;
    longint offset = longint'(address) - longint'(logits);
    token = -1;
    if (offset >= 0 && offset < 4 * vocabulary * rows)
      return $sformatf(
          "%s logit row %0d index %0d",
          name,
          offset / (4 * vocabulary),
          (offset % (4 * vocabulary)) / 4
      );
    offset = longint'(address) - longint'(tokens);
    if (offset >= 0 && offset < 2 * (prompt + count + 8)) begin
      token = offset / 2;
      return $sformatf("%s token", name);
    end
    return "";
  endfunction

  function automatic int compare_memory(output int compared);
    int fd;
    int mismatches;
    string text;
    string name;
    logic [31:0] address;
    logic [127:0] expected;
    logic [127:0] mask;
    logic [127:0] actual;
    logic [127:0] difference;
    longint token;
    string words[$];
    compared = 0;
    mismatches = 0;
    fd = $fopen({case_dir, "/expect.hex"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/expect.hex", case_dir));
      return 0;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      split_words(text, words);
      if (words.size() < 2 || words[0][0] == "#") continue;
      address = 32'(hex_value(words[0]));
      expected = swap_bytes(hex_value(words[1]));
      mask = words.size() > 2 ? swap_bytes(hex_value(words[2])) : '1;
      actual = memory.peek(address);
      difference = (actual ^ expected) & mask;
      compared++;
      if (difference == 0) continue;
      mismatches++;
      if (mismatches > MISMATCH_PRINTS) continue;
      $display("[tb] mismatch at %08h: expected %032h got %032h", address, swap_bytes(expected),
               swap_bytes(actual));
      for (int word = 0; word < 4; word++) begin
        if (difference[32*word+:32] == 0) continue;
        name = locate(address + 4 * word, token);
        if (name == "") continue;
        if (token < 0) begin
          $display("[tb]   %08h %s: expected %0d (%08h) got %0d (%08h)", address + 4 * word, name,
                   $signed(expected[32*word+:32]), expected[32*word+:32],
                   $signed(actual[32*word+:32]), actual[32*word+:32]);
          continue;
        end
        for (int half = 0; half < 2; half++) begin
          if (difference[32*word+16*half+:16] == 0) continue;
          $display("[tb]   %08h %s %0d: expected %0d (%04h) got %0d (%04h)",
                   address + 4 * word + 2 * half, name, token + half,
                   expected[32*word+16*half+:16], expected[32*word+16*half+:16],
                   actual[32*word+16*half+:16], actual[32*word+16*half+:16]);
        end
      end
    end
    $fclose(fd);
    if (mismatches > MISMATCH_PRINTS)
      $display("[tb] %0d more mismatching lines not shown", mismatches - MISMATCH_PRINTS);
    return mismatches;
  endfunction

  // status counts against the bus

  // A JOB line of results.txt gives a job's buffers and the range its
  // GENERATED and SCORED may take. clean.hex holds those buffers as the
  // fault-free run leaves them.
  typedef struct {
    int slot;
    int mode;
    logic [31:0] tokens;
    int prompt;
    int count;
    logic [31:0] logits;
    int row_bytes;
    int rows;
    logic [31:0] kv;
    longint kv_bytes;
    int generated_low;
    int generated_high;
    int scored_low;
    int scored_high;
    int ring;
    int key;
    bit layer_switch;
    logic [31:0] save;
    longint save_bytes;
    logic [31:0] rand_words;
    longint rand_bytes;
    logic [31:0] image;
    longint image_bytes;
    longint trit_offset;
    longint layer_bytes;
    int layers;
    longint embed_offset;
    longint embed_bytes;
    int context_tokens;
    longint norm_offset;
    longint norm_bytes;
    bit image_shared;
    int batch_sequence;
    int other_steps;
    int token_writes;
  } job_t;

  typedef struct {
    logic [31:0] address;
    int unsigned beats;
    bit status;
    logic [7:0] code;
    int owner;
  } write_burst_t;

  // BUSY, RING_HEAD and irq from the ports

  // With +cycle_check the testbench keeps its own STATUS, RING_HEAD,
  // IRQ_STATUS and CNT_CYCLES from the APB accesses and the status write
  // responses, by the completion and counter rules of the interface
  // specification, and compares every STATUS and RING_HEAD read and irq in
  // every cycle.
  localparam int PORT_REPORTS = 4;

  bit cycle_check = 1'b0;
  bit port_busy = 1'b0;
  logic [15:0] port_head = '0;
  logic [15:0] port_tail = '0;
  logic [15:0] port_size = '0;
  bit port_enable = 1'b0;
  logic [1:0] port_irq_status = '0;
  logic [1:0] port_irq_enable = '0;
  logic [1:0] port_irq_set = '0;
  longint port_first = -1;
  longint port_last = -1;
  longint port_idle_from = 0;
  longint port_idle_doorbell = -1;
  bit port_doorbell_start = 1'b0;
  bit port_descriptor_seen = 1'b0;
  longint unsigned port_cycles = 0;
  int unsigned port_jobs = 0;
  int unsigned port_doorbell_jobs = 0;
  int unsigned port_reports = 0;

  function automatic void port_fail(string reason);
    if (port_reports >= PORT_REPORTS) return;
    port_reports++;
    fail(reason);
  endfunction

  function automatic void port_reset();
    port_busy = 1'b0;
    port_head = '0;
    port_tail = '0;
    port_size = '0;
    port_enable = 1'b0;
    port_irq_status = '0;
    port_irq_enable = '0;
    port_irq_set = '0;
    port_first = -1;
    port_last = -1;
    port_idle_from = 0;
    port_idle_doorbell = -1;
    port_descriptor_seen = 1'b0;
    port_cycles = 0;
  endfunction

  // One clock edge, closing cycle c. Everything sampled here is the value of
  // cycle c, and what changes at the edge is applied last.
  // Cycles from a status write response to the job's last BUSY cycle
  function automatic int completion_lag(logic [1:0] resp);
    return resp == RESP_OKAY ? 2 : 4;
  endfunction

  function automatic void port_step(bit response, logic [1:0] resp, logic [7:0] code);
    longint c = longint'(cycle);
    bit access = psel && penable && pready;
    logic [11:0] offset = {paddr[11:2], 2'b00};
    bit idle;
    logic [1:0] expected;
    logic [1:0] clear;

    // reads and irq of cycle c
    if (access && !pwrite && offset == REG_STATUS) begin
      expected = {port_head != port_tail, port_busy};
      if (prdata[1:0] != expected)
        port_fail($sformatf(
                  "STATUS read in cycle %0d gave BUSY %0b PENDING %0b, the ports give %0b %0b",
                  c,
                  prdata[0],
                  prdata[1],
                  expected[0],
                  expected[1]
                  ));
    end
    if (access && !pwrite && offset == REG_RING_HEAD && prdata[15:0] != port_head)
      port_fail(
          $sformatf(
          "RING_HEAD read in cycle %0d gave %0d, the ports give %0d", c, prdata[15:0], port_head));
    if (irq !== ((port_irq_status & port_irq_enable) != 0))
      port_fail($sformatf(
                "irq %0b in cycle %0d, IRQ_STATUS %02b and IRQ_ENABLE %02b give %0b",
                irq,
                c,
                port_irq_status,
                port_irq_enable,
                !irq
                ));
    if (port_busy) port_cycles++;

    // descriptor request
    if (arvalid && descriptor_address(araddr) && !port_descriptor_seen) begin
      if (!port_busy) begin
        port_fail($sformatf("descriptor request at %08h in cycle %0d, STATUS.BUSY is 0", araddr, c
                  ));
      end else if (port_doorbell_start) begin
        port_doorbell_jobs++;
        if (c != port_first + 3)
          port_fail($sformatf(
                    "descriptor arvalid first in cycle %0d, the doorbell in %0d gives %0d",
                    c,
                    port_first - 2,
                    port_first + 3
                    ));
      end
      port_descriptor_seen = 1'b1;
    end

    // status write response: the last BUSY cycle follows 2 or 4 cycles later
    if (response) begin
      port_irq_set = code == CODE_OK ? 2'b01 : 2'b10;
      if (resp != RESP_OKAY) port_irq_set |= 2'b10;
      if (!port_busy || port_last >= 0)
        port_fail($sformatf("status write response in cycle %0d with no job waiting for one", c));
      else port_last = c + completion_lag(resp);
    end

    // completion, or a slot taken on the register values of cycle c
    clear = access && pwrite && pstrb == 4'hF && offset == REG_IRQ_STATUS ? pwdata[1:0] : 2'b00;
    idle  = !port_busy;
    if (port_busy && c == port_last) begin
      port_irq_status = (port_irq_status & ~clear) | port_irq_set;
      port_busy = 1'b0;
      port_head = port_size == 0 ? '0 : 16'((32'(port_head) + 1) % 32'(port_size));
      port_idle_from = c + 2;
      port_last = -1;
      port_jobs++;
      if (!port_descriptor_seen)
        port_fail($sformatf("job ending in cycle %0d read no descriptor", c));
      port_descriptor_seen = 1'b0;
    end else begin
      port_irq_status &= ~clear;
      if (!port_busy && c >= port_idle_from && port_enable && port_head != port_tail) begin
        port_busy = 1'b1;
        port_first = c + 1;
        port_doorbell_start = port_idle_doorbell == c - 1;
        port_descriptor_seen = 1'b0;
      end
    end

    // APB write taken at this edge
    if (access && pwrite && pstrb == 4'hF) begin
      case (offset)
        // An aborted job ends on its status write response like any other,
        // so ABORT only clears ENABLE here, also when bit 0 is written as 1.
        REG_CTRL: begin
          port_enable = pwdata[0] && !pwdata[1];
          if (pwdata[2]) port_cycles = 0;
        end
        REG_RING_BASE, REG_RING_SIZE: begin
          if (!port_enable && idle) begin
            if (offset == REG_RING_SIZE) port_size = pwdata[15:0];
            port_head = '0;
            port_tail = '0;
          end
        end
        REG_RING_TAIL: begin
          if (pwdata[15:0] < port_size) begin
            port_tail = pwdata[15:0];
            if (idle) port_idle_doorbell = c;
          end
        end
        REG_IRQ_ENABLE: port_irq_enable = pwdata[1:0];
        default: ;
      endcase
    end
  endfunction

  localparam int JOB_FIELDS = 31;
  localparam int BATCH_JOB_FIELDS = 33;

  job_t jobs[$];
  bit session_fields = 1'b0;
  bit job_closed[int];
  logic [127:0] clean_lines[bit [27:0]];
  logic [127:0] start_lines[bit [27:0]];

  // bursts by stage, and the strobes of every answered beat
  write_burst_t writes_open[$];
  write_burst_t writes_waiting[$];
  logic [31:0] beat_lines[$];
  logic [15:0] beat_strobes[$];
  int unsigned write_beat = 0;
  longint unsigned data_writes_open = 0;
  longint unsigned data_writes_owned[2] = '{0, 0};
  logic [15:0] answered_okay[bit [27:0]];
  logic [15:0] answered_error[bit [27:0]];
  logic [127:0] status_issued[int];
  bit status_failed[int];
  int unsigned order_reports = 0;
  int unsigned strobe_reports = 0;
  int unsigned kv_reads_checked = 0;
  int unsigned kv_read_reports = 0;
  longint unsigned kv_write_stretch = 0;
  longint unsigned kv_write_stretch_max = 0;
  longint unsigned kv_read_gap = 0;
  longint unsigned kv_read_gap_max = 0;
  bit kv_read_gap_void = 1'b0;

  // the code of a job's status block, or of the beat issued when its write failed
  function automatic logic [31:0] job_code(int key);
    logic [127:0] status = memory.peek(status_address(key));
    if (status_failed.exists(key) && status_failed[key]) status = status_issued[key];
    return status[31:0];
  endfunction

  function automatic void load_results(string path);
    int fd;
    int count;
    string text;
    string words[$];
    job_t job;
    logic [31:0] address;
    logic [127:0] value;

    fd = $fopen({path, "/results.txt"}, "r");
    if (fd == 0) begin
      $display("[tb] no results.txt in the case, status counts are not checked");
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      split_words(text, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (words[0] != "JOB" || (words.size() != 15 && words.size() != JOB_FIELDS &&
                                words.size() != BATCH_JOB_FIELDS)) begin
        fail($sformatf("results.txt: cannot parse '%s'", text));
        continue;
      end
      job.slot = int'(decimal_value(words[1]));
      job.mode = int'(decimal_value(words[2]));
      job.tokens = 32'(hex_value(words[3]));
      job.prompt = int'(decimal_value(words[4]));
      job.count = int'(decimal_value(words[5]));
      job.logits = 32'(hex_value(words[6]));
      job.row_bytes = int'(decimal_value(words[7]));
      job.rows = int'(decimal_value(words[8]));
      job.kv = 32'(hex_value(words[9]));
      job.kv_bytes = longint'(decimal_value(words[10]));
      job.generated_low = int'(decimal_value(words[11]));
      job.generated_high = int'(decimal_value(words[12]));
      job.scored_low = int'(decimal_value(words[13]));
      job.scored_high = int'(decimal_value(words[14]));

      // ring, save area, random words and image, for the session checks
      job.ring = 0;
      job.layer_switch = 1'b0;
      job.save_bytes = 0;
      job.rand_bytes = 0;
      job.image_bytes = 0;
      job.layers = 0;
      job.batch_sequence = -1;
      job.other_steps = 0;
      job.token_writes = 0;
      if (words.size() >= JOB_FIELDS) begin
        job.ring = int'(decimal_value(words[15]));
        job.layer_switch = decimal_value(words[16]) != 0;
        job.save = 32'(hex_value(words[17]));
        job.save_bytes = longint'(decimal_value(words[18]));
        job.rand_words = 32'(hex_value(words[19]));
        job.rand_bytes = longint'(decimal_value(words[20]));
        job.image = 32'(hex_value(words[21]));
        job.image_bytes = longint'(decimal_value(words[22]));
        job.trit_offset = longint'(decimal_value(words[23]));
        job.layer_bytes = longint'(decimal_value(words[24]));
        job.layers = int'(decimal_value(words[25]));
        job.embed_offset = longint'(decimal_value(words[26]));
        job.embed_bytes = longint'(decimal_value(words[27]));
        job.context_tokens = int'(decimal_value(words[28]));
        job.norm_offset = longint'(decimal_value(words[29]));
        job.norm_bytes = longint'(decimal_value(words[30]));
        session_fields = 1'b1;
      end

      // a sequence of a batched job, and the steps of sequence 1 for sequence 0
      if (words.size() == BATCH_JOB_FIELDS) begin
        job.batch_sequence = int'(decimal_value(words[31]));
        job.other_steps = int'(decimal_value(words[32]));
      end
      job.key = job.ring << 16 | job.slot;
      jobs.push_back(job);
    end
    $fclose(fd);

    // an image that jobs of both rings read cannot tell the sessions apart
    foreach (jobs[i]) begin
      jobs[i].image_shared = 1'b0;
      foreach (jobs[j]) begin
        if (jobs[j].ring != jobs[i].ring && jobs[j].image == jobs[i].image &&
            jobs[i].image_bytes != 0)
          jobs[i].image_shared = 1'b1;
      end
    end

    fd = $fopen({path, "/clean.hex"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/clean.hex", path));
      return;
    end
    count = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      if ($sscanf(text, "%h %h", address, value) != 2) continue;
      clean_lines[address[31:4]] = swap_bytes(value);
      start_lines[address[31:4]] = memory.peek(address);
      count++;
    end
    $fclose(fd);
    $display("[tb] %0d jobs and %0d fault-free lines for the status count check", jobs.size(),
             count);
  endfunction

  // The error goes on the first 4 KiB boundary inside the trit section of
  // job 0. Bursts never cross 4 KiB, so the burst that touches it starts
  // there and carries weights only.
  function automatic void add_weight_fault(string kind);
    longint first;
    longint last;
    longint page;
    if (kind != "SLVERR" && kind != "DECERR") begin
      fail($sformatf("+weight_err=%s, SLVERR or DECERR expected", kind));
      return;
    end
    if (jobs.size() == 0 || !session_fields) begin
      fail("+weight_err needs the image fields of job 0 in results.txt");
      return;
    end
    first = longint'(jobs[0].image) + jobs[0].trit_offset;
    last  = first + longint'(jobs[0].layers) * jobs[0].layer_bytes - 1;
    page  = (first + 4095) / 4096 * 4096;
    if (page + 15 > last) begin
      fail($sformatf("+weight_err: no 4 KiB boundary in the trit section %08h..%08h", first, last));
      return;
    end
    memory.add_fault($sformatf("%s %08h %08h R 1", kind, page, page + 15));
  endfunction

  function automatic bit in_span(logic [31:0] first, longint bytes, logic [31:0] start,
                                 longint length);
    return length > 0 && longint'(first) < longint'(start) + length &&
        longint'(start) < longint'(first) + bytes;
  endfunction

  function automatic int status_slot(logic [31:0] address);
    longint offset = longint'(address) - longint'(ring_base);
    if (offset < 0 || offset >= 64 * longint'(ring_size) || offset % 64 != 48) return -1;
    return int'(offset / 64);
  endfunction

  function automatic int job_of_key(int key);
    foreach (jobs[i]) if (jobs[i].key == key) return i;
    return -1;
  endfunction

  // A burst that touches a job whose status block has been issued.
  function automatic void check_closed(logic [31:0] address, int unsigned beats);
    longint bytes = 16 * longint'(beats);
    foreach (jobs[i]) begin
      job_t  job = jobs[i];
      string what = "";
      if (!job_closed.exists(job.key)) continue;
      if (in_span(address, bytes, job.tokens, 2 * longint'(job.prompt + job.count)))
        what = "tokens";
      else if (in_span(address, bytes, job.logits, longint'(job.row_bytes) * job.rows))
        what = "logits";
      else if (in_span(address, bytes, job.kv, job.kv_bytes)) what = "K/V records";
      else if (job.layer_switch && in_span(address, bytes, job.save, job.save_bytes))
        what = "save area";
      else if (in_span(address, bytes, status_address(job.key), 16)) what = "status block";
      if (what != "" && !covered_by_open(address, bytes, i))
        fail($sformatf(
             "write burst at %08h to the %s of %s after its status block",
             address,
             what,
             key_name(
                 job.key
             )
             ));
    end
  endfunction

  function automatic bit in_cache(logic [31:0] address, int unsigned beats);
    foreach (jobs[i]) begin
      if (in_span(address, 16 * longint'(beats), jobs[i].kv, jobs[i].kv_bytes)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A read of K/V records must not overlap a write burst that has not had its
  // response, because the slave may answer the read from memory the write has
  // not reached yet. A write taken in the same cycle counts as open.
  function automatic void check_kv_read(logic [31:0] address, int unsigned beats);
    longint bytes = 16 * longint'(beats);
    write_burst_t open_bursts[$];
    if (!in_cache(address, beats)) return;
    kv_reads_checked++;
    open_bursts = {writes_open, writes_waiting};
    if (awvalid && awready)
      open_bursts.push_back('{address: awaddr, beats: int'(awlen) + 1, status: 1'b0, code: '0,
                            owner: -1});
    foreach (open_bursts[i]) begin
      if (!in_span(address, bytes, open_bursts[i].address, 16 * longint'(open_bursts[i].beats)))
        continue;
      if (kv_read_reports++ < 4)
        fail($sformatf(
             "read burst at %08h, %0d beats, of K/V records overlaps the unanswered write burst at %08h",
             address,
             beats,
             open_bursts[i].address
             ));
      return;
    end
  endfunction

  // Write strobes: all set, except on a generated token, which sets its own two
  // bytes. The prompt is never written, not even its word neighbours.
  function automatic void check_strobes(logic [31:0] line, logic [15:0] strobe);
    if (jobs.size() == 0) return;
    if (strobe == 16'h0 && strobe_reports < 4) begin
      strobe_reports++;
      fail($sformatf("write beat at %08h with no strobes", line));
    end
    for (int i = 0; i < 16; i++) begin
      longint address = longint'(line) + i;
      bit in_prompt = 1'b0;
      bit in_generated = 1'b0;
      string problem = "";
      if (!strobe[i]) continue;
      foreach (jobs[j]) begin
        longint first = longint'(jobs[j].tokens);
        longint prompt_end = first + 2 * longint'(jobs[j].prompt);
        longint last = prompt_end + 2 * longint'(jobs[j].count);
        if (address >= first && address < prompt_end) in_prompt = 1'b1;
        if (address >= prompt_end && address < last) in_generated = 1'b1;
      end
      if (in_prompt && !in_generated) problem = "writes a prompt token";
      else if (in_generated && strobe == 16'hFFFF) problem = "writes a whole line of tokens";
      else if (!in_generated && strobe != 16'hFFFF)
        problem = "has partial strobes outside the tokens";
      if (problem != "" && strobe_reports < 4) begin
        strobe_reports++;
        fail($sformatf("write beat at %08h with strobes %04h %s", line, strobe, problem));
      end
      if (problem != "") return;
    end
  endfunction

  // Two sessions at the ports

  // A data burst belongs to the ring whose job owns the buffer it touches
  // (tokens, random words, logits, K/V records, save area, or an image that
  // no job of the other ring runs). Reads of a shared image belong to nobody.
  // A session's turn ends at a boundary we can see: the token write of a
  // step, the last logits row of a scoring window, a save group or the job's
  // status write. A job with layer switching also ends a turn where its image
  // reads move on to the next layer or to the final norm. Any later burst of
  // the same session before the other's is a missed switch, provided the other
  // ring had a job waiting TURN_MARGIN cycles before the boundary. The margin
  // covers the descriptor checks, since a job whose checks complete around a
  // boundary may wait for the next one.
  localparam longint TURN_MARGIN = 200;
  localparam int HEAD_UNIT = 1 << 20;
  localparam int MARK_NONE = 0;
  localparam int MARK_STEP = 1;
  localparam int MARK_SAVE = 2;
  localparam int MARK_END = 3;

  typedef struct {
    int owner;
    int descriptor;
  } session_read_t;

  typedef struct {
    logic [31:0] address;
    int unsigned beats;
  } session_burst_t;

  session_read_t session_reads[$];
  session_burst_t session_w[$];
  int session_b[$];
  int unsigned session_w_beat = 0;
  int session_open[2] = '{0, 0};
  longint waiting_since[2] = '{-1, -1};
  int active_job[2] = '{-1, -1};
  int turn_owner = -1;
  bit turn_closed = 1'b0;
  int turn_marker = MARK_NONE;
  longint turn_close_cycle = 0;
  int turn_units = 0;
  int turn_layer = -1;
  int session_reports = 0;
  longint unsigned session_bursts[2] = '{0, 0};
  int unsigned session_turns = 0;

  function automatic void session_fail(string reason);
    if (session_reports >= 8) return;
    session_reports++;
    fail(reason);
  endfunction

  function automatic void session_reset();
    session_reads.delete();
    session_w.delete();
    session_b.delete();
    session_w_beat = 0;
    session_open = '{0, 0};
    waiting_since = '{-1, -1};
    active_job = '{-1, -1};
    turn_owner = -1;
    turn_closed = 1'b0;
    turn_units = 0;
    turn_layer = -1;
    foreach (jobs[i]) jobs[i].token_writes = 0;
  endfunction

  function automatic bit contains(longint first, longint last, logic [31:0] start, longint length);
    return length > 0 && first >= longint'(start) && last < longint'(start) + length;
  endfunction

  // job whose session-unique buffers the burst touches, or -1
  function automatic int burst_job(logic [31:0] address, int unsigned beats);
    longint bytes = 16 * longint'(beats);
    bit hit;
    if (!session_fields || shared_burst(address, beats)) return -1;
    foreach (jobs[i]) begin
      job_t job = jobs[i];
      hit = in_span(address, bytes, job.tokens, 2 * longint'(job.prompt + job.count));
      hit |= in_span(address, bytes, job.logits, longint'(job.row_bytes) * job.rows);
      hit |= in_span(address, bytes, job.kv, job.kv_bytes);
      hit |= in_span(address, bytes, job.rand_words, job.rand_bytes);
      hit |= job.layer_switch && in_span(address, bytes, job.save, job.save_bytes);
      hit |= !job.image_shared && in_span(address, bytes, job.image, job.image_bytes);
      if (hit) return i;
    end
    return -1;
  endfunction

  function automatic int burst_owner(logic [31:0] address, int unsigned beats);
    int index = burst_job(address, beats);
    return index < 0 ? -1 : jobs[index].ring;
  endfunction

  // Strobed bytes of a write beat lie in generated tokens, logits rows, K/V
  // records, the save area of a job that switches by layer, or a status block.
  function automatic void check_write_place(logic [31:0] line, logic [15:0] strobe);
    int low = -1;
    int high = -1;
    longint first;
    longint last;
    bit allowed;
    if (!session_fields || strobe == 0 || status_key(line) >= 0) return;
    for (int i = 0; i < 16; i++) begin
      if (!strobe[i]) continue;
      if (low < 0) low = i;
      high = i;
    end
    first = longint'(line) + low;
    last  = longint'(line) + high;
    foreach (jobs[i]) begin
      job_t job = jobs[i];
      allowed = contains(first, last, job.tokens + 32'(2 * job.prompt), 2 * longint'(job.count));
      allowed |= contains(first, last, job.logits, longint'(job.row_bytes) * job.rows);
      allowed |= contains(first, last, job.kv, job.kv_bytes);
      allowed |= job.layer_switch && contains(first, last, job.save, job.save_bytes);
      if (allowed) return;
    end
    session_fail($sformatf(
                 "write beat at %08h with strobes %04h lands outside every job's buffers and status block",
                 line,
                 strobe
                 ));
  endfunction

  // a job without layer switching never touches the span at its SAVE field
  function automatic void check_save_field(logic [31:0] address, int unsigned beats, string what);
    foreach (jobs[i]) begin
      if (jobs[i].layer_switch || !in_span(
              address, 16 * longint'(beats), jobs[i].save, jobs[i].save_bytes
          ))
        continue;
      session_fail($sformatf(
                   "%s burst at %08h touches the SAVE span %08h of %s, whose layer switching is off",
                   what,
                   address,
                   jobs[i].save,
                   key_name(
                       jobs[i].key
                   )
                   ));
    end
  endfunction

  // Layer whose trits or norm weights an image read lies in, or the final
  // norm that starts the head rows. Sections start off a line, so a burst on
  // a line that two layers share belongs to neither.
  function automatic int image_unit(int index, logic [31:0] address, int unsigned beats);
    job_t   job = jobs[index];
    longint first = longint'(address) - longint'(job.image);
    longint last = first + 16 * longint'(beats) - 1;
    longint pair = 2 * job.norm_bytes;
    if (job.layer_bytes > 0 && first >= job.trit_offset &&
        last < job.trit_offset + job.layer_bytes * job.layers &&
        (first - job.trit_offset) / job.layer_bytes == (last - job.trit_offset) / job.layer_bytes)
      return int'((first - job.trit_offset) / job.layer_bytes);
    if (pair > 0 && first >= job.norm_offset && last < job.norm_offset + pair * job.layers &&
        (first - job.norm_offset) / pair == (last - job.norm_offset) / pair)
      return int'((first - job.norm_offset) / pair);
    if (pair > 0 && first >= job.norm_offset + pair * job.layers &&
        last < job.norm_offset + pair * job.layers + job.norm_bytes)
      return HEAD_UNIT;
    return -1;
  endfunction

  // A write that ends a turn: the token of a step, a save group, or the
  // burst that touches the last line of a scoring window.
  function automatic int write_marker(int index, logic [31:0] address, int unsigned beats);
    job_t   job = jobs[index];
    longint last = longint'(address) + 16 * longint'(beats) - 1;
    longint row;
    longint row_end;
    if (job.layer_switch && in_span(address, 16 * longint'(beats), job.save, job.save_bytes))
      return MARK_SAVE;

    // A step of a batched job writes the token of sequence 0 first, so that
    // write ends the step only once sequence 1 has stopped. Each token write
    // is a burst of its own.
    if (job.batch_sequence == 0 && in_span(
            address, 16 * longint'(beats), job.tokens + 32'(2 * job.prompt), 2 * longint'(job.count)
        )) begin
      jobs[index].token_writes++;
      return jobs[index].token_writes > job.other_steps ? MARK_STEP : MARK_NONE;
    end
    if (job.mode != 2 && in_span(
            address, 16 * longint'(beats), job.tokens + 32'(2 * job.prompt), 2 * longint'(job.count)
        ))
      return MARK_STEP;
    if (job.mode != 2 || job.row_bytes == 0 || job.context_tokens < 2 || !in_span(
            address, 16 * longint'(beats), job.logits, longint'(job.row_bytes) * job.rows
        ))
      return MARK_NONE;
    row = (last - longint'(job.logits)) / job.row_bytes;
    row_end = longint'(job.logits) + job.row_bytes * (row + 1);
    if (last < row_end - 16) return MARK_NONE;
    if (row + 1 == longint'(job.prompt) - 1 ||
        (row + 1 >= job.context_tokens && (row + 1 - job.context_tokens) % (job.context_tokens / 2) == 0))
      return MARK_STEP;
    return MARK_NONE;
  endfunction

  function automatic bit other_waiting(int ring, longint boundary);
    return waiting_since[1-ring] >= 0 && waiting_since[1-ring] + TURN_MARGIN <= boundary;
  endfunction

  // a data burst of a ring: one session open at a time, then the turn
  function automatic void session_claim(int ring, logic [31:0] address, string what, int marker);
    longint c = longint'(cycle);
    session_bursts[ring]++;
    if (session_open[1-ring] != 0)
      session_fail($sformatf(
                   "%s burst of ring %0d at %08h while ring %0d has %0d data bursts open",
                   what,
                   ring,
                   address,
                   1 - ring,
                   session_open[1-ring]
                   ));
    session_open[ring]++;

    if (turn_owner != ring) begin
      turn_owner  = ring;
      turn_closed = 1'b0;
      turn_units  = 0;
      turn_layer  = -1;
      session_turns++;
    end else if (turn_closed && !(marker == MARK_SAVE && turn_marker == MARK_SAVE)) begin
      if (other_waiting(ring, turn_close_cycle))
        session_fail($sformatf(
                     "ring %0d goes on with a %s burst at %08h past its boundary in cycle %0d, while ring %0d has had a job waiting since cycle %0d",
                     ring,
                     what,
                     address,
                     turn_close_cycle,
                     1 - ring,
                     waiting_since[1-ring]
                     ));
      turn_closed = 1'b0;
      turn_units  = 0;
      turn_layer  = -1;
    end
    if (marker != MARK_NONE) begin
      turn_closed = 1'b1;
      turn_marker = marker;
      turn_close_cycle = c;
    end
  endfunction

  // A job with layer switching gets one layer, or the head rows, per turn
  // while the other ring waits. A layer starts with its first norm or trit
  // read, the head rows with the final norm.
  function automatic void session_unit(int ring, int unit, logic [31:0] address);
    int index = active_job[ring];
    longint c = longint'(cycle);
    if (index < 0 || unit < 0 || !jobs[index].layer_switch || unit == turn_layer) return;
    turn_units++;
    turn_layer = unit;
    if (turn_units >= 2 && other_waiting(ring, c))
      session_fail($sformatf(
                   "ring %0d reads %s at %08h, a second layer in one turn, while ring %0d has had a job waiting since cycle %0d",
                   ring,
                   unit == HEAD_UNIT ? "the final norm" : $sformatf(
                       "layer %0d", unit
                   ),
                   address,
                   1 - ring,
                   waiting_since[1-ring]
                   ));
  endfunction

  // Buffers that two sessions share

  // free.txt gives spans whose data the other ring may change (FREE) and
  // jobs whose results follow from such data (LOOSE). Their bytes are not
  // compared, but every write must still land in some job's buffers. A burst
  // that touches buffers of jobs on both rings cannot be given to a session,
  // and a write to a finished job's buffer is one of a job still running
  // when that job's buffer holds the same bytes.
  typedef struct {
    logic [31:0] first;
    logic [31:0] last;
  } free_span_t;

  free_span_t free_spans[$];
  bit loose_keys[int];

  function automatic void load_free(string path);
    int fd;
    string text;
    string words[$];
    fd = $fopen({path, "/free.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(
        text, fd
    ) > 0) begin
      split_words(text, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (words.size() == 3 && words[0] == "FREE")
        free_spans.push_back('{first: 32'(hex_value(words[1])), last: 32'(hex_value(words[2]))});
      else if (words.size() == 3 && words[0] == "LOOSE")
        loose_keys[int'(decimal_value(words[1]))<<16|int'(decimal_value(words[2]))] = 1'b1;
      else fail($sformatf("free.txt: cannot parse '%s'", text));
    end
    $fclose(fd);
    $display("[tb] %0d shared spans and %0d jobs with free results", free_spans.size(),
             loose_keys.size());
  endfunction

  function automatic bit in_free(logic [31:0] first, longint bytes);
    foreach (free_spans[i]) begin
      if (in_span(
              first,
              bytes,
              free_spans[i].first,
              longint'(free_spans[i].last) - longint'(free_spans[i].first) + 1
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit loose_job(int key);
    return loose_keys.exists(key);
  endfunction

  function automatic bit job_touched(job_t job, logic [31:0] address, longint bytes);
    bit hit;
    hit = in_span(address, bytes, job.tokens, 2 * longint'(job.prompt + job.count));
    hit |= in_span(address, bytes, job.logits, longint'(job.row_bytes) * job.rows);
    hit |= in_span(address, bytes, job.kv, job.kv_bytes);
    hit |= in_span(address, bytes, job.rand_words, job.rand_bytes);
    hit |= job.layer_switch && in_span(address, bytes, job.save, job.save_bytes);
    return hit;
  endfunction

  function automatic bit shared_burst(logic [31:0] address, int unsigned beats);
    bit touched[2] = '{1'b0, 1'b0};
    foreach (jobs[i]) begin
      if (job_touched(jobs[i], address, 16 * longint'(beats))) touched[jobs[i].ring] = 1'b1;
    end
    return touched[0] && touched[1];
  endfunction

  // A burst on buffers of both rings ends the turn of the session that owns
  // the turn when it is that job's token, window or save write. Once a turn
  // has ended, such a burst may come from either session, so we no longer
  // know whose turn follows and the next claimed burst starts a new one.
  function automatic void session_shared(logic [31:0] address, int unsigned beats, bit write);
    int marker;
    if (turn_owner < 0) return;
    if (turn_closed) begin
      turn_owner = -1;
      return;
    end
    if (!write || active_job[turn_owner] < 0) return;
    marker = write_marker(active_job[turn_owner], address, beats);
    if (marker == MARK_NONE) return;
    turn_closed = 1'b1;
    turn_marker = marker;
    turn_close_cycle = longint'(cycle);
  endfunction

  // Every byte of the burst inside the finished job's buffers also lies in a
  // buffer of a job whose status block is still to come.
  function automatic bit covered_by_open(logic [31:0] address, longint bytes, int closed);
    longint first = longint'(address);
    longint last = first + bytes - 1;
    for (longint byte_address = first; byte_address <= last; byte_address++) begin
      bit covered = 1'b0;
      if (!job_touched(
              jobs[closed], 32'(byte_address), 1
          ) && !in_span(
              32'(byte_address), 1, status_address(jobs[closed].key), 16
          ))
        continue;
      foreach (jobs[i]) begin
        if (i != closed && !job_closed.exists(
                jobs[i].key
            ) && job_touched(
                jobs[i], 32'(byte_address), 1
            ))
          covered = 1'b1;
      end
      if (!covered) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    session_read_t read;
    int owner;
    int ring;
    int key;
    int index;
    int slot;
    int offset;
    logic [31:0] line;
    longint c;

    c = longint'(cycle);
    if (!rst_n) begin
      session_reset();
    end else if (session_fields) begin

      // responses first, so that a burst taken with the other ring's last
      // response counts as after it
      if (rvalid && rready && rlast && session_reads.size() != 0) begin
        read = session_reads.pop_front();
        if (read.owner >= 0) session_open[read.owner]--;
        if (read.descriptor >= 0 && waiting_since[read.descriptor] < 0)
          waiting_since[read.descriptor] = c;
      end
      if (bvalid && bready && session_b.size() != 0) begin
        owner = session_b.pop_front();
        if (owner >= 0) session_open[owner]--;
      end

      if (arvalid && arready) begin
        check_save_field(araddr, int'(arlen) + 1, "read");
        read.descriptor = descriptor_ring(araddr);
        read.owner = -1;
        if (read.descriptor >= 0) begin
          slot = slot_of(read.descriptor, araddr, offset);
          active_job[read.descriptor] = job_of_key(read.descriptor << 16 | slot);
        end else begin
          index = burst_job(araddr, int'(arlen) + 1);
          if (index >= 0) begin
            read.owner = jobs[index].ring;
            session_claim(read.owner, araddr, "read", MARK_NONE);
            if (active_job[read.owner] >= 0)
              session_unit(read.owner, image_unit(active_job[read.owner], araddr, int'(arlen) + 1),
                           araddr);
          end else if (shared_burst(araddr, int'(arlen) + 1)) begin
            session_shared(araddr, int'(arlen) + 1, 1'b0);
          end else if (turn_owner >= 0 && !turn_closed && active_job[turn_owner] >= 0) begin
            session_unit(turn_owner, image_unit(active_job[turn_owner], araddr, int'(arlen) + 1),
                         araddr);
          end
        end
        session_reads.push_back(read);
      end

      if (awvalid && awready) begin
        check_save_field(awaddr, int'(awlen) + 1, "write");
        key   = status_key(awaddr);
        owner = -1;
        if (key >= 0) begin
          ring = key >> 16;
          waiting_since[ring] = -1;
          if (turn_owner == ring) begin
            turn_closed = 1'b1;
            turn_marker = MARK_END;
            turn_close_cycle = c;
          end
        end else begin
          index = burst_job(awaddr, int'(awlen) + 1);
          if (index >= 0) begin
            owner = jobs[index].ring;
            session_claim(owner, awaddr, "write", write_marker(index, awaddr, int'(awlen) + 1));
          end else if (shared_burst(awaddr, int'(awlen) + 1)) begin
            session_shared(awaddr, int'(awlen) + 1, 1'b1);
          end
        end
        session_w.push_back('{address: awaddr, beats: int'(awlen) + 1});
        session_b.push_back(owner);
      end

      if (wvalid && wready && session_w.size() != 0) begin
        line = session_w[0].address + 32'(16 * session_w_beat);
        check_write_place(line, wstrb);
        session_w_beat++;
        if (session_w_beat == session_w[0].beats) begin
          void'(session_w.pop_front());
          session_w_beat = 0;
        end
      end

      // an ABORT ends the waiting of its ring's job
      if (psel && penable && pready && pwrite && pstrb == 4'hF && pwdata[1] &&
          ({paddr[11:2], 2'b00} == REG_CTRL || {paddr[11:2], 2'b00} == REG_CTRL1))
        waiting_since[paddr[7]] = -1;
    end
  end

  // Drain of a batched job's fault

  // A batched job that ends with BAD_TOKEN, BAD_TRIT or a bus error has no
  // read burst of its ring open when its status block goes out on AW. The
  // code comes with the beat, so the count at AW is kept until then. A fetch
  // error (DETAIL the slot address) is left out, because it drops the rest
  // of its read. Reads of an image both rings run count only on one ring.
  int drain_read_owners[$];
  int drain_reads_at_status[int];
  int unsigned drain_reports = 0;

  function automatic bit batched_key(int key);
    foreach (jobs[i]) if (jobs[i].key == key && jobs[i].batch_sequence >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void drain_reset();
    drain_read_owners.delete();
    drain_reads_at_status.delete();
  endfunction

  // One clock edge: reads taken and finished, then a status block of a batched job on AW
  function automatic void drain_step();
    int owner;
    int key;
    int open = 0;
    if (rvalid && rready && rlast && drain_read_owners.size() != 0)
      void'(drain_read_owners.pop_front());
    if (arvalid && arready) begin
      owner = descriptor_ring(araddr);
      if (owner < 0) owner = burst_owner(araddr, int'(arlen) + 1);
      drain_read_owners.push_back(owner);
    end
    key = awvalid && awready ? status_key(awaddr) : -1;
    if (key < 0 || !batched_key(key)) return;
    foreach (drain_read_owners[i]) begin
      if (drain_read_owners[i] == key >> 16 || (drain_read_owners[i] < 0 && ring1_size == 0))
        open++;
    end
    drain_reads_at_status[key] = open;
  endfunction

  function automatic void drain_check(int key, logic [127:0] beat);
    logic [7:0] code = beat[7:0];
    bit fetch_error = beat[127:96] == status_address(key) - 32'd48;
    bit fault = code >= CODE_BAD_TOKEN && code <= CODE_AXI_DECERR && !fetch_error;
    if (!drain_reads_at_status.exists(key)) return;
    if (fault && drain_reads_at_status[key] != 0) begin
      if (drain_reports < 4)
        fail($sformatf(
             "status block of %s with code %0d raised with %0d read bursts of its ring open",
             key_name(
                 key
             ),
             code,
             drain_reads_at_status[key]
             ));
      drain_reports++;
    end
    drain_reads_at_status.delete(key);
  endfunction

  // ABORT to idle at the ports

  // The time runs from the access cycle of the ABORT write to the cycle in
  // which BUSY reads 0 and irq rises, which is the cycle after the last BUSY
  // cycle that the status write response gives. A job counts as running when
  // its descriptor was requested after the last status write response, so an
  // ABORT a few cycles after a doorbell is measured but not bounded here.
  localparam longint ABORT_LIMIT = 2000;

  bit abort_armed = 1'b0;
  bit abort_job_running = 1'b0;
  bit abort_irq_before = 1'b0;
  longint abort_write = -1;
  longint abort_end = -1;
  longint abort_worst = -1;
  int unsigned abort_count = 0;
  int unsigned abort_drain_reports = 0;
  bit job_requested = 1'b0;
  logic [1:0] irq_enable_bits = '0;
  int unsigned reads_open = 0;
  int abort_read_owners[$];

  function automatic void abort_reset();
    if (abort_armed)
      $display(
          "[tb] ABORT written in cycle %0d not measured: reset before its completion", abort_write
      );
    abort_armed = 1'b0;
    abort_end = -1;
    job_requested = 1'b0;
    irq_enable_bits = '0;
    reads_open = 0;
    abort_read_owners.delete();
  endfunction

  function automatic void abort_finish(longint c);
    longint taken = c - abort_write;
    abort_count++;
    if (taken > abort_worst) abort_worst = taken;
    $display("[tb] ABORT written in cycle %0d, idle with irq in cycle %0d", abort_write, c);
    $display("METRIC abort_cycles%s=%0d", abort_count == 1 ? "" : $sformatf("_%0d", abort_count),
             taken);
    if (abort_job_running && taken > ABORT_LIMIT)
      fail($sformatf(
           "ABORT written in cycle %0d reached idle after %0d cycles, the limit is %0d",
           abort_write,
           taken,
           ABORT_LIMIT
           ));
    abort_armed = 1'b0;
    abort_end   = -1;
  endfunction

  // One clock edge, closing cycle c, after the scoreboard has seen its handshakes
  function automatic void abort_step(bit response, logic [1:0] resp);
    longint c = longint'(cycle);
    bit access = psel && penable && pready && pwrite && pstrb == 4'hF;
    logic [11:0] offset = {paddr[11:2], 2'b00};
    bit status_raised;
    bit irq_exact = ring1_size == 0;
    int owner;

    // With ring 1 in use, only reads that belong to ring 0 count. Reads of an
    // image both rings run cannot be told apart and are left out.
    if (arvalid && arready) begin
      owner = descriptor_ring(araddr);
      if (owner < 0) owner = burst_owner(araddr, int'(arlen) + 1);
      abort_read_owners.push_back(owner);
    end
    if (rvalid && rready && rlast && abort_read_owners.size() != 0)
      void'(abort_read_owners.pop_front());
    reads_open = 0;
    foreach (abort_read_owners[i])
    if (abort_read_owners[i] == 0 || (abort_read_owners[i] < 0 && ring1_size == 0)) reads_open++;

    // no burst of the aborted job open when its status block goes out
    status_raised = awvalid && status_slot(awaddr) >= 0;
    if (abort_armed && abort_end < 0 && status_raised && reads_open != 0 &&
        abort_drain_reports < 4) begin
      abort_drain_reports++;
      fail($sformatf(
           "status block at %08h raised after ABORT with %0d read bursts open", awaddr, reads_open
           ));
    end

    // completion and irq of cycle c
    if (abort_armed && abort_end >= 0 && c == abort_end - 1 && !abort_irq_before &&
        irq_enable_bits[1] && irq && irq_exact)
      fail($sformatf("irq high in cycle %0d, before the completion of the aborted job", c));
    if (abort_armed && abort_end >= 0 && c == abort_end) begin
      if (!abort_irq_before && irq_enable_bits[1] && !irq && irq_exact)
        fail($sformatf(
             "irq low in cycle %0d, the status write response of the aborted job gives it high", c
             ));
      abort_finish(c);
    end
    if (abort_armed && abort_end < 0 && abort_job_running && c == abort_write + ABORT_LIMIT)
      fail($sformatf(
           "ABORT written in cycle %0d: no status write response within %0d cycles",
           abort_write,
           ABORT_LIMIT
           ));

    // status write response, then the descriptor request of the next job
    if (response) begin
      if (abort_armed && abort_end < 0) abort_end = c + completion_lag(resp) + 1;
      job_requested = 1'b0;
    end
    if (arvalid && descriptor_address(araddr)) job_requested = 1'b1;

    // APB writes taken at this edge
    if (access && offset == REG_IRQ_ENABLE) irq_enable_bits = pwdata[1:0];
    if (access && offset == REG_CTRL && pwdata[1] && !abort_armed) begin
      abort_armed = 1'b1;
      abort_write = c;
      abort_end = -1;
      abort_job_running = job_requested;
      abort_irq_before = irq;
      $display(
          "[tb] cycle %0d: ABORT written, %0s, %0d read and %0d write bursts open, last AR %08h in cycle %0d, last AW %08h in cycle %0d",
          c, job_requested ? "a job running" : "no job seen running", reads_open, data_writes_open,
          last_read_address, last_read_cycle, last_write_address, last_write_cycle);
      $display("METRIC abort_reads_open=%0d", reads_open);
      $display("METRIC abort_writes_open=%0d", data_writes_open);
    end else if (access && offset == REG_CTRL && pwdata[0] && abort_armed && abort_end < 0 &&
                 !abort_job_running) begin
      $display("[tb] ABORT written in cycle %0d while no job was seen running, not measured",
               abort_write);
      abort_armed = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    int key;
    int owner;
    write_burst_t burst;
    longint unsigned pending;
    logic [31:0] line;
    logic [15:0] strobe;
    bit status_answered;
    bit ring0_answered;
    logic [7:0] status_code;
    bit kv_writing;
    bit gap_ended;

    status_answered = 1'b0;
    ring0_answered = 1'b0;
    status_code = '0;
    if (!rst_n) begin
      writes_open.delete();
      writes_waiting.delete();
      beat_lines.delete();
      beat_strobes.delete();
      write_beat = 0;
      data_writes_open = 0;
      data_writes_owned = '{0, 0};
      answered_okay.delete();
      answered_error.delete();
      status_issued.delete();
      status_failed.delete();
      job_closed.delete();
      kv_write_stretch = 0;
      kv_read_gap = 0;
      kv_read_gap_void = 1'b0;
      port_reset();
      abort_reset();
      drain_reset();
    end else begin

      drain_step();
      if (arvalid && arready) check_kv_read(araddr, int'(arlen) + 1);

      // cycles in a row with K/V record data still to be taken
      kv_writing = awvalid && in_cache(awaddr, int'(awlen) + 1);
      if (writes_open.size() != 0 && in_cache(writes_open[0].address, writes_open[0].beats))
        kv_writing = 1'b1;
      kv_write_stretch = kv_writing ? kv_write_stretch + 1 : 0;
      if (kv_write_stretch > kv_write_stretch_max) kv_write_stretch_max = kv_write_stretch;

      // A stretch of K/V write traffic with no read and no other write, ended by
      // a read outside the K/V buffers. The logits and token writes of a step
      // void it, so the wait at the end of a step is not counted.
      if (awvalid && !in_cache(awaddr, int'(awlen) + 1)) kv_read_gap_void = 1'b1;
      gap_ended = arvalid && arready && !kv_read_gap_void && !in_cache(araddr, int'(arlen) + 1);
      if (gap_ended && kv_read_gap > kv_read_gap_max) kv_read_gap_max = kv_read_gap;
      if (arvalid && arready) begin
        kv_read_gap = 0;
        kv_read_gap_void = 1'b0;
      end else if (kv_writing) begin
        kv_read_gap++;
      end

      // The status block waits for every data write response of its session.
      // Writes to the buffers of the other ring's jobs are not its own.
      key = awvalid ? status_key(awaddr) : -1;
      if (key >= 0) begin
        pending = data_writes_open - data_writes_owned[1-(key>>16)];
        if (bvalid && bready && writes_waiting.size() != 0 && !writes_waiting[0].status &&
            writes_waiting[0].owner != 1 - (key >> 16))
          pending--;
        if (pending != 0 && order_reports < 4) begin
          order_reports++;
          fail($sformatf(
               "status block of %s issued with %0d write bursts unanswered", key_name(key), pending
               ));
        end
      end

      if (awvalid && awready) begin
        if (log_writes)
          $display(
              "[tb] cycle %0d (doorbell +%0d): write burst %08h, %0d beats",
              cycle,
              cycle - doorbell_cycle,
              awaddr,
              int'(awlen) + 1
          );
        check_closed(awaddr, int'(awlen) + 1);
        if (key >= 0 && job_of_key(key) >= 0) job_closed[key] = 1'b1;
        owner = key >= 0 ? -1 : burst_owner(awaddr, int'(awlen) + 1);
        writes_open.push_back('{address: awaddr, beats: int'(awlen) + 1, status: key >= 0,
                              code: '0, owner: owner});
        if (key < 0) data_writes_open++;
        if (owner >= 0) data_writes_owned[owner]++;
      end

      if (wvalid && wready && writes_open.size() != 0) begin
        check_strobes(writes_open[0].address + 32'(16 * write_beat), wstrb);
        if (write_beat == 0) writes_open[0].code = wdata[7:0];
        if (writes_open[0].status) begin
          status_issued[status_key(writes_open[0].address)] = wdata;
          if (write_beat == 0) drain_check(status_key(writes_open[0].address), wdata);
        end
        beat_lines.push_back(writes_open[0].address + 32'(16 * write_beat));
        beat_strobes.push_back(wstrb);
        write_beat++;
        if (write_beat == writes_open[0].beats) begin
          writes_waiting.push_back(writes_open[0]);
          void'(writes_open.pop_front());
          write_beat = 0;
        end
      end

      if (bvalid && bready && writes_waiting.size() != 0) begin
        burst = writes_waiting.pop_front();
        if (!burst.status) data_writes_open--;
        if (burst.owner >= 0) data_writes_owned[burst.owner]--;
        if (burst.status) begin
          status_failed[status_key(burst.address)] = bresp != RESP_OKAY;
          status_answered = 1'b1;
          ring0_answered = status_key(burst.address) >> 16 == 0;
          status_code = burst.code;
          status_response_edge = longint'(cycle);
          status_response = bresp;
          status_response_code = burst.code;
          status_response_address = burst.address;
        end
        if (log_writes)
          $display(
              "[tb] cycle %0d (doorbell +%0d): write response %0d for %08h",
              cycle,
              cycle - doorbell_cycle,
              bresp,
              burst.address
          );
        repeat (burst.beats) begin
          line   = beat_lines.pop_front();
          strobe = beat_strobes.pop_front();
          if (bresp == RESP_OKAY)
            answered_okay[line[31:4]] = (answered_okay.exists(
              line[31:4]
            ) ? answered_okay[line[31:4]] : 16'h0) | strobe;
          else
            answered_error[line[31:4]] = (answered_error.exists(
              line[31:4]
            ) ? answered_error[line[31:4]] : 16'h0) | strobe;
        end
      end

      // the cycle and abort checks of release 1.0 follow ring 0 alone
      if (cycle_check) port_step(ring0_answered, bresp, status_code);
      abort_step(ring0_answered, bresp);
    end
  end

  // Bytes first..first+length-1, all of them written by bursts answered
  // OKAY and none by a burst answered with an error.
  function automatic bit answered(logic [31:0] first, int length);
    for (int i = 0; i < length; i++) begin
      logic [31:0] address = first + 32'(i);
      logic [27:0] index = address[31:4];
      if (!answered_okay.exists(index) || !answered_okay[index][address[3:0]]) return 1'b0;
      if (answered_error.exists(index) && answered_error[index][address[3:0]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [127:0] clean_line(logic [31:0] address);
    return clean_lines.exists(address[31:4]) ? clean_lines[address[31:4]] : '0;
  endfunction

  function automatic logic [127:0] start_line(logic [31:0] address);
    return start_lines.exists(address[31:4]) ? start_lines[address[31:4]] : '0;
  endfunction

  function automatic logic [15:0] token_of(logic [127:0] line, logic [31:0] address);
    return line[8*address[3:0]+:16];
  endfunction

  // GENERATED and SCORED of every job against the bus, the fault-free run
  // and the model's range, then the written values against the fault-free run.
  function automatic void check_status_counts();
    foreach (jobs[i]) begin
      job_t job = jobs[i];
      logic [127:0] status = memory.peek(status_address(job.key));
      int generated;
      int scored;
      int bus_generated = 0;
      int bus_scored = 0;
      int rows_written;
      bit ended_ok;
      string where = key_name(job.key);

      if (job.batch_sequence >= 0) where = $sformatf("%s sequence %0d", where, job.batch_sequence);

      // the memory drops a status write answered with an error, so we take the beat issued
      if (status_failed.exists(job.key) && status_failed[job.key]) begin
        status = status_issued[job.key];
        where  = {where, " (status write failed)"};
      end
      generated = int'(status[63:32]);
      if (job.batch_sequence == 0) generated = int'(status[47:32]);
      if (job.batch_sequence == 1) generated = int'(status[63:48]);
      scored   = int'(status[95:64]);
      ended_ok = status[31:0] == 32'(CODE_OK);

      if (!clean_lines.exists(job.tokens[31:4])) begin
        fail($sformatf("%s: clean.hex does not cover the token buffer", where));
        continue;
      end
      // scoring counts rows, every other mode tokens
      while (job.mode != 2 && bus_generated < job.count && answered(
          job.tokens + 32'(2 * (job.prompt + bus_generated)), 2
      ))
      bus_generated++;
      while (job.mode == 2 && bus_scored < job.rows && answered(
          job.logits + 32'(job.row_bytes * bus_scored), job.row_bytes
      ))
      bus_scored++;
      $display(
          "[tb] %s: code %0d GENERATED %0d SCORED %0d, answered OKAY from the first: %0d tokens, %0d rows",
          where, status[31:0], generated, scored, bus_generated, bus_scored);

      if (generated != bus_generated && !in_free(
              job.tokens + 32'(2 * job.prompt), 2 * longint'(job.count)
          ))
        fail($sformatf(
             "%s: GENERATED %0d, but tokens answered OKAY from the first are %0d",
             where,
             generated,
             bus_generated
             ));
      if (scored != bus_scored && !in_free(job.logits, longint'(job.row_bytes) * job.rows))
        fail($sformatf(
             "%s: SCORED %0d, but rows answered OKAY from the first are %0d",
             where,
             scored,
             bus_scored
             ));
      if (generated < job.generated_low || generated > job.generated_high)
        fail($sformatf(
             "%s: GENERATED %0d outside %0d..%0d of the model",
             where,
             generated,
             job.generated_low,
             job.generated_high
             ));
      if (scored < job.scored_low || scored > job.scored_high)
        fail($sformatf(
             "%s: SCORED %0d outside %0d..%0d of the model",
             where,
             scored,
             job.scored_low,
             job.scored_high
             ));

      // An OK job wrote its whole result, also where an ABORT may have cut
      // it short, so it counts the fault-free run's tokens and rows and every
      // logits row must hold its values.
      if (ended_ok && !loose_job(
              job.key
          ) && (generated != job.generated_high || scored != job.scored_high))
        fail($sformatf(
             "%s: code OK with GENERATED %0d and SCORED %0d, the fault-free run gives %0d and %0d",
             where,
             generated,
             scored,
             job.generated_high,
             job.scored_high
             ));
      rows_written = ended_ok ? job.rows : scored;
      if (loose_job(job.key)) continue;

      // counted tokens as in the fault-free run, the others untouched or the same
      for (int k = 0; k < job.count; k++) begin
        logic [31:0] address = job.tokens + 32'(2 * (job.prompt + k));
        logic [15:0] actual = token_of(memory.peek(address), address);
        logic [15:0] clean = token_of(clean_line(address), address);
        logic [15:0] start = token_of(start_line(address), address);
        if (actual === clean || (k >= generated && actual === start) || in_free(address, 2))
          continue;
        fail($sformatf(
             "%s token %0d at %08h: %04h, the fault-free run writes %04h%s",
             where,
             job.prompt + k,
             address,
             actual,
             clean,
             k < generated ? "" : $sformatf(
                 " and the buffer held %04h", start
             )
             ));
      end

      // counted rows as in the fault-free run, the others untouched or the same
      for (int row = 0; row < job.rows; row++) begin
        for (int offset = 0; offset < job.row_bytes; offset += 16) begin
          logic [ 31:0] address = job.logits + 32'(job.row_bytes * row + offset);
          logic [127:0] actual = memory.peek(address);
          logic [127:0] clean = clean_line(address);
          if (actual === clean || (row >= rows_written && actual === start_line(
                  address
              )) || in_free(
                  address, 16
              ))
            continue;
          fail($sformatf(
               "%s logit row %0d line %08h differs from the fault-free run%s",
               where,
               row,
               address,
               row < rows_written ? string'("") : string'(" and from the buffer's fill")
               ));
          break;
        end
      end
    end
  endfunction

  // K/V records

  // Every line of each K/V buffer is listed in kv_expect.hex. A line marked
  // "=" must hold the model's record under its mask, and one marked "-" must
  // keep its fill. A line marked "?" belongs to a step that a fault or an
  // abort may have stopped, so it may also keep its fill. The memory model
  // checks every write as it happens against the same lines.
  typedef struct {
    logic [31:0]  address;
    logic [127:0] data;
    logic [127:0] mask;
    logic [127:0] start;
    bit           exact;
  } kv_line_t;

  kv_line_t kv_lines[$];
  bit kv_listed[logic [27:0]];

  function automatic void load_kv_lines(string path);
    int fd;
    string text;
    string words[$];
    kv_line_t line;
    fd = $fopen({path, "/kv_expect.hex"}, "r");
    if (fd == 0) return;
    while ($fgets(
        text, fd
    ) > 0) begin
      split_words(text, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (words.size() != 4 || words[1].len() != 32 || words[2].len() != 32 ||
          (words[3] != "=" && words[3] != "?" && words[3] != "-")) begin
        fail($sformatf("kv_expect.hex: cannot parse '%s'", text));
        continue;
      end
      line.address = 32'(hex_value(words[0]));
      line.data = swap_bytes(hex_value(words[1]));
      line.mask = swap_bytes(hex_value(words[2]));
      line.start = memory.peek(line.address);
      line.exact = words[3] != "?";
      memory.kv_rule(line.address, line.data, line.mask, words[3] != "-");
      kv_lines.push_back(line);
      kv_listed[line.address[31:4]] = 1'b1;
    end
    $fclose(fd);
    $display("[tb] %0d K/V record lines to check", kv_lines.size());
  endfunction

  // a job that ended OK wrote every record, so its '?' lines must hold them
  function automatic bit kv_job_ok(logic [31:0] address);
    foreach (jobs[i]) begin
      if (in_span(address, 16, jobs[i].kv, jobs[i].kv_bytes))
        return job_code(jobs[i].key) == 32'(CODE_OK);
    end
    return 1'b0;
  endfunction

  function automatic void check_kv_lines();
    int records = 0;
    int fills = 0;
    int untouched = 0;
    int unknown = 0;
    int same_as_start = 0;
    int reports = 0;

    // a job that has a K/V buffer must have every line of it listed
    foreach (jobs[j]) begin
      for (longint offset = 0; offset < jobs[j].kv_bytes; offset += 16) begin
        logic [31:0] address = jobs[j].kv + 32'(offset);
        if (kv_listed.exists(address[31:4]) || in_free(address, 16)) continue;
        fail($sformatf("K/V line %08h of %s is not in kv_expect.hex", address, key_name(jobs[j].key)
             ));
        break;
      end
    end

    foreach (kv_lines[i]) begin
      kv_line_t line = kv_lines[i];
      logic [127:0] actual = memory.peek(line.address);
      bit agrees = ((actual ^ line.data) & line.mask) == 0;
      bit is_fill = ((line.start ^ line.data) & line.mask) == 0;
      if (line.mask == 0) unknown++;
      else if (is_fill && line.mask == '1) fills++;
      else if (is_fill) same_as_start++;
      if (agrees) begin
        if (!is_fill) records++;
        continue;
      end
      if (!line.exact && actual == line.start && !kv_job_ok(line.address)) begin
        untouched++;
        continue;
      end
      if (reports++ < 8) begin
        string fill_too = line.exact || kv_job_ok(line.address) ? "" : ", or its fill";
        fail($sformatf(
             "K/V line %08h: %032h, expected %032h under mask %032h%s",
             line.address,
             swap_bytes(
                 actual
             ),
             swap_bytes(
                 line.data
             ),
             swap_bytes(
                 line.mask
             ),
             fill_too
             ));
      end
    end
    if (reports > 8) fail($sformatf("%0d K/V lines differ", reports));
    if (memory.kv_write_errors != 0)
      fail($sformatf("%0d K/V write beats broke their line's rule", memory.kv_write_errors));

    // a record line that equals the fill could hide a dropped write
    $display("METRIC kv_lines_records=%0d", records);
    $display("METRIC kv_lines_fill=%0d", fills);
    $display("METRIC kv_lines_untouched=%0d", untouched);
    $display("METRIC kv_lines_unknown=%0d", unknown);
    $display("METRIC kv_lines_record_as_fill=%0d", same_as_start);
    $display("METRIC kv_writes_checked=%0d", memory.kv_beats_checked);
  endfunction

  // IRQ_STATUS and error log races

  // The completion edge S is the last BUSY cycle, and irq is high from cycle
  // S + 1. A write in cycle S or before leaves the new bit or error, one in a
  // later cycle clears it. A cleared IRQ_STATUS bit drops irq in the next
  // cycle, and a cleared log leaves irq alone. Both sides of S must be raced.
  function automatic void check_races();
    int on_edge = 0;
    int after_edge = 0;
    foreach (races[i]) begin
      race_t race = races[i];
      longint set_edge = race.response_edge + completion_lag(race.response);
      bit expect_kept = race.write_edge <= set_edge;
      bit clears_irq = race.register == REG_IRQ_STATUS && !expect_kept;
      string where = $sformatf("race of %03h at edge %0d", race.register, race.write_edge);
      if (race.write_edge == set_edge) on_edge++;
      if (race.write_edge == set_edge + 1) after_edge++;
      if (race.first_high != set_edge + 1)
        fail($sformatf(
             "%s: irq rose in cycle %0d, the status response in %0d gives %0d",
             where,
             race.first_high,
             race.response_edge,
             set_edge + 1
             ));
      else if (clears_irq && race.last_high != race.write_edge)
        fail($sformatf(
             "%s: irq high until cycle %0d, the write clears it after cycle %0d",
             where,
             race.last_high,
             race.write_edge
             ));
      else if (!clears_irq && race.last_high != race.watch_end)
        fail($sformatf("%s: irq fell after cycle %0d", where, race.last_high));
      if (race.kept != expect_kept)
        fail($sformatf(
             "%s: completion at edge %0d and %0s, expected %0s",
             where,
             set_edge,
             race.kept ? "kept" : "cleared",
             expect_kept ? "kept" : "cleared"
             ));
    end
    $display("METRIC race_on_edge=%0d", on_edge);
    $display("METRIC race_after_edge=%0d", after_edge);
    if (on_edge == 0) fail("no race wrote in the last BUSY cycle of its job");
    if (after_edge == 0) fail("no race wrote in the cycle after the last BUSY cycle of its job");
  endfunction

  // end of test

  // CNT_CYCLES equal to the BUSY cycles taken at the ports, CNT_BUSY equal to
  // the case's count of tile and row slice products, or within its range when
  // a job was aborted, and CNT_BITLINEAR between
  function automatic void check_counters(longint unsigned cycles, longint unsigned bitlinear,
                                         longint unsigned busy);
    bit aborted = 1'b0;
    foreach (jobs[i]) begin
      logic [7:0] code = job_code(jobs[i].key);
      if (code != CODE_OK && code != CODE_BAD_DESCRIPTOR) aborted = 1'b1;
    end

    // a case whose job may be cut short, but ended OK after all, counts the
    // whole job unless the model gave a range of its own
    if (!aborted && !busy_range && busy_low >= 0 && busy_high > busy_low) begin
      $display("[tb] no job ended ABORTED, so CNT_BUSY must be %0d", busy_high);
      busy_low = busy_high;
    end
    if (busy_low < 0 || busy_high < busy_low) fail("meta.txt gives no busy_cycles");
    else if (busy_low == busy_high && busy != longint'(busy_low))
      fail($sformatf("CNT_BUSY %0d, the case gives %0d", busy, busy_low));
    else if (busy < longint'(busy_low) || busy > longint'(busy_high))
      fail($sformatf("CNT_BUSY %0d outside %0d to %0d of the case", busy, busy_low, busy_high));
    if (bitlinear < busy || bitlinear > cycles)
      fail($sformatf(
           "CNT_BITLINEAR %0d outside CNT_BUSY %0d to CNT_CYCLES %0d", bitlinear, busy, cycles));
  endfunction

  task automatic read_counter_registers();
    string names[5] = '{"cnt_cycles", "cnt_bitlinear", "cnt_busy", "cnt_rd_bytes", "cnt_wr_bytes"};
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned counts[5];
    bit ok;
    foreach (names[i]) begin
      apb_read(REG_COUNTERS + 12'(8 * i), low, ok);
      if (!ok) return;
      apb_read(REG_COUNTERS + 12'(8 * i + 4), high, ok);
      if (!ok) return;
      counts[i] = {high[15:0], low};
      $display("METRIC %s=%0d", names[i], counts[i]);
      if (high[31:16] != 0)
        fail($sformatf("%s high word %08h, bits 31:16 must read zero", names[i], high));
    end
    if (counts[3] != memory.bytes_read - read_mark)
      fail($sformatf(
           "CNT_RD_BYTES %0d, the memory saw %0d", counts[3], memory.bytes_read - read_mark));
    if (counts[4] != memory.bytes_written - write_mark)
      fail($sformatf(
           "CNT_WR_BYTES %0d, the memory saw %0d", counts[4], memory.bytes_written - write_mark));
    if (cycle_check) begin
      $display("METRIC port_busy_cycles=%0d", port_cycles);
      $display("METRIC port_jobs=%0d", port_jobs);
      $display("METRIC port_doorbell_jobs=%0d", port_doorbell_jobs);
      if (port_jobs == 0) fail("no job completed under +cycle_check");
      if (port_busy) fail("a job is still in progress at the counter read");
      if (counts[0] != port_cycles)
        fail($sformatf("CNT_CYCLES %0d, the ports give %0d", counts[0], port_cycles));
    end
    if (counter_check || busy_check) check_counters(counts[0], counts[1], counts[2]);
  endtask

  function automatic void finish_test(string reason);
    int compared;
    int mismatches;
    if (finishing) return;
    finishing = 1'b1;
    if (reason != "") fail(reason);
    if (abort_armed && abort_job_running)
      fail($sformatf("ABORT written in cycle %0d with a job running never completed", abort_write));
    else if (abort_armed)
      $display(
          "[tb] ABORT written in cycle %0d while no job was seen running, not measured", abort_write
      );
    if (abort_count > 1) $display("METRIC abort_cycles_worst=%0d", abort_worst);
    mismatches = compare_memory(compared);
    check_status_counts();
    check_kv_lines();
    $display("METRIC cycles=%0d", cycle);
    $display("METRIC bytes_read=%0d", memory.bytes_read);
    $display("METRIC bytes_written=%0d", memory.bytes_written);
    $display("METRIC read_bursts=%0d", memory.read_bursts);
    $display("METRIC write_bursts=%0d", memory.write_bursts);
    $display("METRIC kv_reads_checked=%0d", kv_reads_checked);
    $display("METRIC kv_write_stretch_max=%0d", kv_write_stretch_max);
    $display("METRIC kv_read_gap_max=%0d", kv_read_gap_max);
    if (session_fields) begin
      $display("METRIC session_bursts_ring0=%0d", session_bursts[0]);
      $display("METRIC session_bursts_ring1=%0d", session_bursts[1]);
      $display("METRIC session_turns=%0d", session_turns);
    end
    $display("[tb] %0d expect lines compared, %0d mismatching", compared, mismatches);
    if (mismatches != 0) fail($sformatf("%0d of %0d expect lines mismatch", mismatches, compared));
    else if (compared == 0) fail("no expect line was compared");
    if (failure == "") begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", failure);
      $fatal(1, "case %s", case_dir);
    end
  endfunction

  always @(posedge clk) begin
    if (!finishing && axi_errors != 0) finish_test("AXI protocol check, see [axi_chk] above");
    if (!finishing && apb_errors != 0) finish_test("APB protocol check, see [apb_chk] above");
    if (!finishing && cycle >= max_cycles)
      finish_test($sformatf(
                  "watchdog at %0d cycles, %0d reads and %0d writes in flight",
                  cycle,
                  memory.outstanding_reads(),
                  memory.outstanding_writes()
                  ));
  end

  // main sequence

  initial begin
    string err_file;
    string weight_err;
    int count;
    bit ok;

    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_at_write=%d", reset_at_write));
    void'($value$plusargs("reset_cycles=%d", reset_hold));
    if (reset_hold == 0) fail("+reset_cycles must be at least 1");
    reset_at_rd_err = $test$plusargs("reset_at_rd_err");
    if ($value$plusargs("first_reset_cycles=%d", first_reset_hold) && first_reset_hold == 0)
      fail("+first_reset_cycles must be at least 1");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_rd_bytes=%d", max_rd_bytes));
    void'($value$plusargs("min_rd_bytes=%d", min_rd_bytes));
    void'($value$plusargs("max_wr_bytes=%d", max_wr_bytes));
    if ($value$plusargs("pprot=%d", pprot_value)) $display("[tb] pprot driven as %0d", pprot_value);
    if ($value$plusargs("first_access=%s", first_access)) begin
      foreach (first_access[i]) if (first_access[i] == ",") first_access.putc(i, " ");
      $display("[tb] first access after reset: %s", first_access);
    end
    if ($test$plusargs("counters")) read_counters = 1'b1;
    if ($test$plusargs("log_writes")) log_writes = 1'b1;
    if ($test$plusargs("log_reads")) log_reads = 1'b1;
    void'($value$plusargs("min_reads_open=%d", min_reads_open));
    if ($test$plusargs("counter_check")) begin
      counter_check = 1'b1;
      cycle_check   = 1'b1;
      read_counters = 1'b1;
    end
    if ($test$plusargs("busy_check")) begin
      busy_check = 1'b1;
      read_counters = 1'b1;
    end
    if ($test$plusargs("cycle_check")) begin
      cycle_check   = 1'b1;
      read_counters = 1'b1;
    end
    $display("[tb] case %s, build C=%0d H=%0d F=%0d P_ROPE=%0d", case_dir, C_CAP, H_CAP, F_CAP,
             P_ROPE_CAP);

    count = memory.load({case_dir, "/memory.hex"});
    if (count < 0) fail($sformatf("cannot open %s/memory.hex", case_dir));
    else $display("[tb] %0d memory lines loaded", count);
    load_program({case_dir, "/apb.txt"});
    load_meta({case_dir, "/meta.txt"});
    load_results(case_dir);
    load_kv_lines(case_dir);
    load_free(case_dir);
    if ($value$plusargs("err_file=%s", err_file)) begin
      if (memory.load_faults(err_file) < 0) fail($sformatf("cannot open %s", err_file));
    end else begin
      void'(memory.load_faults({case_dir, "/errors.txt"}));
    end
    if ($value$plusargs("weight_err=%s", weight_err)) add_weight_fault(weight_err);
    if (failure != "") finish_test("");

    // power-up reset, low from time 0
    if (first_reset_hold != 0) begin
      reset_engine(int'(first_reset_hold));
      $display("[tb] edges with rst_n low in the power-up reset: %0d", first_reset_edges);
      if (first_reset_edges != first_reset_hold)
        fail($sformatf(
             "power-up reset of %0d edges, %0d expected", first_reset_edges, first_reset_hold));
    end else begin
      repeat (2) @(negedge clk);
      reset_engine(RESET_CYCLES);
    end
    run_program(ok);

    // reset under traffic, then the whole program again
    if (reset_at != 0 || reset_at_write != 0 || reset_at_rd_err) begin
      if (!abort_program) begin
        fail($sformatf(
             "the %s falls after the program ended at cycle %0d",
             reset_at_rd_err ? "read error beat" : "reset point",
             cycle
             ));
      end else begin
        reset_done = 1'b1;
        abort_program = 1'b0;
        reset_engine(int'(reset_hold));
        irq_waits = 0;
        ok = failure == "";
        if (ok) run_program(ok);
      end
    end

    // quiet bus and counters
    if (failure == "") begin
      wait_cycles(64);
      if (memory.outstanding_reads() != 0 || memory.outstanding_writes() != 0 || arvalid ||
          awvalid || wvalid)
        fail($sformatf(
             "AXI still active after the program: %0d reads, %0d writes in flight",
             memory.outstanding_reads(),
             memory.outstanding_writes()
             ));
      if (read_counters) read_counter_registers();
      if (races.size() != 0) check_races();
      $display("METRIC max_reads_open=%0d", reads_peak);
      if (reads_peak < min_reads_open)
        fail($sformatf(
             "at most %0d read bursts were outstanding, the test needs %0d",
             reads_peak,
             min_reads_open
             ));
      if (max_rd_bytes != 0 && memory.bytes_read > max_rd_bytes)
        fail($sformatf("%0d bytes read, at most %0d expected", memory.bytes_read, max_rd_bytes));
      if (memory.bytes_read < min_rd_bytes)
        fail($sformatf("%0d bytes read, at least %0d expected", memory.bytes_read, min_rd_bytes));
      if (max_wr_bytes != 0 && memory.bytes_written > max_wr_bytes)
        fail($sformatf("%0d bytes written, at most %0d expected", memory.bytes_written, max_wr_bytes
             ));
      if (reset_at_rd_err && !error_reset_checked)
        fail("the reset after the read error beat was never checked");
    end
    finish_test("");
  end

endmodule
