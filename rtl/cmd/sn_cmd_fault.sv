// First fault of one session's job, with the flush that follows it.
// Sources are taken only while the ring walker arms us, and the first one to
// arrive wins. Bus errors stay armed a little longer, while the job's last
// writes drain. Within one cycle a failed descriptor beat ranks above job bus
// errors, which rank above unit faults, a bad token and then an abort. Job
// bus errors, unit faults and bad tokens reach only the collector of the
// session that holds the units, and only that session flushes: a fault taken
// while the session does not own the units (and does not take them in the
// same cycle) ends its job without a flush. The flush waits while a token
// write has its request accepted but not yet its data beat, and while either
// walker has a ring transfer outstanding, so the bus never holds half a write
// and never drops ring traffic when it drains. We also keep the source of the
// fault for the status of a batched job: the tag of an errored burst, the
// sequence of a bad token, and shared for unit faults, aborts and fetches.
module sn_cmd_fault
  import sn_pkg::*;
#(
    parameter int UNITS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic arm,
    input logic arm_bus,
    input logic clear,
    input logic owner,

    // Descriptor fetch
    input logic fetching,
    input logic [ADDR_W-1:0] slot_addr,
    input logic desc_err,
    input logic ring_err,
    input code_e ring_err_code,

    // Sources
    input logic [UNITS-1:0] unit_fault,
    input logic [UNITS-1:0][7:0] unit_code,
    input logic [UNITS-1:0][31:0] unit_data,
    input logic dma_err,
    input code_e dma_err_code,
    input logic [ADDR_W-1:0] dma_err_addr,
    input src_e dma_err_src,
    input logic token_err,
    input logic [SEQ_W-1:0] token_err_index,
    input logic token_err_seq,
    input logic ring_abort,
    input logic flush_hold,

    // First fault
    output logic fault,
    output code_e fault_code,
    output logic [31:0] fault_detail,
    output logic fault_ring_err,
    output src_e fault_src,
    output logic flush,
    output logic flush_pending,
    output logic code_open
);

  logic hit;
  code_e hit_code;
  logic [31:0] hit_detail;
  logic hit_ring_err;
  src_e hit_src;

  // Pick this cycle's source
  always_comb begin
    hit = 1'b1;
    hit_code = CODE_ABORTED;
    hit_detail = '0;
    hit_ring_err = 1'b0;
    hit_src = SRC_SHARED;
    if (fetching && desc_err) begin
      hit_code = ring_err ? ring_err_code : CODE_AXI_SLVERR;
      hit_detail = slot_addr;
      hit_ring_err = 1'b1;
    end else if (dma_err) begin
      hit_code   = dma_err_code;
      hit_detail = dma_err_addr;
      hit_src    = dma_err_src;
    end else if (unit_fault != '0) begin
      hit_code = CODE_NONE;
      for (int unit = UNITS - 1; unit >= 0; unit--) begin
        if (unit_fault[unit]) begin
          hit_code   = code_e'(unit_code[unit]);
          hit_detail = unit_data[unit];
        end
      end
    end else if (token_err) begin
      hit_code   = CODE_BAD_TOKEN;
      hit_detail = 32'(token_err_index);
      hit_src    = token_err_seq ? SRC_SEQ1 : SRC_SEQ0;
    end else if (!ring_abort) begin
      hit = 1'b0;
    end
  end

  // Capture and flush
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fault <= 1'b0;
      fault_code <= CODE_NONE;
      fault_detail <= '0;
      fault_ring_err <= 1'b0;
      fault_src <= SRC_SHARED;
      flush <= 1'b0;
      flush_pending <= 1'b0;
      code_open <= 1'b0;
    end else begin
      flush <= 1'b0;
      if (!fault && (arm ? hit : (arm_bus && dma_err))) begin
        fault <= 1'b1;
        fault_code <= hit_code;
        fault_detail <= hit_detail;
        fault_ring_err <= hit_ring_err;
        fault_src <= hit_src;
        flush_pending <= owner;
        code_open <= fetching && desc_err && !ring_err;
      end

      // sn_dma reports the response code of a ring burst a few cycles after
      // the errored beat reaches us, so a descriptor fault takes its code from
      // that report. Only one ring transfer is open at a time.
      if (fault && code_open && ring_err) begin
        fault_code <= ring_err_code;
        code_open  <= 1'b0;
      end
      if (flush_pending && !flush_hold) begin
        flush_pending <= 1'b0;
        flush <= 1'b1;
      end
    end
  end

endmodule
