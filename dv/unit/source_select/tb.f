rtl/dnd_pkg.sv
rtl/if/dnd_tick_if.sv
rtl/if/dnd_sel_if.sv
rtl/if/dnd_csr_if.sv
rtl/servo/dnd_source_select.sv
dv/checkers/dnd_source_select_chk.sv
dv/checkers/dnd_source_select_bind.sv
dv/unit/source_select/tb_source_select.sv
