[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top counter_harness dnd_pkg.sv dnd_counter_ctl_if.sv dnd_lock_if.sv dnd_time_bus_if.sv dnd_time_counter.sv counter_ctl_rules.sv counter_harness.sv
prep -top counter_harness

[files]
../../rtl/dnd_pkg.sv
../../rtl/if/dnd_counter_ctl_if.sv
../../rtl/if/dnd_lock_if.sv
../../rtl/if/dnd_time_bus_if.sv
../../rtl/time/dnd_time_counter.sv
../counter_ctl_rules.sv
counter_harness.sv
