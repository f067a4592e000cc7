// Layout harness for the time counter, with its interface ports brought out flat.
module dnd_time_counter_pnr
  import dnd_pkg::*;
(
    input  logic               clk,
    input  logic               rst,
    input  logic               freq_valid,
    output logic               freq_ready,
    input  logic [FREQ_W-1:0]  freq,
    input  logic               step_valid,
    output logic               step_ready,
    input  step_t              step,
    input  logic               lock_req,
    output logic               lock_grant,
    output time_t              snap_time,
    output logic [FREQ_W-1:0]  snap_freq,
    output logic [CYCLE_W-1:0] snap_cycle,
    output logic               bus_valid,
    output time_t              bus_now,
    output logic [CYCLE_W-1:0] bus_cycle,
    output logic [FREQ_W-1:0]  bus_freq,
    output logic [EPOCH_W-1:0] bus_epoch,
    output logic               bus_step_valid,
    output step_t              bus_step
);

  dnd_counter_ctl_if ctl ();
  dnd_lock_if        lock ();
  dnd_time_bus_if    bus ();

  assign ctl.freq_valid = freq_valid;
  assign ctl.freq       = freq;
  assign ctl.step_valid = step_valid;
  assign ctl.step       = step;
  assign freq_ready     = ctl.freq_ready;
  assign step_ready     = ctl.step_ready;

  assign lock.req   = lock_req;
  assign lock_grant = lock.grant;
  assign snap_time  = lock.snap_time;
  assign snap_freq  = lock.snap_freq;
  assign snap_cycle = lock.snap_cycle;

  assign bus_valid      = bus.valid;
  assign bus_now        = bus.now;
  assign bus_cycle      = bus.cycle;
  assign bus_freq       = bus.freq;
  assign bus_epoch      = bus.epoch;
  assign bus_step_valid = bus.step_valid;
  assign bus_step       = bus.step;

  dnd_time_counter u_time_counter (
      .clk (clk),
      .rst (rst),
      .ctl (ctl.counter),
      .lock(lock.counter),
      .bus (bus.counter)
  );

endmodule
