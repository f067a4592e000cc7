rtl/dnd_pkg.sv
rtl/if/dnd_time_bus_if.sv
rtl/if/dnd_tick_if.sv
rtl/if/dnd_rx_if.sv
rtl/if/dnd_queue_if.sv
dv/models/fakeregfile_64x64.sv
rtl/common/dnd_ram_1r1w.sv
rtl/ingress/dnd_ingress_port.sv
rtl/ingress/dnd_merge_queue.sv
dv/checkers/dnd_ingress_port_chk.sv
dv/checkers/dnd_ingress_port_bind.sv
dv/checkers/dnd_merge_queue_chk.sv
dv/checkers/dnd_merge_queue_bind.sv
dv/unit/ingress/tb_ingress.sv
