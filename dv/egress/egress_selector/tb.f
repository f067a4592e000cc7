rtl/egress/dnd_egress_pkg.sv
rtl/egress/if/dnd_egress_gate_if.sv
rtl/egress/if/dnd_egress_sel_cfg_if.sv
rtl/egress/dnd_egress_selector_pick.sv
rtl/egress/dnd_egress_selector_duration.sv
rtl/egress/dnd_egress_selector_inflight.sv
rtl/egress/dnd_egress_selector.sv
dv/egress/checkers/dnd_egress_selector_chk.sv
dv/egress/checkers/dnd_egress_selector_bind.sv
+incdir+dv/egress/egress_selector
dv/egress/egress_selector/tb_egress_selector.sv
