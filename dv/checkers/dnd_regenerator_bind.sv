// Offer and launch-lock invariants bound into every dnd_regenerator
bind dnd_regenerator dnd_regenerator_chk #(
    .NUM_PORTS(NUM_PORTS),
    .LEAD_MAX (LEAD_MAX)
) u_regenerator_chk (
    .clk       (clk),
    .rst       (rst),
    .tx_valid  (tx_valid),
    .tx_channel(tx_channel),
    .tx_payload(tx_payload),
    .tx_launch (tx_launch),
    .tx_commit (tx_commit),
    .tx_refuse (tx_refuse),
    .req       (lock.req),
    .grant     (lock.grant),
    .bus_valid (bus.valid),
    .bus_now   (bus.now),
    .bus_cycle (bus.cycle),
    .launch    (launch_q),
    .lead      (lead_q)
);
