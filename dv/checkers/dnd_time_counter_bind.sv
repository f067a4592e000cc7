// Time counter assertions
bind dnd_time_counter dnd_time_counter_chk #(
    .NS_ROLLOVER(NS_ROLLOVER)
) u_time_counter_chk (
    .clk           (clk),
    .rst           (rst),
    .freq_valid    (ctl.freq_valid),
    .freq_ready    (ctl.freq_ready),
    .freq          (ctl.freq),
    .step_valid    (ctl.step_valid),
    .step_ready    (ctl.step_ready),
    .step          (ctl.step),
    .req           (lock.req),
    .grant         (lock.grant),
    .snap_time     (lock.snap_time),
    .snap_freq     (lock.snap_freq),
    .snap_cycle    (lock.snap_cycle),
    .bus_valid     (bus.valid),
    .bus_now       (bus.now),
    .bus_cycle     (bus.cycle),
    .bus_freq      (bus.freq),
    .bus_epoch     (bus.epoch),
    .bus_step_valid(bus.step_valid),
    .bus_step      (bus.step)
);
