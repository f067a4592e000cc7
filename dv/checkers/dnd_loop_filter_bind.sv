// Loop filter checker binding
bind dnd_loop_filter dnd_loop_filter_chk u_loop_filter_chk (
    .clk          (clk),
    .rst          (rst),
    .busy         (busy_q),
    .req_valid    (loop.req_valid),
    .req_op       (loop.req_op),
    .resp_valid   (loop.resp_valid),
    .resp_freq    (loop.resp_freq),
    .resp_integ   (loop.resp_integ),
    .resp_clamp_hi(loop.resp_clamp_hi),
    .resp_clamp_lo(loop.resp_clamp_lo)
);
