# Each commit swaps the banks at most once, and only at a pending-grid start at or after
# its change time, on the port engine. The time runs in a 2,048 ns stretch that begins at
# the end of the second (wrap), across 2^29 ns (bit29) or at the start of the second (start).
[tasks]
wrap
bit29
start
cover

[options]
wrap: mode prove
wrap: depth 4
bit29: mode prove
bit29: depth 4
start: mode prove
start: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
wrap: read_slang -G START=999998 --top egress_swap_harness dnd_egress_pkg.sv dnd_egress_sample_if.sv dnd_egress_rem_if.sv dnd_egress_mem_if.sv dnd_egress_port_cfg_if.sv dnd_egress_commit_if.sv dnd_egress_gate_if.sv dnd_egress_port_time_add.sv dnd_egress_port_watch.sv dnd_egress_port_grid.sv dnd_egress_port_seq.sv dnd_egress_port_window.sv dnd_egress_port.sv egress_swap_harness.sv
bit29: read_slang -G START=536870 --top egress_swap_harness dnd_egress_pkg.sv dnd_egress_sample_if.sv dnd_egress_rem_if.sv dnd_egress_mem_if.sv dnd_egress_port_cfg_if.sv dnd_egress_commit_if.sv dnd_egress_gate_if.sv dnd_egress_port_time_add.sv dnd_egress_port_watch.sv dnd_egress_port_grid.sv dnd_egress_port_seq.sv dnd_egress_port_window.sv dnd_egress_port.sv egress_swap_harness.sv
start: read_slang -G START=0 --top egress_swap_harness dnd_egress_pkg.sv dnd_egress_sample_if.sv dnd_egress_rem_if.sv dnd_egress_mem_if.sv dnd_egress_port_cfg_if.sv dnd_egress_commit_if.sv dnd_egress_gate_if.sv dnd_egress_port_time_add.sv dnd_egress_port_watch.sv dnd_egress_port_grid.sv dnd_egress_port_seq.sv dnd_egress_port_window.sv dnd_egress_port.sv egress_swap_harness.sv
cover: read_slang -G START=999998 --top egress_swap_harness dnd_egress_pkg.sv dnd_egress_sample_if.sv dnd_egress_rem_if.sv dnd_egress_mem_if.sv dnd_egress_port_cfg_if.sv dnd_egress_commit_if.sv dnd_egress_gate_if.sv dnd_egress_port_time_add.sv dnd_egress_port_watch.sv dnd_egress_port_grid.sv dnd_egress_port_seq.sv dnd_egress_port_window.sv dnd_egress_port.sv egress_swap_harness.sv
prep -top egress_swap_harness

[files]
../../rtl/egress/dnd_egress_pkg.sv
../../rtl/egress/if/dnd_egress_sample_if.sv
../../rtl/egress/if/dnd_egress_rem_if.sv
../../rtl/egress/if/dnd_egress_mem_if.sv
../../rtl/egress/if/dnd_egress_port_cfg_if.sv
../../rtl/egress/if/dnd_egress_commit_if.sv
../../rtl/egress/if/dnd_egress_gate_if.sv
../../rtl/egress/dnd_egress_port_time_add.sv
../../rtl/egress/dnd_egress_port_watch.sv
../../rtl/egress/dnd_egress_port_grid.sv
../../rtl/egress/dnd_egress_port_seq.sv
../../rtl/egress/dnd_egress_port_window.sv
../../rtl/egress/dnd_egress_port.sv
egress_swap_harness.sv
