// Holdover checker binding
bind dnd_holdover dnd_holdover_chk u_holdover_chk (
    .clk          (clk),
    .rst          (rst),
    .clear        (hold.clear),
    .freeze       (hold.freeze),
    .upd_tick     (ticks.upd_tick),
    .frozen       (frozen_q),
    .tick_pending (tick_pending_q),
    .block_valid  (block_valid),
    .block_pending(block_pending_q),
    .div_start    (div_start),
    .dividend     (acc_q),
    .divisor      (div_divisor),
    .est_valid    (hold.est_valid),
    .fill         (hold.fill)
);
