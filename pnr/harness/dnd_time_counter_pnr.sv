// Layout harness of dnd_time_counter with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_time_counter_pnr
  import dnd_pkg::*;
#(
    parameter logic [NS_W-1:0] NS_ROLLOVER = NS_PER_SEC,
    parameter int SEC_COUNT_W = SEC_W
) (
    input logic clk,
    input logic rst,
    input logic ctl_freq_valid,
    input logic [FREQ_W-1:0] ctl_freq,
    input logic ctl_step_valid,
    input step_t ctl_step,
    output logic ctl_freq_ready,
    output logic ctl_step_ready,
    input logic lock_req,
    output logic lock_grant,
    output time_t lock_snap_time,
    output logic [FREQ_W-1:0] lock_snap_freq,
    output logic [CYCLE_W-1:0] lock_snap_cycle,
    output logic bus_valid,
    output time_t bus_now,
    output logic [CYCLE_W-1:0] bus_cycle,
    output logic [FREQ_W-1:0] bus_freq,
    output logic [EPOCH_W-1:0] bus_epoch,
    output logic bus_step_valid,
    output step_t bus_step
);

  dnd_counter_ctl_if ctl ();
  assign ctl.freq_valid = ctl_freq_valid;
  assign ctl.freq = ctl_freq;
  assign ctl.step_valid = ctl_step_valid;
  assign ctl.step = ctl_step;
  assign ctl_freq_ready = ctl.freq_ready;
  assign ctl_step_ready = ctl.step_ready;

  dnd_lock_if lock ();
  assign lock.req = lock_req;
  assign lock_grant = lock.grant;
  assign lock_snap_time = lock.snap_time;
  assign lock_snap_freq = lock.snap_freq;
  assign lock_snap_cycle = lock.snap_cycle;

  dnd_time_bus_if bus ();
  assign bus_valid = bus.valid;
  assign bus_now = bus.now;
  assign bus_cycle = bus.cycle;
  assign bus_freq = bus.freq;
  assign bus_epoch = bus.epoch;
  assign bus_step_valid = bus.step_valid;
  assign bus_step = bus.step;

  dnd_time_counter #(
      .NS_ROLLOVER(NS_ROLLOVER),
      .SEC_COUNT_W(SEC_COUNT_W)
  ) u_unit (
      .clk (clk),
      .rst (rst),
      .ctl (ctl.counter),
      .lock(lock.counter),
      .bus (bus.counter)
  );

endmodule
