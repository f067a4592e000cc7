// Egress time front end assertions
bind dnd_egress_time dnd_egress_time_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_time_chk (
    .clk           (clk),
    .rst           (rst),
    .time_valid    (time_valid),
    .time_sec      (time_sec),
    .time_ns       (time_ns),
    .sample_valid  (sample.valid),
    .sample_ns     (sample.ns),
    .sample_jump   (sample.jump),
    .sample_sec_cmp(sample.sec_cmp),
    .change_sec    (sample.change_sec)
);
