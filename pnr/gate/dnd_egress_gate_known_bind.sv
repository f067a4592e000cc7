// Control outputs of the egress scheduler that must be known after reset at gate level
bind dnd_egress_top dnd_gate_known_chk #(
    .WIDTH($bits({grant_valid, grant_vc, grant_drop, gate_mask, s_axi_awready, s_axi_wready,
                  s_axi_bvalid, s_axi_bresp, s_axi_arready, s_axi_rvalid, s_axi_rresp, irq}))
) u_known_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .controls({
      grant_valid,
      grant_vc,
      grant_drop,
      gate_mask,
      s_axi_awready,
      s_axi_wready,
      s_axi_bvalid,
      s_axi_bresp,
      s_axi_arready,
      s_axi_rvalid,
      s_axi_rresp,
      irq
    })
);
