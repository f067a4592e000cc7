// Selection invariants bound into every dnd_source_select
bind dnd_source_select dnd_source_select_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_source_select_chk (
    .clk       (clk),
    .rst       (rst),
    .state     (sel.state),
    .prop_valid(sel.prop_valid),
    .prop_port (sel.prop_port),
    .commit    (sel.commit),
    .deselect  (sel.deselect),
    .sel_valid (sel.sel_valid),
    .sel_port  (sel.sel_port)
);
