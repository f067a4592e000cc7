// Layout harness of dnd_ingress_port with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_ingress_port_pnr
  import dnd_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter int WINDOW  = 64
) (
    input logic clk,
    input logic rst,
    input logic rx_valid,
    input logic [CHAN_W-1:0] rx_channel,
    input logic [PAYLOAD_W-1:0] rx_payload,
    input logic rx_error,
    input logic rx_strobe,
    input port_cfg_t cfg,
    input logic window_clear,
    output logic babbling,
    output rx_events_t events,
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
    output logic out_valid,
    output rx_msg_t out_msg,
    input logic out_ready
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

  dnd_rx_if out ();
  assign out_valid = out.valid;
  assign out_msg   = out.msg;
  assign out.ready = out_ready;

  dnd_ingress_port #(
      .PORT_ID(PORT_ID),
      .WINDOW (WINDOW)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .rx_valid(rx_valid),
      .rx_channel(rx_channel),
      .rx_payload(rx_payload),
      .rx_error(rx_error),
      .rx_strobe(rx_strobe),
      .cfg(cfg),
      .window_clear(window_clear),
      .babbling(babbling),
      .events(events),
      .bus(bus.user),
      .ticks(ticks.user),
      .out(out.src)
  );

endmodule
