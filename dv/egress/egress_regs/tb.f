-f rtl/egress/dnd_egress.f
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/egress/checkers/dnd_egress_commit_chk.sv
dv/egress/checkers/dnd_egress_list_ram_chk.sv
dv/egress/checkers/dnd_egress_port_chk.sv
dv/egress/checkers/dnd_egress_regs_chk.sv
dv/egress/checkers/dnd_egress_regs_port_chk.sv
dv/egress/checkers/dnd_egress_remainder_chk.sv
dv/egress/checkers/dnd_egress_selector_chk.sv
dv/egress/checkers/dnd_egress_time_chk.sv
dv/egress/checkers/dnd_egress_top_chk.sv
dv/egress/checkers/dnd_egress_commit_bind.sv
dv/egress/checkers/dnd_egress_list_ram_bind.sv
dv/egress/checkers/dnd_egress_port_bind.sv
dv/egress/checkers/dnd_egress_port_cov.sv
dv/egress/checkers/dnd_egress_port_cov_bind.sv
dv/egress/checkers/dnd_egress_regs_bind.sv
dv/egress/checkers/dnd_egress_remainder_bind.sv
dv/egress/checkers/dnd_egress_selector_bind.sv
dv/egress/checkers/dnd_egress_time_bind.sv
dv/egress/checkers/dnd_egress_top_bind.sv
+incdir+dv/egress/egress_regs
dv/egress/common/egress_schedule_pkg.sv
dv/egress/egress_regs/egress_axi_master.sv
dv/egress/egress_regs/tb_egress_regs.sv
