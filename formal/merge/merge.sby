# Accepted messages leave in time, and are neither lost nor duplicated, on two ingress ports
# and the merge queue
[tasks]
progress
prove
cover
wait

[options]
progress: mode prove
progress: depth 12
prove: mode prove
prove: depth 4
timeout 600
cover: mode cover
cover: depth 30
wait: mode cover
wait: depth 20

[engines]
progress: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc yices
wait: smtbmc yices

[script]
progress: read_slang -D PROGRESS_TASK --top merge_harness dnd_pkg.sv dnd_time_bus_if.sv dnd_tick_if.sv dnd_rx_if.sv dnd_queue_if.sv dnd_ram_1r1w.sv dnd_merge_queue.sv merge_harness.sv
wait: read_slang -D PROGRESS_TASK --top merge_harness dnd_pkg.sv dnd_time_bus_if.sv dnd_tick_if.sv dnd_rx_if.sv dnd_queue_if.sv dnd_ram_1r1w.sv dnd_merge_queue.sv merge_harness.sv
prove: read_slang --top merge_harness dnd_pkg.sv dnd_time_bus_if.sv dnd_tick_if.sv dnd_rx_if.sv dnd_queue_if.sv dnd_ram_1r1w.sv dnd_ingress_port.sv dnd_merge_queue.sv merge_harness.sv
cover: read_slang --top merge_harness dnd_pkg.sv dnd_time_bus_if.sv dnd_tick_if.sv dnd_rx_if.sv dnd_queue_if.sv dnd_ram_1r1w.sv dnd_ingress_port.sv dnd_merge_queue.sv merge_harness.sv
prep -top merge_harness

[files]
../../rtl/dnd_pkg.sv
../../rtl/if/dnd_time_bus_if.sv
../../rtl/if/dnd_tick_if.sv
../../rtl/if/dnd_rx_if.sv
../../rtl/if/dnd_queue_if.sv
../../rtl/common/dnd_ram_1r1w.sv
../../rtl/ingress/dnd_ingress_port.sv
../../rtl/ingress/dnd_merge_queue.sv
merge_harness.sv
