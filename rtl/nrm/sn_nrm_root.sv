// Pipelined restoring square root, one result bit per stage, floor(sqrt(u))
module sn_nrm_root
  import sn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic [RMS_SUM_W-1:0] in_rad,
    output logic out_valid,
    output logic [ROOT_W-1:0] out_root
);

  localparam int STAGES = ROOT_W;
  localparam int RAD_W = 2 * ROOT_W;
  localparam int REM_W = ROOT_W + 3;

  logic [STAGES:0] valid;
  logic [RAD_W-1:0] rad[STAGES+1];
  logic [REM_W-1:0] rem[STAGES+1];
  logic [ROOT_W-1:0] root[STAGES+1];

  assign valid[0] = in_valid;
  assign rad[0]   = RAD_W'(in_rad);
  assign rem[0]   = '0;
  assign root[0]  = '0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [REM_W-1:0] cand;
    logic [REM_W-1:0] trial;
    logic fits;

    // Bring down the next bit pair and try root * 4 + 1
    assign cand  = {rem[stage][REM_W-3:0], rad[stage][RAD_W-1-:2]};
    assign trial = REM_W'({root[stage], 2'b01});
    assign fits  = (cand >= trial);

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        valid[stage+1] <= 1'b0;
      end else begin
        valid[stage+1] <= valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      rad[stage+1]  <= {rad[stage][RAD_W-3:0], 2'b00};
      rem[stage+1]  <= fits ? cand - trial : cand;
      root[stage+1] <= {root[stage][ROOT_W-2:0], fits};
    end
  end

  assign out_valid = valid[STAGES];
  assign out_root  = root[STAGES];

endmodule
