rtl/dnd_pkg.sv
rtl/servo/dnd_holdover_pkg.sv
rtl/if/dnd_tick_if.sv
rtl/if/dnd_hold_if.sv
rtl/if/dnd_csr_if.sv
rtl/common/dnd_ram_1r1w.sv
rtl/servo/dnd_divider.sv
rtl/servo/dnd_holdover_decode.sv
rtl/servo/dnd_holdover_block.sv
rtl/servo/dnd_holdover.sv
dv/unit/holdover/tb_holdover.sv
dv/checkers/dnd_holdover_chk.sv
dv/checkers/dnd_holdover_bind.sv
