// Flat-port shell around the holdover memory for equivalence runs. A tick closer than
// MIN_TICK_GAP cycles to the one before is dropped here. The memory expects ticks at least
// 1,024 cycles apart, so every legal tick sequence passes unchanged and a proof through
// this shell covers all of them.
module eq_holdover
  import dnd_pkg::*;
#(
    parameter bit DRIFT_EN = 1'b1,
    parameter int MIN_TICK_GAP = 4
) (
    input  logic                      clk,
    input  logic                      rst,
    input  logic                      upd_tick,
    input  logic                      record,
    input  logic                      sample_valid,
    input  logic signed [INTEG_W-1:0] sample,
    input  logic                      freeze,
    input  logic                      clear,
    input  logic                      clamp_hi,
    input  logic                      clamp_lo,
    input  hold_cfg_t                 hold_cfg,
    output logic                      est_valid,
    output logic signed [INTEG_W-1:0] est,
    output logic        [        5:0] fill
);

  localparam int GAP_W = $clog2(MIN_TICK_GAP);

  dnd_tick_if ticks ();
  dnd_hold_if hold ();
  dnd_csr_if csr ();

  // Cycles since the last tick, saturating
  logic [GAP_W-1:0] gap_q;
  logic tick_legal;

  assign tick_legal = upd_tick && (gap_q == '1);

  always_ff @(posedge clk) begin
    if (rst) begin
      gap_q <= '1;
    end else if (tick_legal) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  assign ticks.pps = 1'b0;
  assign ticks.tick = 1'b0;
  assign ticks.grid = 1'b0;
  assign ticks.upd_tick = tick_legal;
  assign hold.record = record;
  assign hold.sample_valid = sample_valid;
  assign hold.sample = sample;
  assign hold.freeze = freeze;
  assign hold.clear = clear;
  assign hold.clamp_hi = clamp_hi;
  assign hold.clamp_lo = clamp_lo;
  assign csr.hold_cfg = hold_cfg;

  dnd_holdover #(
      .DRIFT_EN(DRIFT_EN)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .hold (hold.holdover),
      .csr  (csr.holdover)
  );

  assign est_valid = hold.est_valid;
  assign est = hold.est;
  assign fill = hold.fill;

endmodule
