rtl/dnd_pkg.sv
rtl/servo/dnd_offset_pkg.sv
rtl/servo/dnd_holdover_pkg.sv
rtl/if/dnd_time_bus_if.sv
rtl/if/dnd_counter_ctl_if.sv
rtl/if/dnd_lock_if.sv
rtl/if/dnd_tick_if.sv
rtl/if/dnd_rx_if.sv
rtl/if/dnd_queue_if.sv
rtl/if/dnd_sel_if.sv
rtl/if/dnd_pd_if.sv
rtl/if/dnd_gate_if.sv
rtl/if/dnd_loop_if.sv
rtl/if/dnd_hold_if.sv
rtl/if/dnd_csr_if.sv
rtl/common/dnd_reset_sync.sv
rtl/common/dnd_ram_1r1w.sv
rtl/time/dnd_time_counter.sv
rtl/time/dnd_tick_gen.sv
rtl/ingress/dnd_ingress_port.sv
rtl/ingress/dnd_merge_queue.sv
rtl/servo/dnd_servo_offset.sv
rtl/servo/dnd_servo_seconds.sv
rtl/servo/dnd_servo_boundary.sv
rtl/servo/dnd_servo_lock.sv
rtl/servo/dnd_servo.sv
rtl/servo/dnd_phase_detector.sv
rtl/servo/dnd_outlier_gate.sv
rtl/servo/dnd_loop_filter.sv
rtl/servo/dnd_divider.sv
rtl/servo/dnd_holdover_decode.sv
rtl/servo/dnd_holdover_block.sv
rtl/servo/dnd_holdover.sv
rtl/servo/dnd_source_select.sv
rtl/regen/dnd_regenerator.sv
rtl/regs/dnd_regs_axi.sv
rtl/regs/dnd_regs_counter.sv
rtl/regs/dnd_regs_pkg.sv
rtl/regs/dnd_regs_write.sv
rtl/regs/dnd_regs_read.sv
rtl/regs/dnd_regs.sv
rtl/dnd_top.sv
