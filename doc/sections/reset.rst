Reset
-----

There is one clock domain and one reset. rst_n asserts at once and is released through a
three-flop synchronizer, so the logic leaves reset on the third rising edge after rst_n
rises. While reset is held, and on that release edge:

* the AXI slave holds awready, wready and arready low and bvalid and rvalid low;
* every receive path ignores rx_strobe and rx_valid;
* tx_valid is low on every port;
* time_valid is low, pps and tick are low and irq is low.

After release time starts from zero (0 s, 0 ns) at F_nom. Counting the first cycle after
release as cycle 0, time_valid rises in cycle 4 with time 0 and time_cycle 0, and pps and
tick first pulse in cycle 6 for the start of second 0. Every register holds its reset
value, every port is DISABLED, the loop is in FREE_RUN, every counter reads zero and the
merge queue is empty. A broadcast whose strobe or valid falls in the first cycle after
release is handled normally, and so is an AXI request presented in that cycle. A reset in
mid-traffic discards every message in flight and every pending offer; a broadcast whose
strobe came before the reset and whose valid comes after it is a framing fault.
