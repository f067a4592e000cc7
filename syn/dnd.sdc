# Dornoch-DPLL constraints for synthesis and layout, times in ps

# Clock
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port groups
set link_inputs [get_ports {rx_valid* rx_channel* rx_payload* rx_error* rx_strobe* tx_commit* tx_refuse*}]
set link_outputs [get_ports {tx_valid* tx_channel* tx_payload* tx_launch* time_valid time_sec* time_ns*
                             time_frac* time_cycle* pps tick}]
set axi_inputs [get_ports {s_axi_awvalid s_axi_awaddr* s_axi_awprot* s_axi_wvalid s_axi_wdata* s_axi_wstrb*
                           s_axi_bready s_axi_arvalid s_axi_araddr* s_axi_arprot* s_axi_rready}]
set axi_outputs [get_ports {s_axi_awready s_axi_wready s_axi_bvalid s_axi_bresp* s_axi_arready s_axi_rvalid
                            s_axi_rdata* s_axi_rresp* irq}]
set reset_input [get_ports rst_n]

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

# rst_n drives only the asynchronous clear of the reset synchronizer, which releases
# the internal reset through three flops. No path from it is timed, in any mode.
set_false_path -from $reset_input
