// Egress register checker bindings
bind dnd_egress_regs dnd_egress_regs_chk #(
    .NUM_PORTS (NUM_PORTS),
    .LIST_DEPTH(LIST_DEPTH)
) u_regs_chk (
    .clk          (clk),
    .rst          (rst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .irq          (irq),
    .port_busy    (port_busy),
    .port_run_bank(port_run_bank)
);

bind dnd_egress_regs_port dnd_egress_regs_port_chk u_regs_port_chk (
    .clk        (clk),
    .rst        (rst),
    .ctrl_write (wr_en && is_ctrl),
    .ctrl_error (wr_error),
    .ctrl_enable(ctrl_enable),
    .ctrl_commit(ctrl_commit),
    .ctrl_cancel(ctrl_cancel),
    .busy       (busy),
    .enable     (enable),
    .refused    (cfg.refused),
    .swap       (cfg.swap),
    .pending    (cfg.pending),
    .commit_req (cfg.commit_req),
    .cancel_req (cfg.cancel_req),
    .bank0      (bank_q[0]),
    .bank1      (bank_q[1]),
    .change_sec (change_sec_q),
    .change_ns  (change_ns_q)
);
