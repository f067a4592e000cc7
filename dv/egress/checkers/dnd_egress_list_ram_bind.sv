// List RAM checker binding
bind dnd_egress_list_ram dnd_egress_list_ram_chk u_list_ram_chk (
    .clk            (clk),
    .rst            (rst),
    .engine_req     (engine.req),
    .engine_gnt     (engine.gnt),
    .engine_rvalid  (engine.rvalid),
    .pass_req       (pass.req),
    .pass_gnt       (pass.gnt),
    .pass_rvalid    (pass.rvalid),
    .host_req       (host.req),
    .host_we        (host.we),
    .host_gnt       (host.gnt),
    .host_rvalid    (host.rvalid),
    .host_fetch     (host_fetch),
    .host_store     (host_store),
    .table_rd_gnt   (table_rd.gnt),
    .table_rd_rvalid(table_rd.rvalid)
);
