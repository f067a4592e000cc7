// Events derived from the time bus and the update-interval tick
interface dnd_tick_if;
  logic pps;
  logic tick;
  logic grid;
  logic upd_tick;

  modport gen(output pps, tick, grid, upd_tick);
  modport user(input pps, tick, grid, upd_tick);
endinterface
