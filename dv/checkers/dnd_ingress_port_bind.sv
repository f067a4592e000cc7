// Ingress port assertions, bound into every port
bind dnd_ingress_port dnd_ingress_port_chk #(
    .PORT_ID(PORT_ID)
) u_ingress_port_chk (
    .clk        (clk),
    .rst        (rst),
    .events     (events),
    .babbling   (babbling),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .tokens_used(tokens_used)
);
