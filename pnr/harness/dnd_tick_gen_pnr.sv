// Layout harness of dnd_tick_gen with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_tick_gen_pnr
  import dnd_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic bus_valid,
    input time_t bus_now,
    input logic [CYCLE_W-1:0] bus_cycle,
    input logic [FREQ_W-1:0] bus_freq,
    input logic [EPOCH_W-1:0] bus_epoch,
    input logic bus_step_valid,
    input step_t bus_step,
    input tick_cfg_t csr_tick_cfg,
    output logic ticks_pps,
    output logic ticks_tick,
    output logic ticks_grid,
    output logic ticks_upd_tick
);

  dnd_time_bus_if bus ();
  assign bus.valid = bus_valid;
  assign bus.now = bus_now;
  assign bus.cycle = bus_cycle;
  assign bus.freq = bus_freq;
  assign bus.epoch = bus_epoch;
  assign bus.step_valid = bus_step_valid;
  assign bus.step = bus_step;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr.tick_cfg = csr_tick_cfg;

  dnd_tick_if ticks ();
  assign ticks_pps = ticks.pps;
  assign ticks_tick = ticks.tick;
  assign ticks_grid = ticks.grid;
  assign ticks_upd_tick = ticks.upd_tick;

  dnd_tick_gen u_unit (
      .clk  (clk),
      .rst  (rst),
      .bus  (bus.user),
      .csr  (csr.tick),
      .ticks(ticks.gen)
  );

endmodule
