// Layout harness of dnd_regenerator with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_regenerator_pnr
  import dnd_pkg::*;
#(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS,
    parameter logic [NS_W-1:0] NS_ROLLOVER = NS_PER_SEC,
    parameter logic [LEAD_W-1:0] LEAD_MIN = LEAD_W'(16),
    parameter logic [LEAD_W-1:0] LEAD_MAX = LEAD_W'(64)
) (
    input logic clk,
    input logic rst,
    output logic [NUM_PORTS-1:0] tx_valid,
    output logic [NUM_PORTS-1:0][CHAN_W-1:0] tx_channel,
    output logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload,
    output logic [NUM_PORTS-1:0][CYCLE_W-1:0] tx_launch,
    input logic [NUM_PORTS-1:0] tx_commit,
    input logic [NUM_PORTS-1:0] tx_refuse,
    input logic bus_valid,
    input time_t bus_now,
    input logic [CYCLE_W-1:0] bus_cycle,
    input logic [FREQ_W-1:0] bus_freq,
    input logic [EPOCH_W-1:0] bus_epoch,
    input logic bus_step_valid,
    input step_t bus_step,
    input logic ticks_pps,
    input logic ticks_tick,
    input logic ticks_grid,
    input logic ticks_upd_tick,
    output logic lock_req,
    input logic lock_grant,
    input time_t lock_snap_time,
    input logic [FREQ_W-1:0] lock_snap_freq,
    input logic [CYCLE_W-1:0] lock_snap_cycle,
    input regen_cfg_t csr_regen_cfg,
    input logic [QUAL_W-1:0] csr_own_quality,
    output logic csr_tx_sent,
    output logic [NUM_PORTS-1:0] csr_tx_commit,
    output logic [NUM_PORTS-1:0] csr_tx_refuse
);

  dnd_time_bus_if bus ();
  assign bus.valid = bus_valid;
  assign bus.now = bus_now;
  assign bus.cycle = bus_cycle;
  assign bus.freq = bus_freq;
  assign bus.epoch = bus_epoch;
  assign bus.step_valid = bus_step_valid;
  assign bus.step = bus_step;

  dnd_tick_if ticks ();
  assign ticks.pps = ticks_pps;
  assign ticks.tick = ticks_tick;
  assign ticks.grid = ticks_grid;
  assign ticks.upd_tick = ticks_upd_tick;

  dnd_lock_if lock ();
  assign lock_req = lock.req;
  assign lock.grant = lock_grant;
  assign lock.snap_time = lock_snap_time;
  assign lock.snap_freq = lock_snap_freq;
  assign lock.snap_cycle = lock_snap_cycle;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr.regen_cfg = csr_regen_cfg;
  assign csr.own_quality = csr_own_quality;
  assign csr_tx_sent = csr.tx_sent;
  assign csr_tx_commit = csr.tx_commit;
  assign csr_tx_refuse = csr.tx_refuse;

  dnd_regenerator #(
      .NUM_PORTS(NUM_PORTS),
      .NS_ROLLOVER(NS_ROLLOVER),
      .LEAD_MIN(LEAD_MIN),
      .LEAD_MAX(LEAD_MAX)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .tx_valid(tx_valid),
      .tx_channel(tx_channel),
      .tx_payload(tx_payload),
      .tx_launch(tx_launch),
      .tx_commit(tx_commit),
      .tx_refuse(tx_refuse),
      .bus(bus.user),
      .ticks(ticks.user),
      .lock(lock.regen),
      .csr(csr.regen)
  );

endmodule
