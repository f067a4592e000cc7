// Outlier gate checker
bind dnd_outlier_gate dnd_outlier_gate_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_outlier_gate_chk (
    .clk           (clk),
    .rst           (rst),
    .req_valid     (gate.req_valid),
    .req_op        (gate.req_op),
    .req_port      (gate.req_port),
    .req_value     (gate.req_value),
    .resp_valid    (gate.resp_valid),
    .resp_accept   (gate.resp_accept),
    .resp_live     (gate.resp_live),
    .resp_real_step(gate.resp_real_step),
    .run_rec       (run_rec),
    .warm_rec      (warm_rec),
    .count_rec     (count_rec),
    .mean_rec      (mean_rec),
    .median_rec    (median_rec),
    .dev_rec       (dev_rec),
    .gate_cfg      (csr.gate_cfg),
    .mean_port     (gate.mean_port),
    .mean          (gate.mean)
);
