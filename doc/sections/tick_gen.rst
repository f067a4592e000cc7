Tick generator
--------------

dnd_tick_gen derives four event outputs. Three of them follow the time bus: the 1PPS,
the programmable tick and the regeneration grid. The fourth, the update-interval tick,
counts clock cycles and never looks at the time.

Time events
~~~~~~~~~~~

Each time-based output has a set of event times, all repeating every second:

.. list-table::
   :header-rows: 1

   * - output
     - events in each second
     - pulse
   * - ticks.pps
     - the start of the second
     - high for pps_width cycles
   * - ticks.tick
     - k·P ns into the second, for every k ≥ 0 with k·P < 10^9 (P = tick_period)
     - one cycle
   * - ticks.grid
     - n·10^9/2^r ns into the second, for n = 0 to 2^r - 1 (r = regen_rate_log2)
     - one cycle

An event at time E happens on the first bus cycle c with T(c) ≥ E, and its pulse starts
in cycle c+2. If several events of one output happen on the same bus cycle, that output
gives one pulse. The tick and the grid therefore both pulse at every start of a second,
together with the PPS. Grid event times have up to 7 fraction bits of a nanosecond
(10^9/2^16 = 15,258.7890625 ns) and are compared exactly against the time and the top
bits of its fraction.

For example, with P = 300,000,000 the tick pulses at 0, 0.3, 0.6 and 0.9 s into every
second. With r = 2 the grid pulses at 0, 0.25, 0.5 and 0.75 s.

A PPS event starts a new count of pps_width cycles, even while the pulse of an earlier
event is still high. With pps_width = 0 there is no pulse.

The first bus cycle after reset (time 0) is the start of second 0, so every enabled
time output pulses for it, in cycle 6 after reset.

Steps
~~~~~

A step (bus.step_valid in bus cycle s) can move the time anywhere, forward or back. The
generator then re-seeds its next-event values from the new time with a remainder
computation: a radix-2 divider by the tick period and a divider by the constant 1,953,125
for the grid (10^9/2^r = 1,953,125·2^(9-r)). Every event at or before T(s) + 256 ns is
skipped, and the first event after T(s) + 256 ns is the next one. The re-seed loads the
new values at the end of cycle s+33, so the compares run again from bus cycle s+34 on,
and no output pulses for bus cycles s to s+33. Because F is below 4 ns, T(s+33) is below
T(s) + 132 ns, so no event can fall between the step and the end of the re-seed and none
is ever sent late. The lead would cover a re-seed of up to 64 cycles. A step during a re-seed
restarts it from the newer time.

For example, after a step to 5.999,999,900 s the PPS event of 6 s is skipped (it lies
within 256 ns), and the next PPS marks 7 s. After a step of -1 s from 12.4 s the time is
11.4 s, and the PPS marks 12 s a second time.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - tick_cfg field
     - bits
     - meaning
   * - pps_width
     - 24
     - PPS pulse length in cycles, 0 for no pulse; read at each PPS event
   * - tick_period
     - 30
     - P in ns, 0 disables the tick, 1 to 7 act as 8, 10^9 and above give one tick per
       second
   * - regen_rate_log2
     - 5
     - r, 2^r grid events per second, values above 16 act as 16
   * - upd_interval
     - 30
     - whole cycles of the update interval, 0 disables the update-interval tick; the
       register block gives 0 or 9,155 to 600,000,000
   * - upd_interval_frac
     - 16
     - fraction of a cycle added to the update interval, in units of 2^-16

pps_width, tick_period and regen_rate_log2 are read in cycle c+1 for a PPS event or a
step shown in bus cycle c, and the period and rate then hold for the rest of that second
(or, after a step, for the second that the re-seed aims at). A change in between takes
effect at the next PPS event or step. The minimum tick period of 8 ns keeps two ticks of
one second from falling on neighbouring bus cycles, which the compare pipeline relies on.

A boundary that a step skips is not a PPS event and reads nothing, even when it passes
during the re-seed. The tick and grid of the second that the re-seed aims at therefore
use the period and rate read at the step. For example, if tick_period changes from 700
to 300 two cycles after a step to 4.999,999,900 s, the ticks of second 5 fall at 700 ns,
1,400 ns and so on, and the period of 300 ns starts with the PPS of 6 s. A boundary that
the step does not skip lies more than 256 ns after T(s), which at F below 4 ns is after
bus cycle s+64 and so after the re-seed has loaded.

Update-interval tick
~~~~~~~~~~~~~~~~~~~~

ticks.upd_tick is a one-cycle pulse every I + f/2^16 cycles on average, with
I = upd_interval and f = upd_interval_frac. A 16-bit accumulator a starts at 0. At each
pulse the generator forms a + f, keeps the low 16 bits as the new a and makes the next
interval I cycles, or I + 1 when the sum overflowed. Taking the first cycle with rst low
as cycle 0, and with I nonzero, the first pulse is in cycle 1, and each later pulse comes
exactly its interval after the one before. I and f are read at each pulse. Writing I = 0
stops the pulses at once and clears a. When I becomes nonzero again, the first pulse
comes in the cycle after. Steps and frequency words never change this tick.

For example, I = 18,310 and f = 0x8C00 (0.546875) give intervals of 18,310 and 18,311
cycles that average exactly 32,768 updates per second at 600 MHz.

Reset
~~~~~

While rst is high, and until the bus is valid, pps, tick and grid are low. upd_tick is
low while rst is high.
