// Published time bus with its aligned frequency word, epoch and step announcement
interface dnd_time_bus_if;
  import dnd_pkg::*;

  logic                valid;
  time_t               now;
  logic  [CYCLE_W-1:0] cycle;
  logic  [ FREQ_W-1:0] freq;
  logic  [EPOCH_W-1:0] epoch;
  logic                step_valid;
  // The step amount is published for observers of the bus; no unit inside the block reads it
  /* verilator lint_off UNUSEDSIGNAL */
  step_t               step;
  /* verilator lint_on UNUSEDSIGNAL */

  modport counter(output valid, now, cycle, freq, epoch, step_valid, step);
  modport user(input valid, now, cycle, freq, epoch, step_valid, step);
endinterface
