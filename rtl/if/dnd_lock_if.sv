// Launch lock between the regenerator and the time counter
interface dnd_lock_if;
  import dnd_pkg::*;

  logic                req;
  logic                grant;
  time_t               snap_time;
  logic  [ FREQ_W-1:0] snap_freq;
  logic  [CYCLE_W-1:0] snap_cycle;

  modport regen(output req, input grant, snap_time, snap_freq, snap_cycle);
  modport counter(input req, output grant, snap_time, snap_freq, snap_cycle);
endinterface
