rtl/dnd_pkg.sv
rtl/if/dnd_time_bus_if.sv
rtl/if/dnd_sel_if.sv
rtl/if/dnd_csr_if.sv
rtl/regs/dnd_regs_axi.sv
rtl/regs/dnd_regs_counter.sv
rtl/regs/dnd_regs_pkg.sv
rtl/regs/dnd_regs_write.sv
rtl/regs/dnd_regs_read.sv
rtl/regs/dnd_regs.sv
dv/checkers/dnd_regs_chk.sv
dv/checkers/dnd_regs_bind.sv
dv/unit/regs/tb_regs.sv
