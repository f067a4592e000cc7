rtl/dnd_pkg.sv
rtl/servo/dnd_offset_pkg.sv
rtl/if/dnd_gate_if.sv
rtl/if/dnd_loop_if.sv
rtl/if/dnd_csr_if.sv
rtl/common/dnd_ram_1r1w.sv
rtl/servo/dnd_loop_filter.sv
dv/unit/loop_filter/tb_loop_filter.sv
dv/checkers/dnd_loop_filter_chk.sv
dv/checkers/dnd_loop_filter_bind.sv
