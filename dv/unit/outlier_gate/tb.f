rtl/dnd_pkg.sv
rtl/servo/dnd_offset_pkg.sv
rtl/if/dnd_gate_if.sv
rtl/if/dnd_loop_if.sv
rtl/if/dnd_csr_if.sv
rtl/common/dnd_ram_1r1w.sv
rtl/servo/dnd_outlier_gate.sv
dv/unit/outlier_gate/tb_outlier_gate.sv
dv/checkers/dnd_outlier_gate_chk.sv
dv/checkers/dnd_outlier_gate_bind.sv
