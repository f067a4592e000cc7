rtl/dnd_pkg.sv
rtl/if/dnd_time_bus_if.sv
rtl/if/dnd_counter_ctl_if.sv
rtl/if/dnd_lock_if.sv
rtl/if/dnd_tick_if.sv
rtl/if/dnd_csr_if.sv
rtl/time/dnd_time_counter.sv
rtl/time/dnd_tick_gen.sv
dv/checkers/dnd_time_counter_chk.sv
dv/checkers/dnd_time_counter_bind.sv
dv/checkers/dnd_tick_gen_chk.sv
dv/checkers/dnd_tick_gen_bind.sv
dv/unit/time_counter/tb_time_counter.sv
