Top-level ports
---------------

dnd_top has flat ports. Per-port buses are packed arrays indexed by port number
(``rx_payload[p]`` is port p's 64-bit payload).

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - NUM_PORTS
     - 8
     - receive and transmit ports; only 8 is shipped
   * - DRIFT_EN
     - 1
     - holdover extrapolates with the least-squares drift; 0 holds the window mean
   * - REGEN_EN
     - 1
     - regenerator present; 0 keeps the transmit ports and drives them idle
   * - AXI_ADDR_W
     - 12
     - AXI4-Lite byte address width

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk
     - in
     - 1
     - 600 MHz clock and time base
   * - rst_n
     - in
     - 1
     - reset, active low; asserts at once, releases synchronously
   * - rx_valid
     - in
     - 8
     - broadcast delivered this cycle
   * - rx_channel
     - in
     - 8 x 8
     - broadcast channel
   * - rx_payload
     - in
     - 8 x 64
     - broadcast payload
   * - rx_error
     - in
     - 8
     - the link marked the packet with an error end
   * - rx_strobe
     - in
     - 8
     - arrival strobe, the programmed receive latency after the broadcast left the wire
   * - tx_valid
     - out
     - 8
     - a broadcast is offered for launch at cycle tx_launch
   * - tx_channel
     - out
     - 8 x 8
     - channel of the offered broadcast
   * - tx_payload
     - out
     - 8 x 64
     - payload of the offered broadcast
   * - tx_launch
     - out
     - 8 x 16
     - launch cycle, compared with time_cycle
   * - tx_commit
     - in
     - 8
     - the link takes the offer and launches it at tx_launch
   * - tx_refuse
     - in
     - 8
     - the link refuses the offer
   * - s_axi_*
     - 
     - 
     - AXI4-Lite slave, 32-bit data, AXI_ADDR_W address bits
   * - time_valid
     - out
     - 1
     - the time bus carries our time (low in reset)
   * - time_sec
     - out
     - 48
     - seconds
   * - time_ns
     - out
     - 32
     - nanoseconds, below 10^9, so bits 31:30 read zero
   * - time_frac
     - out
     - 16
     - upper 16 bits of the nanosecond fraction
   * - time_cycle
     - out
     - 16
     - free-running cycle count published with the time
   * - pps
     - out
     - 1
     - 1PPS, high for the programmed width from the first cycle of each second
   * - tick
     - out
     - 1
     - one-cycle pulse on each programmed tick
   * - irq
     - out
     - 1
     - interrupt, high while an enabled cause is pending

The time outputs are one coherent sample: time_sec, time_ns and time_frac are the time of
the cycle numbered time_cycle, and the pair advances by one cycle and F every clock.
time_sec and time_ns form the usual 80-bit time of day (48-bit seconds and 32-bit
nanoseconds).
