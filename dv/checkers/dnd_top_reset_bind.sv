// Reset output checks at the block's ports
bind dnd_top dnd_top_reset_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_top_reset_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tx_valid     (tx_valid),
    .time_valid   (time_valid),
    .pps          (pps),
    .tick         (tick),
    .irq          (irq),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready (s_axi_wready),
    .s_axi_arready(s_axi_arready),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_rvalid (s_axi_rvalid)
);
