Time counter
------------

dnd_time_counter keeps the time of day and publishes it on the time bus. Every cycle it
adds the frequency word F to the time, so the time runs at F·600 MHz nanoseconds per
second of clock. The add is a carry pipeline of five segments, each no wider than 32
bits, and segment k runs k cycles behind segment 0:

.. list-table::
   :header-rows: 1

   * - segment
     - bits
     - adds
   * - 0, fraction low
     - frac[19:0]
     - F[19:0], step frac[19:0]
   * - 1, fraction high
     - frac[39:20]
     - F[39:20], step frac[39:20], carry 0 to 2
   * - 2, nanoseconds
     - ns
     - F[41:40], step ns, carry 0 to 2
   * - 3, seconds low
     - sec[23:0]
     - step sec[23:0], carry 0 to 2
   * - 4, seconds high
     - sec[47:24]
     - step sec[47:24], carry 0 to 2

Each segment takes its slice of the frequency word and of a step delayed by k cycles,
so a new word or a step takes effect in all segments on the same logical cycle. The
nanosecond segment can see a sum of up to 2·10^9 + 3. It forms the sum less 0, 10^9
and 2·10^9 in parallel and keeps the one in range, with a carry of 0, 1 or 2 into the
seconds. Seconds wrap modulo 2^48. Delay registers realign the segments, so the bus
shows one coherent time.

Two parameters let a formal harness narrow the counter. Their defaults are the shipped
values, and every build of the block uses the defaults.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - NS_ROLLOVER
     - 10^9
     - replaces 10^9 in all of the above, at least 4
   * - SEC_COUNT_W
     - 48
     - width of the seconds count, at least 2; the seconds wrap modulo 2^SEC_COUNT_W and
       are zero-extended onto the 48-bit bus, and a step adds its low SEC_COUNT_W bits

Time bus
~~~~~~~~

The bus is driven straight from registers. In every cycle c in which bus.valid is
high, bus.now is the time of cycle c and bus.cycle is its cycle number (16 bits,
wrapping). bus.freq(c) is the word that takes the time from cycle c to cycle c+1:

  T(c+1) = T(c) + F(c) + S(c+1)

where S(c+1) is bus.step when bus.step_valid is high in cycle c+1 and zero otherwise.
The sum is exact, in units of 2^-40 ns, with the nanoseconds kept in 0 to 10^9 - 1 and
the seconds taken modulo 2^48. Without steps the time therefore never runs backward.

bus.epoch (2 bits) counts announced steps modulo 4. bus.step_valid is high for exactly
one cycle per applied step, the first cycle the bus shows the stepped time, and
bus.epoch increments in that same cycle. bus.step holds the step's amount in that
cycle and is meaningful only then.

Frequency words and steps
~~~~~~~~~~~~~~~~~~~~~~~~~

ctl.freq and ctl.step each come on their own valid-ready handshake. A word or step is
accepted in a cycle with valid and ready both high, and it enters the segment pipeline
at the end of that cycle, so each is applied exactly once. Both ready signals are high
in every cycle out of reset except while the launch lock holds them (see below), so a
word and a step can be accepted together and back to back in every cycle. The bus
latency is D = 6 cycles. For a word or step accepted in cycle a:

* a word is bus.freq from cycle a+5 on, so the time of cycle a+6 is the first one
  advanced by it;
* a step is on the bus in cycle a+6, with bus.step_valid high and bus.epoch advanced.

For example, a step of -1.5 s (sec = -2, ns = 500,000,000) accepted in cycle 100 while
the bus reads 7.25 s gives bus.step_valid in cycle 106, and T(106) = T(105) + F(105) -
1.5 s. A word and a step accepted in the same cycle both act on the time of cycle a+6.

Launch lock
~~~~~~~~~~~

The regenerator needs the time of a future cycle. While lock.req is high the counter
holds both ready signals low. It then looks for the first cycle c_snap, at or after the
cycle in which req rose, in which the bus is valid and no word or step has been
accepted in cycles c_snap-5 to c_snap, that is c_snap ≥ a + D for the last accept a.
At the end of c_snap it copies bus.now, bus.freq and bus.cycle into snap_time,
snap_freq and snap_cycle, and raises grant in cycle c_snap + 1. With no accept in the
six cycles before req rises, grant comes one cycle after req. It comes at most six
cycles after req, for an accept in the cycle just before req rose.

The snapshot stays constant while grant is high. Because no word or step can enter
before req falls, the time of every cycle L from c_snap up to six cycles after req
falls is

  T(L) = T_snap + (L - c_snap)·F_snap

with L - c_snap taken modulo 2^16. grant falls in the cycle after req falls, and the
ready signals rise in that same cycle. A req that falls before grant rises is dropped
with no grant.

Reset
~~~~~

rst is synchronous and clears all state. While rst is high bus.valid is low, both ready
signals are low and grant is low. Taking the first cycle with rst low as cycle 0 after
reset, the bus becomes valid in cycle 4, showing time 0, bus.cycle 0, bus.freq F_nom
and epoch 0, and T advances by F_nom every cycle from there. Both ready signals are high
from cycle 0, so a word or step presented in the first cycle after reset is accepted
and reaches the bus in cycle 6 like any other. A lock request during cycles 0 to 3 is
granted once the bus is valid, with c_snap = 4 at the earliest.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ctl.freq_valid, ctl.freq, ctl.freq_ready
     - in, in, out
     - frequency word, 42 bits, 2^-40 ns per cycle
   * - ctl.step_valid, ctl.step, ctl.step_ready
     - in, in, out
     - normalized step (signed seconds, ns 0 to 10^9 - 1, 40-bit fraction)
   * - lock.req
     - in
     - launch lock request, a level
   * - lock.grant
     - out
     - lock held, snapshot valid
   * - lock.snap_time, lock.snap_freq, lock.snap_cycle
     - out
     - bus time, frequency word and cycle number of cycle c_snap
   * - bus.valid
     - out
     - the bus carries our time
   * - bus.now, bus.cycle, bus.freq, bus.epoch
     - out
     - time, cycle number, frequency word and epoch of this cycle
   * - bus.step_valid, bus.step
     - out
     - a step is first shown in this cycle, and its amount
