// Tick generator assertions
bind dnd_tick_gen dnd_tick_gen_chk u_tick_gen_chk (
    .clk           (clk),
    .rst           (rst),
    .bus_valid     (bus.valid),
    .bus_step_valid(bus.step_valid),
    .seeding       (seeding),
    .boundary      (boundary),
    .held_wrap     (held_wrap),
    .pps           (ticks.pps),
    .tick          (ticks.tick),
    .grid          (ticks.grid),
    .upd_tick      (ticks.upd_tick)
);
