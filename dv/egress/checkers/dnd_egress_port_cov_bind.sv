// Port engine cover points, bound into every port
bind dnd_egress_port dnd_egress_port_cov u_port_cov (
    .clk       (clk),
    .rst       (rst),
    .mode      (mode),
    .swap      (swap),
    .run_hit   (run_hit),
    .cur_index (cur_index),
    .last_index(run_facts.last),
    .jump_event(jump_event),
    .pend_want (pend_want)
);
