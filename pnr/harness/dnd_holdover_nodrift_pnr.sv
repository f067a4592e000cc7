// Layout harness of dnd_holdover with its interface ports brought out flat.
// Parameters of the nodrift build: DRIFT_EN = 0.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_holdover_nodrift_pnr
  import dnd_pkg::*;
#(
    parameter bit DRIFT_EN = 0
) (
    input logic clk,
    input logic rst,
    input logic ticks_pps,
    input logic ticks_tick,
    input logic ticks_grid,
    input logic ticks_upd_tick,
    input logic hold_record,
    input logic hold_sample_valid,
    input logic signed [INTEG_W-1:0] hold_sample,
    input logic hold_freeze,
    input logic hold_clear,
    input logic hold_clamp_hi,
    input logic hold_clamp_lo,
    output logic hold_est_valid,
    output logic signed [INTEG_W-1:0] hold_est,
    output logic [5:0] hold_fill,
    input hold_cfg_t csr_hold_cfg
);

  dnd_tick_if ticks ();
  assign ticks.pps = ticks_pps;
  assign ticks.tick = ticks_tick;
  assign ticks.grid = ticks_grid;
  assign ticks.upd_tick = ticks_upd_tick;

  dnd_hold_if hold ();
  assign hold.record = hold_record;
  assign hold.sample_valid = hold_sample_valid;
  assign hold.sample = hold_sample;
  assign hold.freeze = hold_freeze;
  assign hold.clear = hold_clear;
  assign hold.clamp_hi = hold_clamp_hi;
  assign hold.clamp_lo = hold_clamp_lo;
  assign hold_est_valid = hold.est_valid;
  assign hold_est = hold.est;
  assign hold_fill = hold.fill;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr.hold_cfg = csr_hold_cfg;

  dnd_holdover #(
      .DRIFT_EN(DRIFT_EN)
  ) u_unit (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .hold (hold.holdover),
      .csr  (csr.holdover)
  );

endmodule
