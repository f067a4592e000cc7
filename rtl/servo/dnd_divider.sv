// Restoring radix-2 divider, one quotient bit per cycle
module dnd_divider #(
    parameter  int DIVIDEND_W = 80,
    parameter  int DIVISOR_W  = 24,
    localparam int COUNT_W    = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  abort,
    input  logic                  start,
    input  logic [DIVIDEND_W-1:0] dividend,
    input  logic [ DIVISOR_W-1:0] divisor,
    input  logic [   COUNT_W-1:0] low_bit,
    output logic                  busy,
    output logic                  done,
    output logic [DIVIDEND_W-1:0] quotient
);

  logic [DIVIDEND_W-1:0] shift_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [ DIVISOR_W-1:0] remainder_q;
  logic [   COUNT_W-1:0] left_q;
  logic [   DIVISOR_W:0] trial;
  logic [ DIVISOR_W+1:0] difference;
  logic                  take;

  // Trial subtraction
  assign trial = {remainder_q, shift_q[DIVIDEND_W-1]};
  assign difference = {1'b0, trial} - {2'b00, divisor_q};
  assign take = ~difference[DIVISOR_W+1];

  assign busy = (left_q != '0);

  always_ff @(posedge clk) begin
    if (rst || abort) begin
      left_q <= '0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        left_q <= COUNT_W'(DIVIDEND_W) - low_bit;
      end else if (busy) begin
        left_q <= left_q - 1'b1;
        done   <= (left_q == COUNT_W'(1));
      end
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      shift_q     <= dividend;
      divisor_q   <= divisor;
      remainder_q <= '0;
      quotient    <= '0;
    end else if (busy) begin
      shift_q     <= {shift_q[DIVIDEND_W-2:0], 1'b0};
      remainder_q <= take ? difference[DIVISOR_W-1:0] : trial[DIVISOR_W-1:0];
      quotient    <= {quotient[DIVIDEND_W-2:0], take};
    end
  end

endmodule
