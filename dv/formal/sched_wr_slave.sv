// One-beat write client answered by a bus that may wait up to WAIT cycles
module sched_wr_slave #(
    parameter int WAIT  = 1,
    parameter int AGE_W = 6
) (
    input  logic clk,
    input  logic rst_n,
    input  logic req_valid,
    output logic req_ready,
    input  logic data_valid,
    output logic data_ready,
    output logic resp,
    output logic idle,
    input  logic req_choice,
    input  logic data_choice,
    input  logic resp_choice
);

  logic data_due;
  logic resp_due;
  logic [AGE_W-1:0] age;

  assign req_ready = !data_due && !resp_due && (req_choice || age == AGE_W'(WAIT));
  assign data_ready = data_due && (data_choice || age == AGE_W'(WAIT));
  assign resp = resp_due && (resp_choice || age == AGE_W'(WAIT));
  assign idle = !data_due && !resp_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_due <= 1'b0;
      resp_due <= 1'b0;
      age <= '0;
    end else begin
      if (req_valid && req_ready) data_due <= 1'b1;
      if (data_valid && data_ready) begin
        data_due <= 1'b0;
        resp_due <= 1'b1;
      end
      if (resp) resp_due <= 1'b0;
      if ((req_valid && !req_ready) || (data_due && !(data_valid && data_ready)) ||
          (resp_due && !resp)) begin
        age <= age + 1'b1;
      end else begin
        age <= '0;
      end
    end
  end

endmodule
