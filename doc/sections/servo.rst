Servo
-----

The servo takes one message at a time from the merge queue and carries it through the
phase detector, the outlier gate, the selector's bookkeeping and, for the current
source, the loop filter. A message is finished within 64 cycles, plus the wait for the
counter to take a frequency word during a launch lock. Everything that changes the loop
state as a whole (a selection commit, a build-out, a step, a mode change) is done between
two messages, at a message boundary, so all such changes have one order.

Phase error
~~~~~~~~~~~

For a time message from port p, with raw offsets in units of 2^-16 ns:

* M = (sec_low·10^9 + ns)·2^16, the master's time modulo 16 s from the payload;
* D = the port's programmed path delay (16.16);
* A = (stamp.sec mod 16)·10^9·2^16 + stamp.ns·2^16 + stamp.frac16, the arrival
  timestamp modulo 16 s;
* e = wrap(M + D - A), the phase error, positive when the master is ahead of us;
* e_pbo = wrap(e - PBO16), unsaturated, used for steps;
* u = e_pbo saturated to [-2^47, 2^47 - 1] raw, the loop input.

The phase detector answers exactly 8 cycles after req_valid (resp_valid is high in the
eighth cycle after the request). Its inputs are taken on the request cycle. Every sum
runs as a 25-bit low and a high segment with a registered carry. Because one second is
1,953,125 · 2^25 raw units, (sec mod 16)·10^9 and the ±16 s wrap touch only the high
segment.

Message handling
~~~~~~~~~~~~~~~~

1. A message whose epoch differs from the bus epoch is dropped and counted
   (epoch_drop), with no other effect.
2. A message from a port whose selector state is DISABLED is dropped with no effect.
3. A full-seconds message is used only when it comes from the current source while the
   mode is ACQUIRE or TRACK, for the seconds check below. It never reaches the gate or
   the selector.
4. A time message is sampled by the port's tracker (gate SAMPLE with e), and the
   selector is told the port, whether the sample was live, and the message's quality
   and master identity. The update is dropped if the port has become DISABLED while the
   message was in the servo.
5. If the port is the current source and the mode is ACQUIRE or TRACK:

   * a real step found by the tracker is handled at once: if floor(|e_pbo| / 2^16)
     exceeds the step threshold, a step of e_pbo is requested at the boundary right after
     this message, ahead of every other boundary action (see Steps), otherwise the loop
     slews. Either way the mode becomes ACQUIRE. The sample does not reach the loop. From
     TRACK this is handled as a lock loss: the lock_lost event pulses, the holdover
     memory is cleared and the gain set is switched to acquisition without a bump
     (LOOP_SWITCH).
   * an accepted sample updates the loop with u and the gains of the current mode, and
     the new frequency word is handed to the counter. The lock detector then takes the
     sample (see Lock and unlock below), and a mode change it decides is a LOOP_SWITCH
     to the new gain set right after the update, which leaves the integrator as it is
     and applies the new gains to the last input (see Loop filter). In TRACK, the
     integrator after the update is also a holdover sample (sample_valid), except on the
     update that loses the lock, where the memory is cleared instead. Every loop
     response, of any operation, has its word handed to the counter, in the order of the
     responses. The switch is requested in the cycle after the update's response, while
     the counter takes the update's word, and its own word follows once that transfer is
     done.
   * a rejected sample is counted (outlier) and changes nothing else.

Lock and unlock
~~~~~~~~~~~~~~~

In ACQUIRE the lock detector looks at the accepted samples of the current source in
blocks of n = max(LOCK_COUNT, 1). A sample with |u| below LOCK_THR joins the block,
adding one to its count and u to its sum S. A sample with |u| at or above LOCK_THR
empties the block and clears the pass flag. When the block holds n samples it ends, and
it passes when 16·|S| ≤ n·LOCK_THR, that is, when the mean of its u is within
LOCK_THR / 16. If the previous block passed too, the mode moves to TRACK. Otherwise the
pass flag takes this block's result and an empty block begins. So the earliest lock is
on the 2n-th sample of ACQUIRE. LOCK_THR and LOCK_COUNT are read with each sample, so
after a write a block ends on the first sample whose count reaches the new n, and it is
judged with the LOCK_THR of that sample.

We test the mean because the switch to the tracking gains keeps the integrator and
drops the part of the frequency that the acquisition gain's proportional term carries
(see Loop filter). While the loop still pulls in a frequency offset, u keeps one sign
and that part is a real frequency, which the narrow tracking loop would then have to
integrate again. The sum S is also the integrator's movement over the block divided by
Ki, so a passing block says that the loop has stopped pulling in. The second block rules
out the rising start of a pull-in from a small offset, whose first block can pass by its
jitter alone. In a steady lock the mean only holds the lock back by a block or two.
With the acceptance setting (32,768 updates per second, a master at +40 ppm, the
recommended gains and the reset LOCK_THR and LOCK_COUNT) the lock comes 144 updates
after the first selection, once the pull-in is over (make test, top/lock_during_pullin).

In TRACK, |u| above UNLOCK_THR adds one to a run and anything else clears it, and a run
of UNLOCK_COUNT (0 counts as 1) moves the mode to ACQUIRE (lock lost). The block, its
pass flag and the run are cleared on every mode change, so a switchover in ACQUIRE or
TRACK keeps them.

Message boundary actions
~~~~~~~~~~~~~~~~~~~~~~~~

At each boundary the servo takes the first of these that applies, finishes it, and
then looks again before taking the next message.

0. A step found by the previous message (real step, seconds check), then one queued
   GATE_RESTART per port whose window_clear pulsed (lowest port first). A window_clear
   that arrives while the servo is busy is held and never lost.
1. A pending software step: the step is requested, and after the new epoch is on the
   bus the full PBO is reduced by the whole step and every tracker median, anchor and
   offset mean is adjusted by the step modulo 16 s (fraction truncated to 16 bits). sw_step_busy is
   high from the cycle after the step_req pulse until the adjustment is done. A
   step_req while busy is ignored.
2. A pending PBO clear: PBO becomes zero.
3. servo_enable low while the mode is not FREE_RUN: the selection is dropped (the
   selected port returns to STANDBY), the integrator is loaded with
   (free_freq - F_nom)·2^32 (saturated to the signed 64-bit range), the resulting word is
   handed to the counter and the mode becomes FREE_RUN. Leaving TRACK or HOLDOVER this
   way also clears the holdover memory.
4. The current source has failed (the selector no longer reports it selected): if the
   selector proposes a standby, the switchover below is committed. Otherwise the mode
   becomes HOLDOVER, the holdover memory is frozen and the servo has no source. The
   failure with no proposal must be seen in two consecutive cycles, so a proposal that
   the selector raises one cycle after dropping the selection still wins. No message is
   taken while a failure is seen, including the first of those two cycles.
5. A proposal while servo_enable is high, committed as follows, and in every case the
   selector is told to commit, so that both port states change in one cycle:

   * from FREE_RUN (first selection): PBO = 0, the integrator is loaded with
     (free_freq - F_nom)·2^32, and if |o_B| exceeds the step threshold a step of o_B is
     requested. The mode becomes ACQUIRE.
   * from HOLDOVER: PBO = PBO + wrap(o_B - PBO16), so PBO16 equals o_B. The holdover
     memory is cleared and the integrator carries on from where holdover left it. The
     mode becomes ACQUIRE.
   * in ACQUIRE or TRACK (a failover or a revertive switch from A to B):
     PBO = PBO + wrap(o_B - o_A). The mode is unchanged.

   Here o_A and o_B are the offset means of the old and the new port's trackers (see
   Outlier gate). They take only the samples that the gate accepts, in warm-up too, so
   delayed messages stay out of a build-out, and they average the arrival jitter over up
   to 32 samples. A port proposed after few samples gives a build-out as noisy as
   those few samples, so a larger QUALIFY gives a quieter build-out.

   sel.commit is raised in the cycle in which the servo reads the proposal, so the commit
   always names the port that was read. The servo acts on it only if the selector reports
   that port as selected in the next cycle. A commit that was not taken (the proposed port
   failed or was disabled in the commit's cycle) changes nothing in the servo, which then
   looks at the boundary again.

6. In FREE_RUN, a free-run word that differs from the last one loaded is loaded into the
   integrator as in 3 and handed to the counter.
7. In HOLDOVER, each new holdover estimate is loaded into the integrator and the
   resulting word handed to the counter.

Offset means are read through mean_port. The gate returns the offset mean of mean_port
one cycle later, and the servo reads it only while no gate request is outstanding.

Steps
~~~~~

The servo is the only source of steps and requests at most one at a time. After a step
is taken by the counter the servo takes no message until the counter announces the new
epoch; it then adjusts every tracker by the step reduced modulo 16 s (GATE_ADJUST),
except for a seconds step, whose reduction is zero. Messages of the old epoch still in
the queue are dropped. A servo step (first selection or real step) leaves PBO as it is;
a software step reduces the full PBO by the whole step, so the output keeps the step and
the loop keeps its lock. A step of more than 8 s therefore survives the seconds check.

Seconds check
~~~~~~~~~~~~~

For a full-seconds message from the current source carrying seconds S_c, the servo forms
its estimate of the master's launch time from the full arrival timestamp T_a:
E = T_a - D + PBO + wrap(o_p - PBO16), with o_p the port's offset mean. With S_e the
whole seconds of E, the difference S_c - S_e is reduced modulo 2^48 into
[-2^47, 2^47 - 1], because both are times of day modulo 2^48 s, and the mismatch is
k = floor((S_c - S_e + 8) / 16) of the reduced difference. So a master at 0.3 s and our
time at 2^48 - 37.25 s with PBO at +37.25 s give k = 0. k = 0 clears the pending mismatch. A nonzero k equal to
the pending one requests a step of 16·k seconds and clears the pending mismatch; any
other nonzero k becomes the pending one. A seconds step is sec = 16·k (modulo 2^48),
ns = 0, frac = 0, and leaves e, the medians, the offset means and PBO unchanged. PBO seconds wrap modulo
2^49. A servo step of an offset x is normalized as sec = floor(x / 10^9·2^16) (-8 to 7),
the ns and 16 fraction bits below it, and the fraction padded with 24 zero bits.

Cycle budget
~~~~~~~~~~~~

A message is timed from its queue handshake (cycle 0) to the cycle in which the servo is
back at the boundary and could take the next message. Cycles in which a frequency word
waits for freq_ready are not counted. The worst case is an accepted sample from the
current source that changes the lock, because it needs an update and a switch. To fit it
in 64 cycles we overlap what does not depend on the previous step: a time message that
passes the epoch and port checks goes to the phase detector from the handshake, the
update is requested with the gate's response, and the switch is requested in the cycle
after the update's response, in parallel with the word transfer.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
     - done in cycle
   * - handshake to the phase detector request
     - 1
     - 1
   * - phase detector
     - 8
     - 9
   * - gate request
     - 1
     - 10
   * - outlier gate SAMPLE
     - 11
     - 21
   * - update request
     - 1
     - 22
   * - LOOP_UPDATE
     - 13
     - 35
   * - switch request, update word to the counter
     - 1
     - 36
   * - LOOP_SWITCH
     - 13
     - 49
   * - switch word to the counter
     - 1
     - 50
   * - return to the boundary
     - 1
     - 51

The total is 25 cycles plus the loop filter's update and switch latencies (see Loop
filter, Latency): 25 + 13 + 13 = 51 cycles, 13 below the budget. The other messages take
less:

.. list-table::
   :header-rows: 1

   * - message
     - cycles
   * - old epoch or DISABLED port
     - 2
   * - time message not from the source, or rejected
     - 22
   * - full-seconds message from the source
     - 22
   * - accepted source sample, no lock change
     - 37
   * - real step in TRACK (with the switch to the acquisition gains)
     - 40

The servo checker asserts the budget on every message (a_message_budget in
dnd_servo_chk). It is bound in the servo's unit testbench (dv/unit/servo, run by make
test), whose loop filter answers with the latencies above, so the 51-cycle message is
exercised by every lock change. A boundary step adds
17 cycles of normalization, the step handshake, the bus latency and 15 cycles of GATE_ADJUST. A
build-out takes 21 cycles, the first of which checks that the selector took the commit.

Quality
~~~~~~~

The quality sent in our own broadcasts follows the mode. q is taken from each time
message of the current source that the servo handles in ACQUIRE or TRACK (15 after
reset), so after a selection it changes with the new source's first message, and in
HOLDOVER it keeps the last source's value:

.. list-table::
   :header-rows: 1

   * - mode
     - quality
   * - FREE_RUN
     - 15
   * - ACQUIRE
     - min(q + 3, 14)
   * - TRACK
     - min(q + 1, 14)
   * - HOLDOVER, ring full (32 blocks)
     - min(q + 2, 14)
   * - HOLDOVER, 2 to 31 blocks
     - min(q + 4, 14)
   * - HOLDOVER, fewer than 2 blocks
     - 14
