[tasks]
lock
prove
cover

[options]
lock: mode prove
lock: depth 8
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
lock: read_slang -D LOCK_TASK --top regen_harness dnd_pkg.sv dnd_counter_ctl_if.sv dnd_lock_if.sv dnd_time_bus_if.sv dnd_tick_if.sv dnd_csr_if.sv dnd_time_counter.sv dnd_regenerator.sv counter_ctl_rules.sv regen_harness.sv
~lock: read_slang --top regen_harness dnd_pkg.sv dnd_counter_ctl_if.sv dnd_lock_if.sv dnd_time_bus_if.sv dnd_tick_if.sv dnd_csr_if.sv dnd_time_counter.sv dnd_regenerator.sv counter_ctl_rules.sv regen_harness.sv
prep -top regen_harness

[files]
../../rtl/dnd_pkg.sv
../../rtl/if/dnd_counter_ctl_if.sv
../../rtl/if/dnd_lock_if.sv
../../rtl/if/dnd_time_bus_if.sv
../../rtl/if/dnd_tick_if.sv
../../rtl/if/dnd_csr_if.sv
../../rtl/time/dnd_time_counter.sv
../../rtl/regen/dnd_regenerator.sv
../counter_ctl_rules.sv
regen_harness.sv
