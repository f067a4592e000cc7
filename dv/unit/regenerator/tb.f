rtl/dnd_pkg.sv
rtl/if/dnd_time_bus_if.sv
rtl/if/dnd_tick_if.sv
rtl/if/dnd_lock_if.sv
rtl/if/dnd_csr_if.sv
rtl/regen/dnd_regenerator.sv
dv/checkers/dnd_regenerator_chk.sv
dv/checkers/dnd_regenerator_bind.sv
dv/unit/regenerator/tb_regenerator.sv
