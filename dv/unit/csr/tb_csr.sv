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
  localparam logic [11:0] CTRL1 = 12'h088;
  localparam logic [11:0] STATUS1 = 12'h08c;
  localparam logic [11:0] RING1_BASE = 12'h090;
  localparam logic [11:0] RING1_SIZE = 12'h094;
  localparam logic [11:0] RING1_TAIL = 12'h098;
  localparam logic [11:0] RING1_HEAD = 12'h09c;
  localparam logic [11:0] RING_STRIDE = 12'h080;

  localparam logic [31:0] ID_VALUE = 32'h534e_5055;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;
  localparam logic [31:0] ERR_VALID = 32'h8000_0000;
  localparam logic [31:0] ERR_RING_ERR = 32'h0000_0100;
  localparam logic [31:0] ERR_RING1 = 32'h0000_0200;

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

  sn_ring_if ring0 ();
  sn_ring_if ring1 ();
  sn_perf_if perf ();

  // Sequencer side of both rings, driven by the test
  logic [1:0] busy = '0;
  logic [1:0] complete = '0;
  code_e complete_code[2] = '{CODE_NONE, CODE_NONE};
  logic [31:0] complete_detail[2] = '{32'h0, 32'h0};
  logic [1:0] complete_ring_err = '0;
  logic [4:0] perf_events = '0;

  assign ring0.busy = busy[0];
  assign ring0.complete = complete[0];
  assign ring0.complete_code = complete_code[0];
  assign ring0.complete_detail = complete_detail[0];
  assign ring0.complete_ring_err = complete_ring_err[0];
  assign ring1.busy = busy[1];
  assign ring1.complete = complete[1];
  assign ring1.complete_code = complete_code[1];
  assign ring1.complete_detail = complete_detail[1];
  assign ring1.complete_ring_err = complete_ring_err[1];
  assign perf.job_active = perf_events[0];
  assign perf.bitlinear = perf_events[1];
  assign perf.array_busy = perf_events[2];
  assign perf.rd_beat = perf_events[3];
  assign perf.wr_beat = perf_events[4];

  // Ring outputs as arrays
  logic [1:0] ring_enable;
  logic [1:0] ring_abort;
  logic [1:0] ring_layer_switch;
  logic [1:0][31:6] ring_base;
  logic [1:0][15:0] ring_size;
  logic [1:0][15:0] ring_head;
  logic [1:0][15:0] ring_tail;

  assign ring_enable = {ring1.enable, ring0.enable};
  assign ring_abort = {ring1.abort, ring0.abort};
  assign ring_layer_switch = {ring1.layer_switch, ring0.layer_switch};
  assign ring_base = {ring1.base, ring0.base};
  assign ring_size = {ring1.size, ring0.size};
  assign ring_head = {ring1.head, ring0.head};
  assign ring_tail = {ring1.tail, ring0.tail};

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
      .ring0(ring0.csr),
      .ring1(ring1.csr),
      .perf(perf.csr)
  );

  task automatic check(input bit condition, input string what);
    if (!condition) $fatal(1, "check failed: %s", what);
    checks++;
  endtask

  // Reference model of the register block, written from the register map. It
  // steps on every clock edge from the inputs of the cycle before the edge.
  typedef struct packed {
    logic [1:0] enable;
    logic [1:0] abort;
    logic [1:0] layer_switch;
    logic [1:0][31:6] base;
    logic [1:0][15:0] size;
    logic [1:0][15:0] tail;
    logic [1:0][15:0] head;
    logic [3:0] irq_status;
    logic [3:0] irq_enable;
    logic err_valid;
    logic err_ring;
    logic err_ring_err;
    logic [7:0] err_code;
    logic [31:0] err_detail;
    logic [15:0] err_slot;
    logic [4:0][47:0] count;
  } model_t;

  model_t model;
  bit model_live = 1'b0;

  // Events the random phase must reach
  int both_complete_cycles = 0;
  int ring1_logged = 0;
  int tie_logged = 0;

  function automatic logic [11:0] ring_offset(input int ring, input logic [11:0] offset);
    return offset + 12'(ring) * RING_STRIDE;
  endfunction

  function automatic model_t model_next(input model_t now, output int logged_ring);
    model_t next = now;
    logic [11:0] offset = {paddr[11:2], 2'b00};
    bit write = psel && penable && pwrite && (pstrb == 4'hf);
    bit log_open;

    // Ring registers
    for (int r = 0; r < 2; r++) begin
      bit config_open = !now.enable[r] && !busy[r];
      next.abort[r] = 1'b0;
      if (write && offset == ring_offset(r, CTRL)) begin
        next.enable[r] = pwdata[0] && !pwdata[1];
        next.abort[r] = pwdata[1];
        next.layer_switch[r] = pwdata[3];
      end
      if (complete[r]) begin
        if (now.size[r] == 0) $fatal(1, "test error: ring %0d completes with RING_SIZE 0", r);
        next.head[r] = 16'((32'(now.head[r]) + 1) % 32'(now.size[r]));
      end
      if (write && offset == ring_offset(r, RING_TAIL) && pwdata[15:0] < now.size[r]) begin
        next.tail[r] = pwdata[15:0];
      end
      if (write && config_open && offset == ring_offset(r, RING_BASE)) begin
        next.base[r] = pwdata[31:6];
        next.head[r] = '0;
        next.tail[r] = '0;
      end
      if (write && config_open && offset == ring_offset(r, RING_SIZE)) begin
        next.size[r] = pwdata[15:0];
        next.head[r] = '0;
        next.tail[r] = '0;
      end
    end

    // Interrupt status
    if (write && offset == IRQ_STATUS) next.irq_status = now.irq_status & ~pwdata[3:0];
    if (write && offset == IRQ_ENABLE) next.irq_enable = pwdata[3:0];
    for (int r = 0; r < 2; r++) begin
      if (complete[r] && complete_code[r] == CODE_OK) next.irq_status[2*r] = 1'b1;
      if (complete[r] && (complete_code[r] != CODE_OK || complete_ring_err[r])) begin
        next.irq_status[2*r+1] = 1'b1;
      end
    end

    // Error log
    log_open = !now.err_valid || (write && offset == ERR_CODE && pwdata[31]);
    if (write && offset == ERR_CODE && pwdata[31]) begin
      next.err_valid = 1'b0;
      next.err_ring = 1'b0;
      next.err_ring_err = 1'b0;
      next.err_code = '0;
      next.err_detail = '0;
      next.err_slot = '0;
    end
    logged_ring = -1;
    for (int r = 0; r < 2; r++) begin
      if (log_open && logged_ring < 0 && complete[r] &&
          (complete_code[r] != CODE_OK || complete_ring_err[r])) begin
        next.err_valid = 1'b1;
        next.err_ring = 1'(r);
        next.err_ring_err = complete_ring_err[r];
        next.err_code = complete_code[r];
        next.err_detail = complete_detail[r];
        next.err_slot = now.head[r];
        logged_ring = r;
      end
    end

    // Counters
    if (write && offset == CTRL && pwdata[2]) begin
      next.count = '0;
    end else begin
      for (int i = 0; i < 5; i++) begin
        if (perf_events[i]) next.count[i] = now.count[i] + ((i >= 3) ? 48'd16 : 48'd1);
      end
    end
    return next;
  endfunction

  always @(posedge clk) begin
    int logged_ring;
    if (!rst_n) begin
      model <= '0;
      model_live <= 1'b1;
    end else begin
      model <= model_next(model, logged_ring);
      if (complete == 2'b11) both_complete_cycles++;
      if (logged_ring == 1) ring1_logged++;
      if (logged_ring == 0 && complete[1] && (complete_code[1] != CODE_OK || complete_ring_err[1])) begin
        tie_logged++;
      end
    end
  end

  function automatic void model_read(input logic [11:0] addr, output logic [31:0] data,
                                     output bit error);
    logic [11:0] offset = {addr[11:2], 2'b00};
    int index;
    data  = '0;
    error = 1'b0;
    case (offset)
      ID: data = ID_VALUE;
      VERSION: data = VERSION_VALUE;
      IRQ_STATUS: data = 32'(model.irq_status);
      IRQ_ENABLE: data = 32'(model.irq_enable);
      ERR_CODE: data = {model.err_valid, 21'h0, model.err_ring, model.err_ring_err, model.err_code};
      ERR_DETAIL: data = model.err_detail;
      ERR_SLOT: data = 32'(model.err_slot);
      default: begin
        error = 1'b1;
        if (offset >= CNT_FIRST && offset < CNT_FIRST + 12'h028) begin
          index = int'((offset - CNT_FIRST) >> 3);
          data  = offset[2] ? 32'(model.count[index][47:32]) : model.count[index][31:0];
          error = 1'b0;
        end
        for (int r = 0; r < 2; r++) begin
          if (offset == ring_offset(r, CTRL)) begin
            data  = {28'h0, model.layer_switch[r], 2'b00, model.enable[r]};
            error = 1'b0;
          end else if (offset == ring_offset(r, STATUS)) begin
            data  = {30'h0, model.head[r] != model.tail[r], busy[r]};
            error = 1'b0;
          end else if (offset == ring_offset(r, RING_BASE)) begin
            data  = {model.base[r], 6'h0};
            error = 1'b0;
          end else if (offset == ring_offset(r, RING_SIZE)) begin
            data  = 32'(model.size[r]);
            error = 1'b0;
          end else if (offset == ring_offset(r, RING_TAIL)) begin
            data  = 32'(model.tail[r]);
            error = 1'b0;
          end else if (offset == ring_offset(r, RING_HEAD)) begin
            data  = 32'(model.head[r]);
            error = 1'b0;
          end
        end
      end
    endcase
  endfunction

  function automatic bit model_write_error(input logic [11:0] addr, input logic [31:0] data,
                                           input logic [3:0] strb);
    logic [11:0] offset = {addr[11:2], 2'b00};
    if (strb != 4'hf) return 1'b1;
    for (int r = 0; r < 2; r++) begin
      if ((offset == ring_offset(
              r, RING_BASE
          ) || offset == ring_offset(
              r, RING_SIZE
          )) && (model.enable[r] || busy[r])) begin
        return 1'b1;
      end
      if (offset == ring_offset(r, RING_TAIL) && data[15:0] >= model.size[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ring outputs and irq against the model in every cycle
  always @(negedge clk) begin
    if (model_live && rst_n) begin
      for (int r = 0; r < 2; r++) begin
        check(ring_enable[r] == model.enable[r], $sformatf("ring %0d enable", r));
        check(ring_abort[r] == model.abort[r], $sformatf("ring %0d abort", r));
        check(ring_layer_switch[r] == model.layer_switch[r], $sformatf("ring %0d layer_switch", r));
        check(ring_base[r] == model.base[r], $sformatf("ring %0d base", r));
        check(ring_size[r] == model.size[r], $sformatf("ring %0d size", r));
        check(ring_head[r] == model.head[r], $sformatf("ring %0d head", r));
        check(ring_tail[r] == model.tail[r], $sformatf("ring %0d tail", r));
      end
      check(irq == ((model.irq_status & model.irq_enable) != '0), "irq against the model");
    end
  end

  // APB access, setup then one access cycle. Inputs change on the falling
  // edge and outputs are sampled just before the rising edge that ends the
  // access. The hook drives a completion of the rings in complete_rings in the
  // access cycle. Every response is also checked against the model.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                     input bit [1:0] complete_rings = 2'b00, input code_e code = CODE_OK,
                     input bit ring_err = 0, input logic [31:0] detail = '0);
    logic [31:0] model_data;
    bit model_error;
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
    for (int r = 0; r < 2; r++) begin
      if (complete_rings[r]) begin
        complete[r] = 1'b1;
        complete_code[r] = code;
        complete_ring_err[r] = ring_err;
        complete_detail[r] = detail;
      end
    end
    #2;
    if (pready !== 1'b1) $fatal(1, "pready low in the access phase at %h", addr);
    rdata = prdata;
    error = pslverr;
    if (write) begin
      model_error = model_write_error(addr, data, pstrb);
      check(error === model_error, $sformatf(
            "write %h PSLVERR %b, model %b", addr, error, model_error));
    end else begin
      model_read(addr, model_data, model_error);
      check(error === model_error && rdata === model_data, $sformatf(
            "read %h gave %h/%b, model %h/%b", addr, rdata, error, model_data, model_error));
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    complete = complete & ~complete_rings;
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

  task automatic pulse_complete(input code_e code, input bit ring_err, input logic [31:0] detail,
                                input int ring = 0);
    @(negedge clk);
    complete[ring] = 1'b1;
    complete_code[ring] = code;
    complete_ring_err[ring] = ring_err;
    complete_detail[ring] = detail;
    @(negedge clk);
    complete[ring] = 1'b0;
  endtask

  // Completion of both rings on the same edge
  task automatic pulse_both(input code_e code0, input bit ring_err0, input logic [31:0] detail0,
                            input code_e code1, input bit ring_err1, input logic [31:0] detail1);
    @(negedge clk);
    complete = 2'b11;
    complete_code = '{code0, code1};
    complete_ring_err = {ring_err1, ring_err0};
    complete_detail = '{detail0, detail1};
    @(negedge clk);
    complete = 2'b00;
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
    if (!write) check(rdata == ID_VALUE, "ID in the first cycle after reset");
  endtask

  // Sequencer stand-in for the random phase. A ring takes a slot while
  // enabled with head and tail apart, and a job ends after a random time, or
  // soon with ABORTED once its ring's abort pulse is seen. While both rings
  // run, their jobs often end on the same edge.
  bit sequencer_on = 1'b0;
  int rest[2] = '{0, 0};
  bit aborted[2] = '{0, 0};

  always @(negedge clk) begin
    bit together;
    if (sequencer_on) begin
      perf_events = 5'($urandom);
      together = (busy == 2'b11) && (complete == 2'b00) && ($urandom_range(0, 5) == 0);
      for (int r = 0; r < 2; r++) begin
        if (complete[r]) begin
          complete[r] = 1'b0;
          busy[r] = 1'b0;
          aborted[r] = 1'b0;
          rest[r] = $urandom_range(1, 4);
        end else if (busy[r]) begin
          if (ring_abort[r]) aborted[r] = 1'b1;
          if (together || $urandom_range(0, aborted[r] ? 2 : 10) == 0) begin
            complete[r] = 1'b1;
            complete_code[r] = aborted[r] ? CODE_ABORTED : code_e'($urandom_range(1, 7));
            complete_ring_err[r] = ($urandom_range(0, 4) == 0);
            complete_detail[r] = $urandom;
          end
        end else if (rest[r] > 0) begin
          rest[r]--;
        end else if (ring_enable[r] && ring_head[r] != ring_tail[r]) begin
          busy[r] = 1'b1;
        end
      end
    end
  end

  // One random access, weighted towards the ring registers of both rings
  task automatic random_access();
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic [3:0] strb;
    logic error;
    int ring;
    int pick;
    logic [11:0] unmapped[8] = '{
        12'h034,
        12'h03c,
        12'h068,
        12'h080,
        12'h084,
        12'h0a0,
        12'h800,
        12'hffc
    };

    ring = $urandom_range(0, 1);
    pick = $urandom_range(0, 19);
    data = $urandom;
    case (pick)
      0, 1, 2: begin
        addr = ring_offset(ring, CTRL);
        data[0] = ($urandom_range(0, 3) != 0);
        data[1] = ($urandom_range(0, 11) == 0);
        data[2] = ($urandom_range(0, 7) == 0);
      end
      3, 4: begin
        addr = ring_offset(ring, RING_TAIL);
        data[15:0] = 16'($urandom_range(0, 7));
      end
      5: begin
        addr = ring_offset(ring, RING_SIZE);
        data[15:0] = ($urandom_range(0, 9) == 0) ? 16'hffff : 16'($urandom_range(0, 6));
      end
      6: addr = ring_offset(ring, RING_BASE);
      7: addr = ring_offset(ring, STATUS);
      8: addr = ring_offset(ring, RING_HEAD);
      9: addr = IRQ_STATUS;
      10: addr = IRQ_ENABLE;
      11, 12: addr = ERR_CODE;
      13: addr = ($urandom_range(0, 1) == 0) ? ERR_DETAIL : ERR_SLOT;
      14: addr = CNT_FIRST + 12'(4 * $urandom_range(0, 9));
      15: addr = unmapped[$urandom_range(0, 7)];
      16: addr = ($urandom_range(0, 1) == 0) ? ID : VERSION;
      default: addr = ring_offset(ring, 12'(4 * $urandom_range(2, 7)));
    endcase
    addr[1:0] = 2'($urandom);
    strb = ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hf;
    apb($urandom_range(0, 1), addr, data, strb, rdata, error);
    repeat ($urandom_range(0, 2)) @(negedge clk);
  endtask

  `include "sn_tb_seed.sv"

  initial begin
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] count;
    logic error;
    logic [11:0] unmapped[12];
    logic [11:0] read_only[9];

    seed_random(4242);

    // Reset values, with a read in the first cycle after reset
    reset_with_access(0);
    expect_reg(ID, ID_VALUE);
    expect_reg(VERSION, VERSION_VALUE);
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
    expect_reg(CTRL1, 0);
    expect_reg(STATUS1, 0);
    expect_reg(RING1_BASE, 0);
    expect_reg(RING1_SIZE, 0);
    expect_reg(RING1_TAIL, 0);
    expect_reg(RING1_HEAD, 0);
    check(irq == 1'b0, "irq after reset");

    // Write in the first cycle after reset
    reset_with_access(1);
    expect_reg(IRQ_ENABLE, 3);
    write_reg(IRQ_ENABLE, 0);

    // Ring 0 alone, as in 1.0, up to the ring 1 tests

    // Read-write fields
    for (int n = 0; n < 20; n++) begin
      value = $urandom;
      write_reg(RING_BASE, value);
      expect_reg(RING_BASE, {value[31:6], 6'h0});
      write_reg(RING_SIZE, value);
      expect_reg(RING_SIZE, {16'h0, value[15:0]});
      write_reg(IRQ_ENABLE, value);
      expect_reg(IRQ_ENABLE, {28'h0, value[3:0]});
    end
    write_reg(RING_SIZE, 100);
    write_reg(RING_TAIL, 99);
    expect_reg(RING_TAIL, 99);
    write_reg(RING_TAIL, 32'hffff_0007);
    expect_reg(RING_TAIL, 7);
    write_reg(CTRL, 32'hffff_fff1);
    expect_reg(CTRL, 1);
    write_reg(CTRL, 0);
    expect_reg(CTRL, 0);
    write_reg(IRQ_ENABLE, 0);

    // Read-only registers ignore writes without error
    read_only = '{
        ID,
        VERSION,
        STATUS,
        RING_HEAD,
        ERR_DETAIL,
        ERR_SLOT,
        CNT_FIRST,
        STATUS1,
        RING1_HEAD
    };
    foreach (read_only[i]) begin
      read_reg(read_only[i], data);
      write_reg(read_only[i], ~data);
      expect_reg(read_only[i], data);
    end
    write_reg(CNT_FIRST + 12'h24, 32'h1234);
    expect_reg(CNT_FIRST + 12'h24, 0);

    // Unmapped reads return zero with PSLVERR, writes are ignored
    unmapped = '{
        12'h034,
        12'h038,
        12'h03c,
        12'h068,
        12'h080,
        12'h084,
        12'h0a0,
        12'h0bc,
        12'h100,
        12'h108,
        12'h800,
        12'hffc
    };
    foreach (unmapped[i]) begin
      write_reg(unmapped[i], 32'hffff_ffff);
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
    busy[0] = 1'b1;
    write_reg(RING_BASE, 32'h2000, 1);
    write_reg(RING_SIZE, 3, 1);
    expect_reg(STATUS, 32'h3);
    @(negedge clk);
    busy[0] = 1'b0;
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
    apb(1, IRQ_STATUS, 32'h1, 4'hf, data, error, 2'b01, CODE_OK);
    expect_reg(IRQ_STATUS, 1);
    pulse_complete(CODE_AXI_SLVERR, 0, 0);
    apb(1, IRQ_STATUS, 32'h3, 4'hf, data, error, 2'b01, CODE_AXI_DECERR);
    expect_reg(IRQ_STATUS, 2);
    apb(1, IRQ_STATUS, 32'h3, 4'hf, data, error, 2'b01, CODE_OK);
    expect_reg(IRQ_STATUS, 1);
    write_reg(IRQ_STATUS, 3);
    expect_reg(IRQ_STATUS, 0);

    // Error log keeps the first error
    write_reg(ERR_CODE, ERR_VALID);
    write_reg(RING_SIZE, 10);
    write_reg(RING_TAIL, 9);
    pulse_complete(CODE_OK, 0, 0);
    pulse_complete(CODE_OK, 0, 0);
    expect_reg(ERR_CODE, 0);
    pulse_complete(CODE_BAD_TRIT, 0, 32'h0305_0012);
    pulse_complete(CODE_AXI_DECERR, 1, 32'h1000);
    expect_reg(ERR_CODE, ERR_VALID | CODE_BAD_TRIT);
    expect_reg(ERR_DETAIL, 32'h0305_0012);
    expect_reg(ERR_SLOT, 2);
    write_reg(ERR_CODE, 32'h7fff_ffff);
    expect_reg(ERR_CODE, ERR_VALID | CODE_BAD_TRIT);
    write_reg(ERR_CODE, ERR_VALID);
    expect_reg(ERR_CODE, 0);
    pulse_complete(CODE_OK, 1, 32'h55);
    expect_reg(ERR_CODE, ERR_VALID | ERR_RING_ERR | CODE_OK);
    expect_reg(ERR_DETAIL, 32'h55);
    expect_reg(ERR_SLOT, 4);

    // Clear against a new error records the new one
    apb(1, ERR_CODE, ERR_VALID, 4'hf, data, error, 2'b01, CODE_AXI_SLVERR, 0, 32'h0000_2340);
    expect_reg(ERR_CODE, ERR_VALID | CODE_AXI_SLVERR);
    expect_reg(ERR_DETAIL, 32'h2340);
    expect_reg(ERR_SLOT, 5);
    apb(1, ERR_CODE, ERR_VALID, 4'hf, data, error, 2'b01, CODE_OK, 0, 0);
    expect_reg(ERR_CODE, 0);
    write_reg(IRQ_STATUS, 3);

    // Abort while idle and while busy
    write_reg(CTRL, 1);
    expect_reg(CTRL, 1);
    write_reg(CTRL, 2);
    expect_reg(CTRL, 0);
    write_reg(CTRL, 1);
    @(negedge clk);
    busy[0] = 1'b1;
    write_reg(CTRL, 3);
    expect_reg(CTRL, 0);
    pulse_complete(CODE_ABORTED, 0, 0);
    @(negedge clk);
    busy[0] = 1'b0;
    expect_reg(IRQ_STATUS, 2);
    expect_reg(ERR_CODE, ERR_VALID | CODE_ABORTED);
    write_reg(CTRL, 32'h4);

    // Counters
    write_reg(CTRL, 32'h4);
    for (int n = 0; n < 3000; n++) begin
      @(negedge clk);
      perf_events = 5'($urandom);
    end
    @(negedge clk);
    perf_events = '0;
    @(negedge clk);
    for (int i = 0; i < 5; i++) begin
      read_reg(CNT_FIRST + 12'(8 * i), data);
      read_reg(CNT_FIRST + 12'(8 * i + 4), data);
    end
    check(model.count[3] > 0 && model.count[0] > 0, "counters moved");
    $display("counters after random events: %0d %0d %0d %0d %0d", model.count[0], model.count[1],
             model.count[2], model.count[3], model.count[4]);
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

    // Ring 1 untouched so far
    expect_reg(CTRL1, 0);
    expect_reg(STATUS1, 0);
    expect_reg(RING1_BASE, 0);
    expect_reg(RING1_SIZE, 0);
    expect_reg(RING1_TAIL, 0);
    expect_reg(RING1_HEAD, 0);
    check(!ring1.enable && !ring1.layer_switch && !ring1.abort, "ring 1 idle");
    write_reg(CTRL, 0);
    write_reg(ERR_CODE, ERR_VALID);
    write_reg(IRQ_STATUS, 32'hf);
    write_reg(IRQ_ENABLE, 0);

    // LAYER_SWITCH of each ring
    write_reg(CTRL, 32'hffff_fff9);
    expect_reg(CTRL, 9);
    check(ring0.layer_switch && !ring1.layer_switch, "LAYER_SWITCH of ring 0 alone");
    write_reg(CTRL1, 32'hffff_fffb);
    expect_reg(CTRL1, 8);
    check(ring1.layer_switch && !ring1.enable, "LAYER_SWITCH of ring 1 with ABORT");
    write_reg(CTRL1, 32'hffff_fff9);
    expect_reg(CTRL1, 9);
    expect_reg(CTRL, 9);
    write_reg(CTRL, 32'h1);
    expect_reg(CTRL, 1);
    check(!ring0.layer_switch && ring1.layer_switch, "LAYER_SWITCH of ring 1 alone");
    write_reg(CTRL1, 32'h0);
    expect_reg(CTRL1, 0);

    // CNT_CLEAR lives in CTRL alone
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      perf_events = 5'h1f;
    end
    write_reg(CTRL1, 32'h4);
    expect_reg(CTRL1, 0);
    perf_events = '0;
    read_reg(CNT_FIRST, count);
    check(count >= 40, "CTRL1 bit 2 leaves the counters");
    expect_reg(CTRL, 1);

    // ABORT of one ring
    write_reg(CTRL1, 32'h1);
    write_reg(CTRL1, 32'h2);
    expect_reg(CTRL1, 0);
    expect_reg(CTRL, 1);
    write_reg(CTRL1, 32'h1);
    write_reg(CTRL, 32'h2);
    expect_reg(CTRL, 0);
    expect_reg(CTRL1, 1);
    write_reg(CTRL1, 32'h3);
    expect_reg(CTRL1, 0);

    // Ring 1 fields, open while ring 0 is enabled and busy
    write_reg(RING_SIZE, 6);
    write_reg(RING_TAIL, 4);
    write_reg(CTRL, 1);
    @(negedge clk);
    busy[0] = 1'b1;
    for (int n = 0; n < 20; n++) begin
      value = $urandom;
      write_reg(RING1_BASE, value);
      expect_reg(RING1_BASE, {value[31:6], 6'h0});
      write_reg(RING1_SIZE, value);
      expect_reg(RING1_SIZE, {16'h0, value[15:0]});
    end
    write_reg(RING1_SIZE, 3);
    write_reg(RING1_TAIL, 3, 1);
    write_reg(RING1_TAIL, 32'hffff_0002);
    expect_reg(RING1_TAIL, 2);
    expect_reg(STATUS1, 2);
    write_reg(RING_TAIL, 5);
    expect_reg(RING_TAIL, 5);
    expect_reg(STATUS, 3);

    // Ring 1 closed while its own ENABLE or BUSY is set
    write_reg(CTRL1, 1);
    write_reg(RING1_BASE, 32'h8000, 1);
    write_reg(RING1_SIZE, 7, 1);
    expect_reg(RING1_SIZE, 3);
    expect_reg(RING1_TAIL, 2);
    write_reg(CTRL1, 0);
    @(negedge clk);
    busy = 2'b10;
    write_reg(CTRL, 0);
    write_reg(RING_BASE, 32'h1000);
    write_reg(RING1_BASE, 32'h8000, 1);
    write_reg(RING1_SIZE, 7, 1);
    expect_reg(STATUS1, 3);
    expect_reg(STATUS, 0);
    expect_reg(RING1_TAIL, 2);
    write_reg(RING_SIZE, 4);
    write_reg(RING_TAIL, 2);

    // Ring 1 head moves on its own completions and wraps at RING1_SIZE
    for (int n = 1; n <= 7; n++) begin
      pulse_complete(CODE_OK, 0, 0, 1);
      expect_reg(RING1_HEAD, n % 3);
      expect_reg(STATUS1, ((n % 3) == 2) ? 1 : 3);
      expect_reg(RING_HEAD, 0);
    end
    pulse_complete(CODE_OK, 0, 0, 0);
    expect_reg(RING_HEAD, 1);
    expect_reg(RING1_HEAD, 1);
    @(negedge clk);
    busy = 2'b00;
    write_reg(RING1_SIZE, 5);
    expect_reg(RING1_HEAD, 0);
    expect_reg(RING1_TAIL, 0);
    expect_reg(RING_HEAD, 1);
    expect_reg(RING_TAIL, 2);
    write_reg(RING1_TAIL, 4);
    write_reg(IRQ_STATUS, 32'hf);

    // Interrupt bits of ring 1
    expect_reg(IRQ_STATUS, 0);
    pulse_complete(CODE_OK, 0, 0, 1);
    expect_reg(IRQ_STATUS, 4);
    write_reg(IRQ_ENABLE, 3);
    check(irq == 0, "DONE1 not enabled by bits 1:0");
    write_reg(IRQ_ENABLE, 4);
    check(irq == 1, "irq on DONE1");
    write_reg(IRQ_STATUS, 3);
    expect_reg(IRQ_STATUS, 4);
    write_reg(IRQ_STATUS, 4);
    check(irq == 0, "DONE1 cleared");
    pulse_complete(CODE_BAD_TOKEN, 0, 32'd9, 1);
    expect_reg(IRQ_STATUS, 8);
    check(irq == 0, "ERROR1 masked");
    write_reg(IRQ_ENABLE, 8);
    check(irq == 1, "irq on ERROR1");
    write_reg(IRQ_STATUS, 8);
    pulse_complete(CODE_OK, 1, 0, 1);
    expect_reg(IRQ_STATUS, 32'hc);
    write_reg(IRQ_STATUS, 32'hf);
    write_reg(IRQ_ENABLE, 0);

    // Clear against a same-cycle set of ring 1
    pulse_complete(CODE_OK, 0, 0, 1);
    apb(1, IRQ_STATUS, 32'h4, 4'hf, data, error, 2'b10, CODE_OK);
    expect_reg(IRQ_STATUS, 4);
    pulse_complete(CODE_OK, 0, 0, 0);
    apb(1, IRQ_STATUS, 32'h1, 4'hf, data, error, 2'b10, CODE_AXI_SLVERR);
    expect_reg(IRQ_STATUS, 32'hc);
    write_reg(IRQ_STATUS, 32'hf);
    write_reg(ERR_CODE, ERR_VALID);

    // Error log of ring 1, then a ring 0 error against it
    expect_reg(RING1_HEAD, 1);
    pulse_complete(CODE_OK, 0, 0, 1);
    pulse_complete(CODE_BAD_DESCRIPTOR, 0, 32'h0000_0031, 1);
    expect_reg(ERR_CODE, ERR_VALID | ERR_RING1 | CODE_BAD_DESCRIPTOR);
    expect_reg(ERR_DETAIL, 32'h31);
    expect_reg(ERR_SLOT, 2);
    pulse_complete(CODE_BAD_TRIT, 0, 32'h77, 0);
    expect_reg(ERR_CODE, ERR_VALID | ERR_RING1 | CODE_BAD_DESCRIPTOR);
    expect_reg(ERR_SLOT, 2);
    expect_reg(IRQ_STATUS, 32'he);
    write_reg(ERR_CODE, ERR_VALID);
    expect_reg(ERR_CODE, 0);
    expect_reg(ERR_SLOT, 0);
    pulse_complete(CODE_AXI_DECERR, 1, 32'h4000, 1);
    expect_reg(ERR_CODE, ERR_VALID | ERR_RING1 | ERR_RING_ERR | CODE_AXI_DECERR);
    expect_reg(ERR_DETAIL, 32'h4000);
    expect_reg(ERR_SLOT, 3);
    apb(1, ERR_CODE, ERR_VALID, 4'hf, data, error, 2'b01, CODE_ABORTED, 0, 0);
    expect_reg(ERR_CODE, ERR_VALID | CODE_ABORTED);
    expect_reg(ERR_SLOT, 3);
    write_reg(ERR_CODE, ERR_VALID);
    write_reg(IRQ_STATUS, 32'hf);

    // Both rings complete on one edge
    expect_reg(RING_HEAD, 0);
    expect_reg(RING1_HEAD, 4);
    pulse_both(CODE_BAD_TOKEN, 0, 32'h10, CODE_BAD_TRIT, 0, 32'h20);
    expect_reg(RING_HEAD, 1);
    expect_reg(RING1_HEAD, 0);
    expect_reg(IRQ_STATUS, 32'ha);
    expect_reg(ERR_CODE, ERR_VALID | CODE_BAD_TOKEN);
    expect_reg(ERR_DETAIL, 32'h10);
    expect_reg(ERR_SLOT, 0);
    write_reg(ERR_CODE, ERR_VALID);
    write_reg(IRQ_STATUS, 32'hf);
    pulse_both(CODE_OK, 0, 0, CODE_AXI_SLVERR, 1, 32'h30);
    expect_reg(RING_HEAD, 2);
    expect_reg(RING1_HEAD, 1);
    expect_reg(IRQ_STATUS, 32'h9);
    expect_reg(ERR_CODE, ERR_VALID | ERR_RING1 | ERR_RING_ERR | CODE_AXI_SLVERR);
    expect_reg(ERR_SLOT, 0);
    write_reg(IRQ_STATUS, 32'hf);
    pulse_both(CODE_ABORTED, 0, 0, CODE_OK, 0, 0);
    expect_reg(IRQ_STATUS, 32'h6);
    expect_reg(ERR_CODE, ERR_VALID | ERR_RING1 | ERR_RING_ERR | CODE_AXI_SLVERR);
    write_reg(IRQ_STATUS, 32'hf);

    // A log clear in the cycle both rings fail records ring 0
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ERR_CODE;
    pwdata = ERR_VALID;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    complete = 2'b11;
    complete_code = '{CODE_AXI_DECERR, CODE_BAD_TOKEN};
    complete_ring_err = 2'b00;
    complete_detail = '{32'h0, 32'h1};
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    complete = 2'b00;
    expect_reg(ERR_CODE, ERR_VALID | CODE_AXI_DECERR);
    expect_reg(ERR_SLOT, 3);
    expect_reg(RING_HEAD, 0);
    expect_reg(RING1_HEAD, 3);
    expect_reg(IRQ_STATUS, 32'ha);

    // Random phase, both rings against the model
    write_reg(CTRL, 0);
    write_reg(CTRL1, 0);
    write_reg(ERR_CODE, ERR_VALID);
    write_reg(IRQ_STATUS, 32'hf);
    both_complete_cycles = 0;
    ring1_logged = 0;
    tie_logged = 0;
    @(negedge clk);
    sequencer_on = 1'b1;
    for (int n = 0; n < 30000; n++) random_access();
    @(negedge clk);
    sequencer_on = 1'b0;
    $display(
        "random phase: both rings complete in %0d cycles, ring 1 logged %0d, ring 0 on a tie %0d",
        both_complete_cycles, ring1_logged, tie_logged);
    check(both_complete_cycles > 0 && ring1_logged > 0 && tie_logged > 0,
          "random phase reached both completion orders");

    if (checks == 0) $fatal(1, "no checks ran");
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
