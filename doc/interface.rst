Dornoch-DPLL interface specification
====================================

Dornoch-DPLL keeps the time of day of an 8-port routing switch. It runs on one 600 MHz
clock, which is also the time base, so every timestamp has one-cycle resolution
(5/3 ns). The port count is the NUM_PORTS parameter, a power of two from 2 to 8, and
every shipped build has eight ports. This page specifies what is seen at the ports and registers, fully enough to
verify the block from it. Where two requests can meet on one address or resource it
gives the outcome, or says that the order is free.

Formats
-------

Time of day
~~~~~~~~~~~

The time of day is 80 bits: seconds (48 bits) and nanoseconds (32 bits, 0 to
999,999,999). The time counter keeps the nanoseconds in 30 bits, which hold every value
below 10^9, and a 40-bit fraction of a nanosecond below them. Where the nanoseconds
leave the block (the time_ns output, TIME_NS and STEP_NS) they are a 32-bit field whose
bits 31:30 are zero. The frequency word F is the time added every cycle, in units
of 2^-40 ns, with 2 integer bits (42 bits). Nominal is F_nom = 0x1AA_AAAA_AAAB
(5/3 ns rounded up). The pull-in range of ±200 ppm is ±366,503,876 LSB.

Phase offsets
~~~~~~~~~~~~~

A phase offset is a signed number of nanoseconds with 16 fraction bits, taken modulo
16 s and kept in [-8 s, 8 s), 50 bits in two's complement (34 integer bits). The phase
error e, the tracker medians, anchors and offset means and the 16-second view of the build-out offset
(PBO16) use this format. Every sum or difference of offsets is wrapped back into
[-8 s, 8 s) by adding or subtracting 16 s (16·10^9 · 2^16 in raw units).

A time t reduced modulo 16 s is ``(t.sec mod 16)·10^9 + t.ns`` nanoseconds, plus the
upper 16 bits of the fraction as the offset fraction. The reduction of a signed step or
a full build-out offset works the same way on its seconds, then wraps.

Programmed distances (receive latency, path delay, gate floor and tolerance, lock
thresholds) are unsigned 32-bit values in ns with 16 fraction bits (16.16), so they
reach 65.5 µs.

The loop input u is a signed 48-bit value in ns with 16 fraction bits, saturated to
[-2^31, 2^31 - 2^-16] ns.

The integrator I is a signed 64-bit offset from F_nom with 32 fraction bits below the
frequency LSB.

The full build-out offset PBO is kept as signed seconds (49 bits), nanoseconds
(0 to 10^9 - 1) and a 16-bit fraction, so that it can hold a software step of any
size. PBO16 is PBO reduced modulo 16 s.

Steps
~~~~~

A step is normalized as signed seconds (48 bits), nanoseconds 0 to 10^9 - 1 and a
40-bit fraction. Its value is sec + ns·10^-9 + frac·2^-40·10^-9 seconds, so -1.5 s is
sec = -2, ns = 500,000,000. A positive step moves our time forward.

Broadcast layout
----------------

The master sends a time message at each 1/R second of its time, R = 2^k updates per
second with k from 0 to 16, and a full-seconds message once per second, after the first
time message of the second. Both are 64-bit payloads on the programmed time channel.

.. list-table::
   :header-rows: 1

   * - bits
     - time message (type 0)
     - full-seconds message (type 1)
   * - 63:62
     - type
     - type
   * - 61:32
     - nanoseconds
     - seconds 47:18
   * - 31:28
     - seconds 3:0
     - seconds 17:14
   * - 27:18
     - sequence (10 bits)
     - seconds 13:4
   * - 17:14
     - master identity
     - seconds 3:0
   * - 13:10
     - quality, 0 best, 15 unusable
     - master identity
   * - 9:8
     - reserved, zero
     - reserved, zero
   * - 7:0
     - check
     - check

The check is CRC-8 with polynomial 0x2F (x^8 + x^5 + x^3 + x^2 + x + 1) over payload
bits 63:8, most significant bit first, with initial value 0xFF, no reflection and no
final XOR. For example an all-zero payload above the check gives 0x95, and bits 63:8
equal to 0x12_3456_789A_BCDE give 0xCF. Types 2 and 3 are rejected like a bad check.
Reserved bits are sent as zero and ignored on receive.

The time carried by a message is the sender's time at its launch cycle, truncated to
whole nanoseconds. A full-seconds message carries the seconds of its own launch cycle.

.. include:: sections/top_ports.rst

.. include:: sections/units.rst

.. include:: sections/time_counter.rst

.. include:: sections/tick_gen.rst

.. include:: sections/ingress.rst

.. include:: sections/merge_queue.rst

.. include:: sections/protocol_model.rst

.. include:: sections/servo.rst

.. include:: sections/outlier_gate.rst

.. include:: sections/loop_filter.rst

.. include:: sections/holdover.rst

.. include:: sections/source_select.rst

.. include:: sections/regenerator.rst

.. include:: sections/registers.rst

.. include:: sections/reset.rst

.. include:: sections/formal.rst
