// Saturating event counter, cleared by software
module dnd_regs_counter #(
    parameter int COUNTER_W = 32
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 count,
    input  logic                 clear,
    output logic [COUNTER_W-1:0] value
);

  logic full;

  assign full = &value;

  // An event in the clearing cycle is counted after the clear
  always_ff @(posedge clk) begin
    if (rst) begin
      value <= '0;
    end else if (clear) begin
      value <= COUNTER_W'(count);
    end else if (count && !full) begin
      value <= value + 1'b1;
    end
  end

endmodule
