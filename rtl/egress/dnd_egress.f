rtl/egress/dnd_egress_pkg.sv
rtl/egress/if/dnd_egress_sample_if.sv
rtl/egress/if/dnd_egress_rem_if.sv
rtl/egress/if/dnd_egress_mem_if.sv
rtl/egress/if/dnd_egress_port_cfg_if.sv
rtl/egress/if/dnd_egress_commit_if.sv
rtl/egress/if/dnd_egress_gate_if.sv
rtl/egress/if/dnd_egress_sel_cfg_if.sv
rtl/common/dnd_reset_sync.sv
rtl/common/dnd_ram_1r1w.sv
rtl/egress/dnd_egress_time.sv
rtl/egress/dnd_egress_remainder.sv
rtl/egress/dnd_egress_commit.sv
rtl/egress/dnd_egress_port_time_add.sv
rtl/egress/dnd_egress_port_watch.sv
rtl/egress/dnd_egress_port_grid.sv
rtl/egress/dnd_egress_port_seq.sv
rtl/egress/dnd_egress_port_window.sv
rtl/egress/dnd_egress_port.sv
rtl/egress/dnd_egress_list_ram.sv
rtl/egress/dnd_egress_selector_pick.sv
rtl/egress/dnd_egress_selector_duration.sv
rtl/egress/dnd_egress_selector_inflight.sv
rtl/egress/dnd_egress_selector.sv
rtl/egress/dnd_egress_regs_counter.sv
rtl/egress/dnd_egress_regs_axi.sv
rtl/egress/dnd_egress_regs_port.sv
rtl/egress/dnd_egress_regs_list.sv
rtl/egress/dnd_egress_regs.sv
rtl/egress/dnd_egress_top.sv
