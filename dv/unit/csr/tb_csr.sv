// Unit testbench for sn_csr
module tb_csr;
  import sn_pkg::*;

  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] STATUS = 12'h00c;
  localparam logic [11:0] RING_BASE = 12'h010;
  localparam logic [11:0] RING_SIZE = 12'h014;
  localparam logic [11:0] RING_TAIL = 12'h018;
  localparam logic [11:0] RING_HEAD = 12'h01c;
  localparam logic [11:0] IRQ_STATUS = 12'h020;
  localparam logic [11:0] IRQ_ENABLE = 12'h024;
  localparam logic [11:0] ERR_CODE = 12'h028;
  localparam logic [11:0] ERR_DETAIL = 12'h02c;
  localparam logic [11:0] ERR_SLOT = 12'h030;
  localparam logic [11:0] CNT_FIRST = 12'h040;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   checks = 0;

  always #5 clk = ~clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  sn_ring_if ring ();
  sn_perf_if perf ();

  // Sequencer side, driven by the test
  logic busy = 1'b0;
  logic complete = 1'b0;
  code_e complete_code = CODE_NONE;
  logic [31:0] complete_detail = '0;
  logic complete_ring_err = 1'b0;
  logic [4:0] perf_events = '0;

  assign ring.busy = busy;
  assign ring.complete = complete;
  assign ring.complete_code = complete_code;
  assign ring.complete_detail = complete_detail;
  assign ring.complete_ring_err = complete_ring_err;
  assign perf.job_active = perf_events[0];
  assign perf.bitlinear = perf_events[1];
  assign perf.array_busy = perf_events[2];
  assign perf.rd_beat = perf_events[3];
  assign perf.wr_beat = perf_events[4];

  sn_csr u_csr (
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
      .irq(irq),
      .ring(ring.csr),
      .perf(perf.csr)
  );

  // Abort pulse and counter event tracking
  int abort_cycles = 0;
  longint expected_count[5];

  always @(posedge clk) begin
    if (rst_n && ring.abort) abort_cycles++;
    if (!rst_n) begin
      for (int i = 0; i < 5; i++) expected_count[i] = 0;
    end else begin
      for (int i = 0; i < 5; i++) begin
        if (perf_events[i]) expected_count[i] += (i >= 3) ? 16 : 1;
      end
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) $fatal(1, "check failed: %s", what);
    checks++;
  endtask

  // APB access, setup then one access cycle. Inputs change on the falling
  // edge and outputs are sampled just before the rising edge that ends the
  // access. The hook drives a sequencer completion in the access cycle.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                     input bit with_complete = 0, input code_e code = CODE_OK,
                     input bit ring_err = 0, input logic [31:0] detail = '0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    if (with_complete) begin
      complete = 1'b1;
      complete_code = code;
      complete_ring_err = ring_err;
      complete_detail = detail;
    end
    #2;
    if (pready !== 1'b1) $fatal(1, "pready low in the access phase at %h", addr);
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    complete = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 0);
    logic [31:0] rdata;
    logic error;
    apb(1, addr, data, 4'hf, rdata, error);
    check(error == expect_error, $sformatf("write %h error %b", addr, error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb(0, addr, '0, 4'h0, data, error);
    check(!error, $sformatf("read %h error", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    read_reg(addr, data);
    check(data == value, $sformatf("reg %h is %h, expected %h", addr, data, value));
  endtask

  task automatic pulse_complete(input code_e code, input bit ring_err, input logic [31:0] detail);
    @(negedge clk);
    complete = 1'b1;
    complete_code = code;
    complete_ring_err = ring_err;
    complete_detail = detail;
    @(negedge clk);
    complete = 1'b0;
  endtask

  task automatic reset_with_access(input bit write);
    logic [31:0] rdata;
    logic error;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(pready === 1'b0, "pready low in reset");
    end
    // Setup phase in the last reset cycle, access phase in the first one after
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = write ? IRQ_ENABLE : ID;
    pwdata = 32'h3;
    pstrb = 4'hf;
    #2;
    check(pready === 1'b0, "pready low in reset");
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #2;
    check(pready === 1'b1, "pready after reset");
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    check(!error, "first access after reset");
    if (!write) check(rdata == 32'h534e_5055, "ID in the first cycle after reset");
  endtask

  `include "sn_tb_seed.sv"

  initial begin
    logic [31:0] data;
    logic [31:0] value;
    logic error;
    logic [11:0] unmapped[6];
    logic [11:0] read_only[7];

    seed_random(4242);

    // Reset values, with a read in the first cycle after reset
    reset_with_access(0);
    expect_reg(ID, 32'h534e_5055);
    expect_reg(VERSION, 32'h0001_0000);
    expect_reg(CTRL, 0);
    expect_reg(STATUS, 0);
    expect_reg(RING_BASE, 0);
    expect_reg(RING_SIZE, 0);
    expect_reg(RING_TAIL, 0);
    expect_reg(RING_HEAD, 0);
    expect_reg(IRQ_STATUS, 0);
    expect_reg(IRQ_ENABLE, 0);
    expect_reg(ERR_CODE, 0);
    expect_reg(ERR_DETAIL, 0);
    expect_reg(ERR_SLOT, 0);
    for (int i = 0; i < 10; i++) expect_reg(CNT_FIRST + 12'(4 * i), 0);
    check(irq == 1'b0, "irq after reset");

    // Write in the first cycle after reset
    reset_with_access(1);
    expect_reg(IRQ_ENABLE, 3);
    write_reg(IRQ_ENABLE, 0);

    // Read-write fields
    for (int n = 0; n < 20; n++) begin
      value = $urandom;
      write_reg(RING_BASE, value);
      expect_reg(RING_BASE, {value[31:6], 6'h0});
      write_reg(RING_SIZE, value);
      expect_reg(RING_SIZE, {16'h0, value[15:0]});
      write_reg(IRQ_ENABLE, value);
      expect_reg(IRQ_ENABLE, {30'h0, value[1:0]});
    end
    write_reg(RING_SIZE, 100);
    write_reg(RING_TAIL, 99);
    expect_reg(RING_TAIL, 99);
    write_reg(RING_TAIL, 32'hffff_0007);
    expect_reg(RING_TAIL, 7);
    write_reg(CTRL, 32'hffff_fff9);
    expect_reg(CTRL, 1);
    write_reg(CTRL, 0);
    expect_reg(CTRL, 0);
    write_reg(IRQ_ENABLE, 0);

    // Read-only registers ignore writes without error
    read_only = '{ID, VERSION, STATUS, RING_HEAD, ERR_DETAIL, ERR_SLOT, CNT_FIRST};
    foreach (read_only[i]) begin
      read_reg(read_only[i], data);
      write_reg(read_only[i], ~data);
      expect_reg(read_only[i], data);
    end
    write_reg(CNT_FIRST + 12'h24, 32'h1234);
    expect_reg(CNT_FIRST + 12'h24, 0);

    // Unmapped reads return zero with PSLVERR
    unmapped = '{12'h034, 12'h038, 12'h03c, 12'h068, 12'h100, 12'hffc};
    foreach (unmapped[i]) begin
      apb(0, unmapped[i], '0, 4'h0, data, error);
      check(error && data == 0, $sformatf("unmapped read %h", unmapped[i]));
    end

    // Partial strobes are ignored with PSLVERR
    for (int s = 0; s < 15; s++) begin
      apb(1, IRQ_ENABLE, 32'h3, 4'(s), data, error);
      check(error, "partial write error");
      expect_reg(IRQ_ENABLE, 0);
      apb(1, CTRL, 32'h1, 4'(s), data, error);
      check(error, "partial CTRL write error");
      expect_reg(CTRL, 0);
    end
    apb(1, RING_SIZE, 32'h5, 4'h7, data, error);
    check(error, "partial RING_SIZE error");
    expect_reg(RING_SIZE, 100);

    // Ring configuration only while disabled and idle
    write_reg(RING_SIZE, 8);
    write_reg(RING_TAIL, 5);
    write_reg(CTRL, 1);
    write_reg(RING_BASE, 32'h1000, 1);
    write_reg(RING_SIZE, 4, 1);
    expect_reg(RING_SIZE, 8);
    expect_reg(RING_TAIL, 5);
    write_reg(CTRL, 0);
    @(negedge clk);
    busy = 1'b1;
    write_reg(RING_BASE, 32'h2000, 1);
    write_reg(RING_SIZE, 3, 1);
    expect_reg(STATUS, 32'h3);
    @(negedge clk);
    busy = 1'b0;
    expect_reg(RING_SIZE, 8);
    expect_reg(RING_BASE, {value[31:6], 6'h0});

    // Tail range
    write_reg(RING_TAIL, 8, 1);
    write_reg(RING_TAIL, 32'h0001_0009, 1);
    expect_reg(RING_TAIL, 5);

    // Accepted base and size writes clear head and tail
    write_reg(RING_BASE, 32'h0000_4040);
    expect_reg(RING_BASE, 32'h0000_4040);
    expect_reg(RING_TAIL, 0);
    write_reg(RING_SIZE, 5);
    write_reg(RING_TAIL, 3);
    expect_reg(STATUS, 32'h2);

    // Head advances and wraps
    for (int n = 1; n <= 12; n++) begin
      pulse_complete(CODE_OK, 0, 0);
      expect_reg(RING_HEAD, n % 5);
      expect_reg(STATUS, ((n % 5) == 3) ? 0 : 2);
    end
    write_reg(RING_SIZE, 5);
    expect_reg(RING_HEAD, 0);
    expect_reg(RING_TAIL, 0);
    write_reg(RING_SIZE, 1);
    pulse_complete(CODE_OK, 0, 0);
    expect_reg(RING_HEAD, 0);
    write_reg(RING_SIZE, 16'hffff);
    for (int n = 0; n < 3; n++) pulse_complete(CODE_OK, 0, 0);
    expect_reg(RING_HEAD, 3);
    write_reg(RING_TAIL, 1);
    pulse_complete(CODE_OK, 0, 0);
    write_reg(RING_TAIL, 4);
    expect_reg(STATUS, 0);
    write_reg(IRQ_STATUS, 3);

    // Interrupt status and enable
    expect_reg(IRQ_STATUS, 0);
    pulse_complete(CODE_OK, 0, 0);
    expect_reg(IRQ_STATUS, 1);
    check(irq == 0, "irq masked");
    write_reg(IRQ_ENABLE, 1);
    check(irq == 1, "irq on DONE");
    write_reg(IRQ_STATUS, 2);
    expect_reg(IRQ_STATUS, 1);
    write_reg(IRQ_STATUS, 1);
    expect_reg(IRQ_STATUS, 0);
    check(irq == 0, "irq cleared");
    pulse_complete(CODE_BAD_TOKEN, 0, 32'd17);
    expect_reg(IRQ_STATUS, 2);
    check(irq == 0, "ERROR masked");
    write_reg(IRQ_ENABLE, 2);
    check(irq == 1, "irq on ERROR");
    write_reg(IRQ_STATUS, 2);
    check(irq == 0, "ERROR cleared");
    pulse_complete(CODE_OK, 1, 0);
    expect_reg(IRQ_STATUS, 3);
    write_reg(IRQ_STATUS, 3);

    // Clear in the same cycle as a setting event leaves the bit set
    pulse_complete(CODE_OK, 0, 0);
    apb(1, IRQ_STATUS, 32'h1, 4'hf, data, error, 1, CODE_OK);
    expect_reg(IRQ_STATUS, 1);
    pulse_complete(CODE_AXI_SLVERR, 0, 0);
    apb(1, IRQ_STATUS, 32'h3, 4'hf, data, error, 1, CODE_AXI_DECERR);
    expect_reg(IRQ_STATUS, 2);
    apb(1, IRQ_STATUS, 32'h3, 4'hf, data, error, 1, CODE_OK);
    expect_reg(IRQ_STATUS, 1);
    write_reg(IRQ_STATUS, 3);
    expect_reg(IRQ_STATUS, 0);

    // Error log keeps the first error
    write_reg(ERR_CODE, 32'h8000_0000);
    write_reg(RING_SIZE, 10);
    write_reg(RING_TAIL, 9);
    pulse_complete(CODE_OK, 0, 0);
    pulse_complete(CODE_OK, 0, 0);
    expect_reg(ERR_CODE, 0);
    pulse_complete(CODE_BAD_TRIT, 0, 32'h0305_0012);
    pulse_complete(CODE_AXI_DECERR, 1, 32'h1000);
    expect_reg(ERR_CODE, 32'h8000_0000 | CODE_BAD_TRIT);
    expect_reg(ERR_DETAIL, 32'h0305_0012);
    expect_reg(ERR_SLOT, 2);
    write_reg(ERR_CODE, 32'h7fff_ffff);
    expect_reg(ERR_CODE, 32'h8000_0000 | CODE_BAD_TRIT);
    write_reg(ERR_CODE, 32'h8000_0000);
    expect_reg(ERR_CODE, 0);
    pulse_complete(CODE_OK, 1, 32'h55);
    expect_reg(ERR_CODE, 32'h8000_0100 | CODE_OK);
    expect_reg(ERR_DETAIL, 32'h55);
    expect_reg(ERR_SLOT, 4);

    // Clear against a new error records the new one
    apb(1, ERR_CODE, 32'h8000_0000, 4'hf, data, error, 1, CODE_AXI_SLVERR, 0, 32'h0000_2340);
    expect_reg(ERR_CODE, 32'h8000_0000 | CODE_AXI_SLVERR);
    expect_reg(ERR_DETAIL, 32'h2340);
    expect_reg(ERR_SLOT, 5);
    apb(1, ERR_CODE, 32'h8000_0000, 4'hf, data, error, 1, CODE_OK, 0, 0);
    expect_reg(ERR_CODE, 0);
    write_reg(IRQ_STATUS, 3);

    // Abort while idle and while busy
    write_reg(CTRL, 1);
    expect_reg(CTRL, 1);
    abort_cycles = 0;
    write_reg(CTRL, 2);
    repeat (3) @(posedge clk);
    check(abort_cycles == 1, "abort pulse while idle");
    expect_reg(CTRL, 0);
    write_reg(CTRL, 1);
    @(negedge clk);
    busy = 1'b1;
    abort_cycles = 0;
    write_reg(CTRL, 3);
    repeat (3) @(posedge clk);
    check(abort_cycles == 1, "abort pulse while busy");
    expect_reg(CTRL, 0);
    pulse_complete(CODE_ABORTED, 0, 0);
    @(negedge clk);
    busy = 1'b0;
    expect_reg(IRQ_STATUS, 2);
    expect_reg(ERR_CODE, 32'h8000_0000 | CODE_ABORTED);
    write_reg(CTRL, 32'h4);
    check(abort_cycles == 1, "no abort from CNT_CLEAR");

    // Counters
    write_reg(CTRL, 32'h4);
    repeat (2) @(posedge clk);
    for (int i = 0; i < 5; i++) expected_count[i] = 0;
    for (int n = 0; n < 3000; n++) begin
      @(negedge clk);
      perf_events = 5'($urandom);
    end
    @(negedge clk);
    perf_events = '0;
    @(negedge clk);
    for (int i = 0; i < 5; i++) begin
      expect_reg(CNT_FIRST + 12'(8 * i), 32'(expected_count[i]));
      expect_reg(CNT_FIRST + 12'(8 * i + 4), 32'(expected_count[i] >> 32));
    end
    check(expected_count[3] > 0 && expected_count[0] > 0, "counters moved");
    $display("counters after random events: %0d %0d %0d %0d %0d", expected_count[0],
             expected_count[1], expected_count[2], expected_count[3], expected_count[4]);
    @(negedge clk);
    perf_events = 5'h1f;
    write_reg(CTRL, 32'h4);
    perf_events = '0;
    @(negedge clk);
    for (int i = 0; i < 5; i++) begin
      read_reg(CNT_FIRST + 12'(8 * i), data);
      check(data <= 32, "counter cleared");
    end
    write_reg(CTRL, 32'h5);
    expect_reg(CTRL, 1);

    if (checks == 0) $fatal(1, "no checks ran");
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
