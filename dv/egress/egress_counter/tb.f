rtl/egress/dnd_egress_regs_counter.sv
dv/egress/egress_counter/tb_egress_counter.sv
