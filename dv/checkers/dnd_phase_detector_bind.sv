// Phase detector checker
bind dnd_phase_detector dnd_phase_detector_chk u_phase_detector_chk (
    .clk       (clk),
    .rst       (rst),
    .req_valid (pd.req_valid),
    .resp_valid(pd.resp_valid),
    .resp_e    (pd.resp_e),
    .resp_e_pbo(pd.resp_e_pbo),
    .resp_u    (pd.resp_u)
);
