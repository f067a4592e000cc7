// Pending frequency word and pending step, each on a valid-ready handshake
interface dnd_counter_ctl_if;
  import dnd_pkg::*;

  logic               freq_valid;
  logic               freq_ready;
  logic  [FREQ_W-1:0] freq;
  logic               step_valid;
  logic               step_ready;
  step_t              step;

  modport servo(output freq_valid, freq, step_valid, step, input freq_ready, step_ready);
  modport counter(input freq_valid, freq, step_valid, step, output freq_ready, step_ready);
endinterface
