// Saturating event counter, cleared by software
module dnd_egress_regs_counter #(
    parameter int COUNTER_W = 32,
    parameter int AMOUNT_W  = 1
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 count,
    input  logic [ AMOUNT_W-1:0] amount,
    input  logic                 clear,
    output logic [COUNTER_W-1:0] value
);

  logic [COUNTER_W:0] sum;

  assign sum = {1'b0, value} + (COUNTER_W + 1)'(amount);

  // An event in the clearing cycle is lost
  always_ff @(posedge clk) begin
    if (rst) begin
      value <= '0;
    end else if (clear) begin
      value <= '0;
    end else if (count) begin
      value <= sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
    end
  end

endmodule
