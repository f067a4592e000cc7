// Holdover memory invariants and latency bounds
module dnd_holdover_chk #(
    parameter int WIDE_W         = 96,
    parameter int DIV_W          = 80,
    parameter int DIVISOR_W      = 24,
    parameter int FILL_W         = 6,
    parameter int FREEZE_LATENCY = 1000
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 clear,
    input logic                 freeze,
    input logic                 upd_tick,
    input logic                 frozen,
    input logic                 tick_pending,
    input logic                 block_valid,
    input logic                 block_pending,
    input logic                 div_start,
    input logic [   WIDE_W-1:0] dividend,
    input logic [DIVISOR_W-1:0] divisor,
    input logic                 est_valid,
    input logic [   FILL_W-1:0] fill
);

  localparam int RING_DEPTH = 32;

  a_fill_range :
  assert property (@(posedge clk) disable iff (rst) fill <= FILL_W'(RING_DEPTH));

  // A block that closed before the freeze still enters the ring, so the fill may change
  // while frozen until the first estimate, and not after it
  logic estimated_q;
  logic fill_fixed;

  always_ff @(posedge clk) begin
    if (rst || clear) estimated_q <= 1'b0;
    else if (est_valid) estimated_q <= 1'b1;
  end

  assign fill_fixed = frozen && (estimated_q || est_valid) && !clear;

  a_fill_frozen :
  assert property (@(posedge clk) disable iff (rst) fill_fixed |=> $stable(fill));

  a_estimate_frozen :
  assert property (@(posedge clk) disable iff (rst) est_valid |-> frozen);

  // Work must not pile up
  a_block_overrun :
  assert property (@(posedge clk) disable iff (rst) block_valid |-> !block_pending);

  a_tick_overrun :
  assert property (@(posedge clk) disable iff (rst) upd_tick && frozen |-> !tick_pending);

  // Divider operands in range
  a_dividend_width :
  assert property (@(posedge clk) disable iff (rst) div_start |-> dividend[WIDE_W-1:DIV_W] == '0);

  a_divisor_nonzero :
  assert property (@(posedge clk) disable iff (rst) div_start |-> divisor != '0);

  // Latency of the estimates
  a_freeze_estimate :
  assert property (@(posedge clk) disable iff (rst || clear)
    freeze && !frozen |-> ##[1:FREEZE_LATENCY] est_valid);

  a_tick_estimate :
  assert property (@(posedge clk) disable iff (rst || clear)
    upd_tick && frozen |-> ##[1:FREEZE_LATENCY] est_valid);

  // Cover points
  c_freeze_empty :
  cover property (@(posedge clk) disable iff (rst) freeze && fill == '0);

  c_freeze_filled :
  cover property (@(posedge clk) disable iff (rst) freeze && fill != '0);

  c_estimate_frozen :
  cover property (@(posedge clk) disable iff (rst) est_valid && frozen);

endmodule
