-f rtl/egress/dnd_egress.f
dv/models/fakeregfile_64x64.sv
dv/egress/checkers/dnd_egress_selector_chk.sv
dv/egress/checkers/dnd_egress_selector_bind.sv
+incdir+dv/egress/egress_top
dv/egress/egress_top/dnd_egress_tb_pkg.sv
dv/egress/egress_top/dnd_egress_tb_axi.sv
dv/egress/egress_top/tb_egress_top.sv
