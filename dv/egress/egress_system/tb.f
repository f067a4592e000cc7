// Both blocks list the shared reset synchronizer and RAM wrapper, which Verilator would
// otherwise refuse as duplicate modules
-Wno-MODDUP
-f rtl/dnd.f
-f rtl/egress/dnd_egress.f
dv/checkers/dnd_holdover_chk.sv
dv/checkers/dnd_holdover_bind.sv
dv/checkers/dnd_ingress_port_chk.sv
dv/checkers/dnd_ingress_port_bind.sv
dv/checkers/dnd_loop_filter_chk.sv
dv/checkers/dnd_loop_filter_bind.sv
dv/checkers/dnd_merge_queue_chk.sv
dv/checkers/dnd_merge_queue_bind.sv
dv/checkers/dnd_outlier_gate_chk.sv
dv/checkers/dnd_outlier_gate_bind.sv
dv/checkers/dnd_phase_detector_chk.sv
dv/checkers/dnd_phase_detector_bind.sv
dv/checkers/dnd_regenerator_chk.sv
dv/checkers/dnd_regenerator_bind.sv
dv/checkers/dnd_regs_chk.sv
dv/checkers/dnd_regs_bind.sv
dv/checkers/dnd_servo_chk.sv
dv/checkers/dnd_servo_bind.sv
dv/checkers/dnd_source_select_chk.sv
dv/checkers/dnd_source_select_bind.sv
dv/checkers/dnd_tick_gen_chk.sv
dv/checkers/dnd_tick_gen_bind.sv
dv/checkers/dnd_time_counter_chk.sv
dv/checkers/dnd_time_counter_bind.sv
dv/checkers/dnd_top_reset_chk.sv
dv/checkers/dnd_top_reset_bind.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/egress/checkers/dnd_egress_commit_chk.sv
dv/egress/checkers/dnd_egress_list_ram_chk.sv
dv/egress/checkers/dnd_egress_port_chk.sv
dv/egress/checkers/dnd_egress_regs_chk.sv
dv/egress/checkers/dnd_egress_regs_port_chk.sv
dv/egress/checkers/dnd_egress_remainder_chk.sv
dv/egress/checkers/dnd_egress_selector_chk.sv
dv/egress/checkers/dnd_egress_time_chk.sv
dv/egress/checkers/dnd_egress_top_chk.sv
dv/egress/checkers/dnd_egress_commit_bind.sv
dv/egress/checkers/dnd_egress_list_ram_bind.sv
dv/egress/checkers/dnd_egress_port_bind.sv
dv/egress/checkers/dnd_egress_port_cov.sv
dv/egress/checkers/dnd_egress_port_cov_bind.sv
dv/egress/checkers/dnd_egress_regs_bind.sv
dv/egress/checkers/dnd_egress_remainder_bind.sv
dv/egress/checkers/dnd_egress_selector_bind.sv
dv/egress/checkers/dnd_egress_time_bind.sv
dv/egress/checkers/dnd_egress_top_bind.sv
+incdir+dv/egress/egress_system
dv/top/dnd_tb_pkg.sv
dv/top/dnd_tb_link.sv
dv/top/dnd_tb_tx.sv
dv/top/dnd_tb_axi.sv
dv/egress/common/egress_schedule_pkg.sv
dv/egress/egress_system/egress_system_pkg.sv
dv/egress/egress_system/tb_egress_system.sv
