rtl/dnd_pkg.sv
rtl/if/dnd_time_bus_if.sv
rtl/if/dnd_counter_ctl_if.sv
rtl/if/dnd_tick_if.sv
rtl/if/dnd_queue_if.sv
rtl/if/dnd_sel_if.sv
rtl/if/dnd_pd_if.sv
rtl/if/dnd_gate_if.sv
rtl/if/dnd_loop_if.sv
rtl/if/dnd_hold_if.sv
rtl/if/dnd_csr_if.sv
rtl/servo/dnd_offset_pkg.sv
rtl/servo/dnd_servo_offset.sv
rtl/servo/dnd_servo_seconds.sv
rtl/servo/dnd_servo_boundary.sv
rtl/servo/dnd_servo_lock.sv
rtl/servo/dnd_servo.sv
rtl/servo/dnd_phase_detector.sv
rtl/servo/dnd_outlier_gate.sv
rtl/servo/dnd_source_select.sv
dv/unit/servo_select/tb_servo_select.sv
dv/checkers/dnd_servo_chk.sv
dv/checkers/dnd_servo_bind.sv
dv/checkers/dnd_source_select_chk.sv
dv/checkers/dnd_source_select_bind.sv
dv/checkers/dnd_phase_detector_chk.sv
dv/checkers/dnd_phase_detector_bind.sv
dv/checkers/dnd_outlier_gate_chk.sv
dv/checkers/dnd_outlier_gate_bind.sv
