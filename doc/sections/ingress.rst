Ingress ports
-------------

Each of the eight ports has its own dnd_ingress_port. It takes one broadcast per cycle
with no backpressure and passes it through a fixed pipeline: arrival timestamp, channel
filter, error flag, check field and type, rate limiter, sequence window and enqueue into
the port's merge-queue FIFO. Every broadcast is judged in the order of its valid cycle,
with the state left by the broadcast before it, so back-to-back broadcasts behave as if
they were spaced out.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - rx_valid, rx_channel, rx_payload, rx_error
     - in
     - broadcast delivered this cycle, with its channel, payload and error mark
   * - rx_strobe
     - in
     - arrival strobe of a broadcast, at or before its valid
   * - cfg
     - in
     - the port's port_cfg_t (enable, channel, rx_latency, bucket_depth, babble_clear)
   * - window_clear
     - in
     - one-cycle pulse from the selector that clears the sequence window
   * - ticks.upd_tick
     - in
     - update-interval tick, refills the token bucket
   * - babbling
     - out
     - level, high while the port is held to be babbling
   * - events
     - out
     - rx_events_t, one-cycle pulses, one set per broadcast (see Events)
   * - out
     - out
     - dnd_rx_if to the merge queue

Timing
~~~~~~

All rules below are stated for a broadcast whose valid is in cycle t. Its event pulses
in cycle t + 6. A message that passes every stage before the FIFO is offered with
out.valid in cycle t + 5, and it is enqueued in that cycle if out.ready is high. A
window_clear or upd_tick in cycle t takes effect before the broadcast with its valid in
cycle t is judged, and after the one in cycle t - 1. A configuration change in cycle c
applies to every broadcast whose strobe and valid come in cycle c or later. Broadcasts
in the five cycles before c may see either value, so software should change a port's
configuration only while it is disabled.

Arrival timestamp
~~~~~~~~~~~~~~~~~

The strobe takes the time bus of its own cycle (now.sec, now.ns and the upper 16 bits of
now.frac, plus the epoch) and subtracts cfg.rx_latency (ns with 16 fraction bits). With
T the bus time in units of 2^-16 ns:

* stamp = T - rx_latency, borrowing 10^9 ns from the seconds when the nanoseconds go
  negative (seconds wrap modulo 2^48);
* epoch = bus.epoch of the strobe cycle.

For example a strobe at 5 s, 200 ns and fraction 0x8000 with rx_latency 0x0190_C000
(400.75 ns) gives 4 s, 999,999,799 ns and fraction 0xC000.

Each broadcast uses the stamp of the strobe it is paired with. The port tracks the
strobes with three states:

.. list-table::
   :header-rows: 1

   * - state
     - valid and strobe together
     - valid alone
     - strobe alone
   * - IDLE
     - paired with this cycle's strobe, stays IDLE
     - framing drop, stays IDLE
     - stamp kept, PENDING
   * - PENDING
     - paired with the kept stamp, this strobe is kept, stays PENDING
     - paired with the kept stamp, IDLE
     - framing fault, both stamps discarded, POISONED
   * - POISONED
     - framing drop, this strobe is kept, PENDING
     - framing drop, IDLE
     - framing fault, stamp discarded, stays POISONED

A framing drop is the one event of its broadcast and is reported whatever its channel
and whether or not the port is enabled, because pairing comes before the filter. A
framing fault on a strobe alone gives a framing pulse of its own, in cycle s + 6 for a
strobe in cycle s, and no broadcast is in that slot. So after two strobes and then two
valids, the first valid is dropped as framing (POISONED) and the second too (IDLE), and
no broadcast is ever paired with the stamp of another. A valid that follows a strobe
from before a reset is a framing drop. A lost strobe followed by an early one of the
next broadcast cannot be seen here.

Filter, error and check
~~~~~~~~~~~~~~~~~~~~~~~

A paired broadcast passes the filter only when cfg.enable is high and rx_channel equals
cfg.channel. Everything else is discarded with no event. Of the broadcasts that pass,
in this order:

1. rx_error high is dropped as error_flag.
2. A check that differs from the CRC-8 of payload bits 63:8 (see Broadcast layout), a
   type of 2 or 3, or a time message with nanoseconds of 10^9 or more is dropped as
   bad_check.

Rate limiter
~~~~~~~~~~~~

The token bucket holds D tokens, D = cfg.bucket_depth limited to [4, 8] (0 to 3 act as 4
and 9 to 15 as 8). Every upd_tick refills it to D. Reset leaves it full. A message that
finds no token is dropped as rate. A message takes a token only when it is enqueued, so
duplicates, stale and far-ahead messages and FIFO-full drops cost nothing. Since the
refill comes first, a message in the cycle of a tick always finds a token. A change of
D applies at once: until the next refill the bucket holds D less the tokens taken since
the last one.

A rate drop raises babbling from cycle t + 6. It falls at cycle c + 6 after the N-th
upd_tick (in cycle c) that follows the last rate drop, with N = cfg.babble_clear, where
0 acts as 1.

Sequence window
~~~~~~~~~~~~~~~

The window applies to time messages. Full-seconds messages bypass it and neither read
nor change it. The window holds an anchored flag, the highest sequence H, a 64-bit map
(bit i set when sequence H - 1 - i has been accepted), the master identity I of the
anchor and an optional candidate C. Sequence arithmetic is modulo 1024, and
d = (s - H) mod 1024 for a message with sequence s.

The span of 64 is the parameter WINDOW of dnd_ingress_port. The shipped block keeps 64,
which the table below assumes. The formal job of the merge queue narrows it to 8, and
nothing else should change it.

A time message is judged as follows, taking the first row that applies:

.. list-table::
   :header-rows: 1

   * - case
     - result
     - window after enqueue
   * - not anchored, or identity differs from I
     - accepted
     - anchored on s (H = s, map empty, I = identity, no candidate)
   * - d = 0
     - duplicate
     - unchanged, candidate dropped
   * - d from 1 to 64
     - accepted
     - H = s, map shifted up by d with bit d - 1 set (old H)
   * - d from 960 to 1023 (k = 1024 - d behind), bit k - 1 set
     - duplicate
     - unchanged, candidate dropped
   * - d from 960 to 1023, bit k - 1 clear
     - accepted (late)
     - bit k - 1 set
   * - a candidate is held and (s - C) mod 1024 is 1 to 64
     - accepted with resync
     - anchored on s as in the first row
   * - d from 65 to 511
     - far_ahead
     - unchanged, C = s
   * - d from 512 to 959
     - stale
     - unchanged, candidate dropped

The candidate lives until the next time message that gets past the rate limiter. That
message resyncs on it, replaces it (when far ahead itself) or drops it (every other
outcome). Resync and accepted pulse together. Note that stale messages never become
candidates, so a master that restarts with the same identity at a sequence 512 to 959
behind H is dropped as stale until the window is cleared. Because a message with a new
identity starts a fresh window, a restart with a new identity is accepted at once.

window_clear empties the window (not anchored, no candidate). The selector pulses it on
the port's entry to QUALIFYING, which covers an outage long enough for the sequence to
wrap past the window. A message with the clear in its own cycle sees the empty window.

Enqueue
~~~~~~~

A message that passes every stage is offered to the merge queue (out.valid in cycle
t + 5). If out.ready is low the FIFO is full and the message is dropped as fifo_full.
Only an enqueued message takes a token and changes the window, and the identity and
candidate rules above apply only to it. A fifo_full drop leaves the bucket, the window
and the candidate exactly as they were. Far-ahead, stale and duplicate outcomes are
decided before the FIFO is looked at, so they are never reported as fifo_full.

The message sent is the payload, the stamp and the epoch (rx_msg_t).

Events
~~~~~~

Every broadcast that passes the filter gets exactly one of the following in cycle
t + 6. A framing drop gets framing whatever its channel. A strobe framing fault gets a
framing pulse on its own.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - framing
     - valid with no usable stamp, or strobe fault
   * - error_flag
     - rx_error was set
   * - bad_check
     - CRC mismatch, type 2 or 3, or nanoseconds of 10^9 or more
   * - rate
     - no token
   * - duplicate
     - sequence already accepted
   * - stale
     - sequence 65 to 512 behind H
   * - far_ahead
     - sequence 65 to 511 ahead of H, now the candidate
   * - resync
     - window re-anchored on a message that follows the candidate, always with accepted
   * - fifo_full
     - FIFO full
   * - accepted
     - enqueued

Reset
~~~~~

While rst is high, strobes and valids are ignored and every broadcast in the pipeline
is discarded without an event. Reset leaves the strobe state IDLE, the bucket full, the
window empty with no candidate and babbling low. A broadcast whose strobe and valid are
in the first cycle after reset is handled normally.
