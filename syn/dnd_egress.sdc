# Egress scheduler constraints for synthesis, times in ps

# Clock
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port groups
set time_inputs [get_ports {time_valid time_sec* time_ns*}]
set link_inputs [get_ports {head_valid* head_len* next_valid* next_len* link_ready* link_done* link_rate*}]
set link_outputs [get_ports {grant_valid* grant_vc* grant_drop* gate_mask*}]
set axi_inputs [get_ports {s_axi_awvalid s_axi_awaddr* s_axi_awprot* s_axi_wvalid s_axi_wdata* s_axi_wstrb*
                           s_axi_bready s_axi_arvalid s_axi_araddr* s_axi_arprot* s_axi_rready}]
set axi_outputs [get_ports {s_axi_awready s_axi_wready s_axi_bvalid s_axi_bresp* s_axi_arready s_axi_rvalid
                            s_axi_rdata* s_axi_rresp* irq}]
set reset_input [get_ports rst_n]

# The time bus comes from registers of Dornoch-DPLL through at most one gate, so it only
# needs room for their clock to output delay and the wire between the two blocks.
set_input_delay -clock clk -max 400 $time_inputs
set_input_delay -clock clk -min 50 $time_inputs

# Link side budget
set_input_delay -clock clk -max 500 $link_inputs
set_input_delay -clock clk -min 50 $link_inputs
set_output_delay -clock clk -max 500 $link_outputs
set_output_delay -clock clk -min -50 $link_outputs

# AXI side budget
set_input_delay -clock clk -max 600 $axi_inputs
set_input_delay -clock clk -min 50 $axi_inputs
set_output_delay -clock clk -max 600 $axi_outputs
set_output_delay -clock clk -min -50 $axi_outputs

# Reset input
set_input_delay -clock clk -max 500 $reset_input
set_input_delay -clock clk -min 50 $reset_input

# rst_n reaches only the asynchronous clear of the reset synchronizer. Its fall closes the
# gates and stops grants through that clear, whatever the clock, and its release goes
# through three flops, so no path from it is timed, in any mode.
set_false_path -from $reset_input
