// Frame selector assertions
bind dnd_egress_selector dnd_egress_selector_chk #(
    .NUM_VCS(NUM_VCS)
) u_selector_chk (
    .clk           (clk),
    .rst           (rst),
    .head_valid    (head_valid),
    .head_len      (head_len),
    .next_valid    (next_valid),
    .next_len      (next_len),
    .grant_valid   (grant_valid),
    .grant_vc      (grant_vc),
    .grant_drop    (grant_drop),
    .link_ready    (link_ready),
    .link_done     (link_done),
    .link_rate     (link_rate),
    .gate_mask     (gate.gate),
    .grant_en      (gate.grant_en),
    .fit_en        (gate.fit_en),
    .drop_en       (gate.drop_en),
    .window        (gate.window),
    .longest       (gate.longest),
    .run_shift     (gate.run_shift),
    .byte_time     (cfg.byte_time),
    .overhead      (cfg.overhead),
    .vc_priority   (cfg.vc_priority),
    .granted       (cfg.granted),
    .drop          (cfg.drop),
    .overrun       (cfg.overrun),
    .inflight_count(inflight_count)
);
