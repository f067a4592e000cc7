# No grant on a VC whose gate is closed: on the frame selector at two VCs, and at the
# outputs of the top at two ports and two VCs
[tasks]
prove
cover
top
top_cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
top: mode prove
top: depth 1
top_cover: mode cover
top_cover: depth 10

[engines]
smtbmc yices

[script]
prove: read_slang --top egress_gate_harness dnd_egress_pkg.sv dnd_egress_gate_if.sv dnd_egress_sel_cfg_if.sv dnd_egress_selector_pick.sv dnd_egress_selector_duration.sv dnd_egress_selector_inflight.sv dnd_egress_selector.sv egress_gate_harness.sv
cover: read_slang --top egress_gate_harness dnd_egress_pkg.sv dnd_egress_gate_if.sv dnd_egress_sel_cfg_if.sv dnd_egress_selector_pick.sv dnd_egress_selector_duration.sv dnd_egress_selector_inflight.sv dnd_egress_selector.sv egress_gate_harness.sv
top: read_slang --top egress_gate_top_harness dnd_egress_pkg.sv dnd_egress_sample_if.sv dnd_egress_rem_if.sv dnd_egress_mem_if.sv dnd_egress_port_cfg_if.sv dnd_egress_commit_if.sv dnd_egress_gate_if.sv dnd_egress_sel_cfg_if.sv dnd_reset_sync.sv dnd_ram_1r1w.sv dnd_egress_time.sv dnd_egress_remainder.sv dnd_egress_commit.sv dnd_egress_port_time_add.sv dnd_egress_port_watch.sv dnd_egress_port_grid.sv dnd_egress_port_seq.sv dnd_egress_port_window.sv dnd_egress_port.sv dnd_egress_list_ram.sv dnd_egress_selector_pick.sv dnd_egress_selector_duration.sv dnd_egress_selector_inflight.sv dnd_egress_selector.sv dnd_egress_regs_counter.sv dnd_egress_regs_axi.sv dnd_egress_regs_port.sv dnd_egress_regs_list.sv dnd_egress_regs.sv dnd_egress_top.sv fakeregfile_64x64.sv fakeregfile_128x64.sv egress_gate_top_harness.sv
top_cover: read_slang --top egress_gate_top_harness dnd_egress_pkg.sv dnd_egress_sample_if.sv dnd_egress_rem_if.sv dnd_egress_mem_if.sv dnd_egress_port_cfg_if.sv dnd_egress_commit_if.sv dnd_egress_gate_if.sv dnd_egress_sel_cfg_if.sv dnd_reset_sync.sv dnd_ram_1r1w.sv dnd_egress_time.sv dnd_egress_remainder.sv dnd_egress_commit.sv dnd_egress_port_time_add.sv dnd_egress_port_watch.sv dnd_egress_port_grid.sv dnd_egress_port_seq.sv dnd_egress_port_window.sv dnd_egress_port.sv dnd_egress_list_ram.sv dnd_egress_selector_pick.sv dnd_egress_selector_duration.sv dnd_egress_selector_inflight.sv dnd_egress_selector.sv dnd_egress_regs_counter.sv dnd_egress_regs_axi.sv dnd_egress_regs_port.sv dnd_egress_regs_list.sv dnd_egress_regs.sv dnd_egress_top.sv fakeregfile_64x64.sv fakeregfile_128x64.sv egress_gate_top_harness.sv
prove: prep -top egress_gate_harness
cover: prep -top egress_gate_harness
top: prep -top egress_gate_top_harness
top_cover: prep -top egress_gate_top_harness

[files]
../../rtl/egress/dnd_egress_pkg.sv
../../rtl/egress/if/dnd_egress_sample_if.sv
../../rtl/egress/if/dnd_egress_rem_if.sv
../../rtl/egress/if/dnd_egress_mem_if.sv
../../rtl/egress/if/dnd_egress_port_cfg_if.sv
../../rtl/egress/if/dnd_egress_commit_if.sv
../../rtl/egress/if/dnd_egress_gate_if.sv
../../rtl/egress/if/dnd_egress_sel_cfg_if.sv
../../rtl/common/dnd_reset_sync.sv
../../rtl/common/dnd_ram_1r1w.sv
../../rtl/egress/dnd_egress_time.sv
../../rtl/egress/dnd_egress_remainder.sv
../../rtl/egress/dnd_egress_commit.sv
../../rtl/egress/dnd_egress_port_time_add.sv
../../rtl/egress/dnd_egress_port_watch.sv
../../rtl/egress/dnd_egress_port_grid.sv
../../rtl/egress/dnd_egress_port_seq.sv
../../rtl/egress/dnd_egress_port_window.sv
../../rtl/egress/dnd_egress_port.sv
../../rtl/egress/dnd_egress_list_ram.sv
../../rtl/egress/dnd_egress_selector_pick.sv
../../rtl/egress/dnd_egress_selector_duration.sv
../../rtl/egress/dnd_egress_selector_inflight.sv
../../rtl/egress/dnd_egress_selector.sv
../../rtl/egress/dnd_egress_regs_counter.sv
../../rtl/egress/dnd_egress_regs_axi.sv
../../rtl/egress/dnd_egress_regs_port.sv
../../rtl/egress/dnd_egress_regs_list.sv
../../rtl/egress/dnd_egress_regs.sv
../../rtl/egress/dnd_egress_top.sv
../../dv/models/fakeregfile_64x64.sv
../../dv/models/fakeregfile_128x64.sv
egress_gate_harness.sv
egress_gate_top_harness.sv
