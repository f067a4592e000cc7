// Flat-port shell around the tick generator for equivalence runs
module eq_tick_gen
  import dnd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    bus_valid,
    input  time_t                   bus_now,
    input  logic      [CYCLE_W-1:0] bus_cycle,
    input  logic      [ FREQ_W-1:0] bus_freq,
    input  logic      [EPOCH_W-1:0] bus_epoch,
    input  logic                    bus_step_valid,
    input  step_t                   bus_step,
    input  tick_cfg_t               tick_cfg,
    output logic                    pps,
    output logic                    tick,
    output logic                    grid,
    output logic                    upd_tick
);

  dnd_time_bus_if bus ();
  dnd_csr_if csr ();
  dnd_tick_if ticks ();

  assign bus.valid = bus_valid;
  assign bus.now = bus_now;
  assign bus.cycle = bus_cycle;
  assign bus.freq = bus_freq;
  assign bus.epoch = bus_epoch;
  assign bus.step_valid = bus_step_valid;
  assign bus.step = bus_step;
  assign csr.tick_cfg = tick_cfg;

  dnd_tick_gen u_dut (
      .clk  (clk),
      .rst  (rst),
      .bus  (bus.user),
      .csr  (csr.tick),
      .ticks(ticks.gen)
  );

  assign pps = ticks.pps;
  assign tick = ticks.tick;
  assign grid = ticks.grid;
  assign upd_tick = ticks.upd_tick;

endmodule
