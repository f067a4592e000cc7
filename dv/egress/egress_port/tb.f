rtl/egress/dnd_egress_pkg.sv
rtl/egress/if/dnd_egress_sample_if.sv
rtl/egress/if/dnd_egress_rem_if.sv
rtl/egress/if/dnd_egress_mem_if.sv
rtl/egress/if/dnd_egress_port_cfg_if.sv
rtl/egress/if/dnd_egress_commit_if.sv
rtl/egress/if/dnd_egress_gate_if.sv
rtl/egress/dnd_egress_port_time_add.sv
rtl/egress/dnd_egress_port_watch.sv
rtl/egress/dnd_egress_port_grid.sv
rtl/egress/dnd_egress_port_seq.sv
rtl/egress/dnd_egress_port_window.sv
rtl/egress/dnd_egress_port.sv
dv/egress/checkers/dnd_egress_port_chk.sv
dv/egress/checkers/dnd_egress_port_bind.sv
dv/egress/checkers/dnd_egress_port_cov.sv
dv/egress/checkers/dnd_egress_port_cov_bind.sv
+incdir+dv/egress/egress_port
dv/egress/egress_port/egress_port_model.sv
dv/egress/egress_port/tb_egress_port.sv
