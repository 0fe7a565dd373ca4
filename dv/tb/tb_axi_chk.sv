// AXI4 master protocol checks at the engine port

module tb_axi_chk (
    input logic clk,
    input logic rst_n,

    input logic [ 3:0] awid,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic [ 3:0] awcache,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,

    input logic [127:0] wdata,
    input logic [ 15:0] wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,

    input logic [1:0] bresp,
    input logic       bvalid,
    input logic       bready,

    input logic [ 3:0] arid,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic        arvalid,
    input logic        arready,

    input logic [127:0] rdata,
    input logic [  1:0] rresp,
    input logic         rlast,
    input logic         rvalid,
    input logic         rready,

    output int unsigned errors,
    output int unsigned reads_peak
);

  localparam int MAX_READS = 16;

  int unsigned reported = 0;
  int unsigned reset_cycles = 0;
  int unsigned reads_open = 0;
  int unsigned write_beats[$];
  int unsigned write_beat = 0;

  initial errors = 0;
  initial reads_peak = 0;

  function automatic void flag(string message);
    errors++;
    if (reported < 20) begin
      reported++;
      $display("[axi_chk] %0t: %s", $time, message);
    end
  endfunction

  function automatic bit legal_burst(logic [31:0] address, logic [7:0] length, logic [2:0] size,
                                     logic [1:0] burst);
    logic [12:0] end_offset = {1'b0, address[11:0]} + 13'(16 * (int'(length) + 1));
    return burst == 2'b01 && size == 3'd4 && length <= 8'd15 && address[3:0] == 4'h0 &&
        end_offset <= 13'h1000;
  endfunction

  // burst attributes

  ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> legal_burst(
      araddr, arlen, arsize, arburst
  ))
  else
    flag($sformatf(
         "illegal read burst addr=%08h len=%0d size=%0d burst=%0d", araddr, arlen, arsize, arburst
         ));

  aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> legal_burst(
      awaddr, awlen, awsize, awburst
  ))
  else
    flag($sformatf(
         "illegal write burst addr=%08h len=%0d size=%0d burst=%0d", awaddr, awlen, awsize, awburst
         ));

  ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> arid == 4'd0 && arcache == 4'b0011 && arprot == 3'b000)
  else flag($sformatf("read id/cache/prot %0h/%0h/%0h", arid, arcache, arprot));

  aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> awid == 4'd0 && awcache == 4'b0011 && awprot == 3'b000)
  else flag($sformatf("write id/cache/prot %0h/%0h/%0h", awid, awcache, awprot));

  // Only whole tokens are ever written partially, so strobes come in byte pairs.
  w_strobe_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wvalid |-> ((wstrb ^ (wstrb >> 1)) & 16'h5555) == 16'h0)
  else flag($sformatf("write strobes %04h split a 16-bit token", wstrb));

  // valid held with a stable payload

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen, arsize, arburst}
  ))
  else flag("AR dropped or changed before ARREADY");

  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen, awsize, awburst}
  ))
  else flag("AW dropped or changed before AWREADY");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else flag("W dropped or changed before WREADY");

  // slave side, a check on the memory model itself

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp, rlast}
  ))
  else flag("memory model dropped R before RREADY");

  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else flag("memory model dropped B before BREADY");

  // burst bookkeeping and reset behaviour

  // The valids are skipped in the first cycle of reset because they come from
  // flops and take their reset values at the first edge that samples rst_n
  // low. RREADY and BREADY are gated by rst_n itself and are checked there too.
  always @(posedge clk) begin
    if (!rst_n) begin
      if ((reset_cycles != 0 && (arvalid || awvalid || wvalid)) || rready || bready)
        flag($sformatf(
             "active during reset: arvalid=%0b awvalid=%0b wvalid=%0b rready=%0b bready=%0b",
             arvalid,
             awvalid,
             wvalid,
             rready,
             bready
             ));
      reset_cycles++;
      reads_open = 0;
      write_beats.delete();
      write_beat = 0;
    end else begin
      reset_cycles = 0;

      if (arvalid && arready) reads_open++;
      if (rvalid && rready && rlast) reads_open--;
      if (reads_open > reads_peak) reads_peak = reads_open;
      if (reads_open > MAX_READS)
        flag($sformatf("%0d read bursts outstanding, at most %0d allowed", reads_open, MAX_READS));

      if (wvalid && write_beats.size() == 0 && !awvalid) flag("write data before its address");
      if (awvalid && awready) write_beats.push_back(int'(awlen) + 1);
      if (wvalid && wready) begin
        if (write_beats.size() == 0) begin
          flag("write beat without an address");
        end else begin
          write_beat++;
          if (wlast != (write_beat == write_beats[0]))
            flag($sformatf("wlast=%0b on beat %0d of %0d", wlast, write_beat, write_beats[0]));
          if (write_beat == write_beats[0] || wlast) begin
            void'(write_beats.pop_front());
            write_beat = 0;
          end
        end
      end
    end
  end

endmodule
