Regenerator
-----------

The regenerator sends our own time on the transmit ports. On each regeneration-grid
event it takes the launch lock from the time counter, picks a launch cycle L a programmed
lead ahead of the lock snapshot, computes the time of cycle L and offers a time message
for launch at L on every enabled port. After the first time message of each second it
sends a full-seconds message the same way. A build with REGEN_EN = 0 has no regenerator.
Its transmit ports stay idle (tx_valid, tx_channel, tx_payload and tx_launch all zero),
lock.req is low, and tx_sent, tx_commit and tx_refuse never pulse.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - tx_valid[p]
     - out
     - an offer is open on port p
   * - tx_channel[p], tx_payload[p], tx_launch[p]
     - out
     - channel, payload and launch cycle of the offer, constant while tx_valid[p] is high
   * - tx_commit[p]
     - in
     - the link takes the offer and launches it when time_cycle equals tx_launch[p]
   * - tx_refuse[p]
     - in
     - the link refuses the offer
   * - csr.tx_sent
     - out
     - one pulse per broadcast built
   * - csr.tx_commit[p], csr.tx_refuse[p]
     - out
     - one pulse per answer on port p, a withdrawal counting as a refusal

Launch lock and launch cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A grid event (ticks.grid) raises lock.req in the next cycle. If regen_cfg.tx_enable is
zero when the event arrives it is ignored. The lead (regen_cfg.lead, clamped into 16 to
64, so 3 gives 16 and 100 gives 64), the set of enabled ports, the channel and the
identity are sampled in the cycle before lock.req rises and kept for the broadcast. In the first cycle g with lock.grant high the regenerator
takes L = snap_cycle + lead (modulo 2^16) and starts the build. lock.req stays high up to
and including the first cycle, from g + 7 on, in which the build is done and bus.cycle has
reached or passed L, and falls in the next cycle. The bus has reached or passed L when
L - bus.cycle, modulo 2^16, is zero or has its sign bit set (2^15 or more). With the
counter's snapshot, taken in the cycle before g, that cycle is the one in which bus.cycle
equals L, so the counter takes no frequency word or step that could change the time of
cycle L. The regenerator then waits until grant is low before it requests the lock again.

A late snapshot, whose L the bus reaches by g + 7 (snap_cycle lead - 7 or more cycles
before the bus cycle of g, which the counter does not give), releases the lock in the
cycle after the build is done, so lock.req falls in g + 8. With the counter's grant
within D = 6 cycles of lock.req (see Time counter), lock.req is therefore high for at
most lead + D + 8 cycles, and the counter holds its frequency words and steps for no
longer. This holds for a snapshot up to 2^15 + lead - 7 cycles before g; an older one
would read as an L still ahead and hold the lock until bus.cycle comes round to it, at
most 2^15 cycles.

A grid event that arrives while a broadcast is in progress is kept and served once the
lock is free, after any full-seconds message that is due. One event is kept at most.
A broadcast holds the lock for the counter's grant delay plus at most 66 cycles, far
less than the shortest spacing of grid events, so none is lost in operation.

Message contents
~~~~~~~~~~~~~~~~

The time of cycle L is T(L) = T_snap + lead·F_snap, with T_snap and F_snap the lock
snapshot. We form lead·F_snap as three 16 x 7 partial products and add it to the
snapshot in segments of at most 32 bits, with registered carries and the nanosecond
rollover taken as a subtract of 10^9. The fraction of T(L) is dropped (truncation to
whole nanoseconds).

.. list-table::
   :header-rows: 1

   * - field
     - time message
     - full-seconds message
   * - type
     - 0
     - 1
   * - time
     - T(L).ns and T(L).sec[3:0]
     - T(L).sec, all 48 bits
   * - sequence
     - own 10-bit count, 0 for the first time message after reset, plus one (modulo
       1024) for each time message built
     - none
   * - identity
     - regen_cfg.identity
     - regen_cfg.identity
   * - quality
     - csr.own_quality, sampled 5 cycles after g
     - none
   * - reserved
     - 0
     - 0
   * - check
     - CRC-8 of bits 63:8
     - CRC-8 of bits 63:8

A time message is the first of its second when T(L).sec differs from the seconds of the
previous time message built since reset (the first one after reset always is). Such a
message is followed by a full-seconds message: once the time message's lock has been
released the regenerator requests a new lock, and the full-seconds message carries the
seconds of its own launch cycle. The full-seconds message does not move the sequence.

Parameters
~~~~~~~~~~

The regenerator has parameters for a formal harness, which narrows them. Every build of
the block uses the defaults.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - NUM_PORTS
     - 8
     - transmit ports; regen_cfg.tx_enable stays 8 bits wide and its low NUM_PORTS bits
       are used
   * - NS_ROLLOVER
     - 10^9
     - nanosecond rollover, the same value as the time counter's
   * - LEAD_MIN, LEAD_MAX
     - 16, 64
     - clamp range of the lead, also the largest L - bus.cycle that is still offered

LEAD_MIN must be at least 10, so that a broadcast with a fresh snapshot is offered for
two cycles or more. NS_ROLLOVER must exceed LEAD_MAX·F + 1 ns for the largest word F,
because the build subtracts the rollover at most once.

Offers
~~~~~~

tx_valid[p] rises 7 cycles after g on every port that was enabled, with tx_launch[p] = L,
and tx_sent pulses in that cycle. The payload, channel and launch cycle stay constant
while tx_valid[p] is high. In every cycle with tx_valid[p] high the regenerator samples
tx_commit[p] and tx_refuse[p]; a cycle with both high counts as a commit. After an answer
tx_valid[p] is low from the next cycle on, and csr.tx_commit[p] or csr.tx_refuse[p]
pulses in that next cycle. Answers in cycles with tx_valid[p] low are ignored.

The last cycle in which an offer is open is the one in which bus.cycle equals L - 1. An
offer still open then is withdrawn: tx_valid[p] is low in the cycle with bus.cycle = L,
and csr.tx_refuse[p] pulses in that cycle. A refused or withdrawn broadcast is dropped
and never offered again, and the next broadcast is a new one with a new launch cycle.

An offer is made only if L - bus.cycle (modulo 2^16) is 1 to 63 in the cycle tx_valid
would rise. With a snapshot of the grant cycle this always holds, because the lead is at
least 16. Otherwise (a snapshot more than 8 cycles old) the broadcast is built and
counted in tx_sent but not offered, and every enabled port counts a refusal in that
cycle. The lock is then released once the build is done and the bus has reached or passed
L, by the rule above.

For example, the counter takes its snapshot in the cycle before grant rises, so
snap_cycle is the bus cycle of g - 1. With lead = 16, L is then the bus cycle of g + 15,
the offer is open from g + 7 to g + 14 and a link has 8 cycles to answer. A commit at
g + 14 still launches at L.

Reset
~~~~~

Reset closes every offer without a pulse on csr.tx_commit or csr.tx_refuse, drops the
lock request, any pending grid event and any due full-seconds message, and sets the
sequence back to 0.
