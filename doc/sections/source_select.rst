Source selector
---------------

The selector keeps one state machine per port and decides which port the servo follows.
It sees every time message the servo handles (as an update with its port, whether the
tracker found it live, and the quality and master identity it carried), the
update-interval tick, the ingress babbling flags and the port enables. It proposes a
port, and the servo commits the proposal at its next message boundary. The selector
never changes the selection on its own, except that a selected port that fails or is
disabled stops being selected at once.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - sel.upd_valid, upd_port, upd_live, upd_quality, upd_identity
     - in
     - one update per time message of a port that is not DISABLED (one-cycle pulse)
   * - sel.commit
     - in
     - the servo takes the proposal shown in the same cycle (one-cycle pulse)
   * - sel.deselect
     - in
     - the SELECTED port returns to STANDBY (one-cycle pulse)
   * - sel.babbling[p]
     - in
     - level from ingress port p
   * - ticks.upd_tick
     - in
     - one-cycle pulse per update interval
   * - sel.prop_valid, prop_port
     - out
     - proposed port, always a STANDBY port
   * - sel.sel_valid, sel_port
     - out
     - the SELECTED port
   * - sel.state[p], quality[p]
     - out
     - port state and the last quality received on port p
   * - sel.window_clear[p]
     - out
     - high in the first cycle of every stay in QUALIFYING
   * - csr.port_failed[p]
     - out
     - high in the one cycle port p is FAILED

All outputs are registers or decoded from registers. An input seen in cycle t changes
the states in cycle t + 1. After reset every port is DISABLED, every count is zero, every
quality reads 15 and no port is proposed or selected.

Port states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - next state and its trigger (seen in cycle t, new state in t + 1)
   * - DISABLED
     - QUALIFYING when port_cfg[p].enable is high
   * - QUALIFYING
     - STANDBY on the qualify_count-th consecutive live update (a qualify_count of 0
       counts as 1)
   * - STANDBY
     - SELECTED on a commit that names the port
   * - SELECTED
     - STANDBY on sel.deselect, or on a commit that names another port
   * - FAILED
     - HOLD_OFF in the next cycle, always
   * - HOLD_OFF
     - QUALIFYING once the hold-off time has run

In QUALIFYING, STANDBY and SELECTED the port goes to FAILED in the cycle after any of
these faults:

* loss, as defined below;
* sel.babbling[p] high;
* an update with a quality worse than sel_cfg.accept_quality (upd_quality >
  accept_quality);
* an update whose identity differs from the identity of the previous update on the port.

In every state, enable low takes the port to DISABLED in the next cycle, ahead of
every other rule. On entering DISABLED the port forgets the identity it last saw, so the
first update after it is enabled again is never an identity change. Each update received
in any state but DISABLED records its quality in quality[p] and its identity, live or
not, and quality and identity are judged on every update, live or not. A live update
(upd_live high) counts toward qualification. An update that is not live sets the
qualification count back to zero, so the updates that qualify a port are consecutive.

Entering QUALIFYING (from DISABLED or HOLD_OFF) clears the qualification count, the
missed-interval count and the live flag, and raises window_clear[p] for one cycle. The
servo restarts the port's tracker on it, and the ingress port clears its sequence window.

Loss
~~~~

Each port in QUALIFYING, STANDBY or SELECTED has a live flag and a missed-interval count.
A live update sets the flag. On each upd_tick the flag is examined and cleared. If it was
set, or a live update for the port arrives in the tick's own cycle, the count returns to
zero. Otherwise the count goes up by one, and when it reaches sel_cfg.loss_count (0
counts as 1) the port has lost its master and fails. Loss is therefore declared on the
loss_count-th tick with no live update since the last live update, or since the port
entered QUALIFYING. The interval cut short by entering QUALIFYING counts as a full one.
A message that the tracker rejects and takes as the anchor of a new run is not live (see
Outlier gate), in warm-up too, so loss_count such messages in a row, for instance a burst
of delayed messages with different delays, fail the port.

For example, with loss_count = 3, a port whose last live update arrives between ticks 10
and 11 misses the intervals ending at ticks 12, 13 and 14, fails on tick 14 and is FAILED
in the cycle after it. One live update up to and including the cycle of tick 14 keeps it.

Hold-off
~~~~~~~~

FAILED lasts exactly one cycle, so port_failed[p] pulses once per failure. In HOLD_OFF the
hold-off count starts at zero and goes up by one on every upd_tick. The port moves to
QUALIFYING on the tick that brings the count to sel_cfg.hold_off, or in the cycle after
it entered HOLD_OFF when hold_off is 0. Babbling, an update with unacceptable quality or
an identity change seen in HOLD_OFF sets the count back to zero and takes precedence over
a tick in the same cycle. Such a fault does not pass through FAILED again, so a port
whose babbling lasts a long time fails once and then waits out the hold-off time after
the babbling ends. Loss is not judged in HOLD_OFF, and FAILED ignores every fault.

Ranking
~~~~~~~

Ports rank by the key {quality[p], port_cfg[p].priority_level, p}, compared as one
unsigned number, lower being better. A better quality always wins, a lower
priority_level breaks a tie in quality, and the lower port number breaks a tie in both.
Two ports never rank equal.

A STANDBY port C beats the SELECTED port S with hysteresis h = sel_cfg.hysteresis when
{quality[C] + h, priority_level[C], C} is lower than {quality[S], priority_level[S], S},
with the sum taken in five bits. With h = 0 any better-ranked port beats S. With h = 1, a
port one quality step better beats S only when its priority_level is also lower (or
equal with a lower port number), and a port two or more steps better always does.

Proposals
~~~~~~~~~

The proposal is formed from the states of cycle t and shown in cycle t + 1:

* with no port SELECTED, the best STANDBY port;
* with a port SELECTED and sel_cfg.revertive high, the best restore-eligible port;
* otherwise nothing.

prop_valid is shown only while the proposed port is still STANDBY and the selection is
still the one the proposal was formed against. A proposal therefore always names a
STANDBY port, and it disappears in the same cycle its port leaves STANDBY. When the
SELECTED port fails in cycle t (FAILED in t + 1), the best STANDBY port is proposed in
cycle t + 2. In non-revertive mode a selection moves only when the SELECTED port fails, is
disabled or is deselected.

Wait-to-restore
~~~~~~~~~~~~~~~

In revertive mode each STANDBY port has a restore count. Every cycle the selector checks,
on the states of the previous cycle, whether the port beats the SELECTED port with
hysteresis. While it does, the count goes up by one (saturating at 65,535) on every
upd_tick. When it does not, or the SELECTED port changes, the count is cleared. The port
is restore-eligible once its count has reached sel_cfg.wait_restore and it still beats
the SELECTED port, so a recovered better port is proposed on the wait_restore-th tick
after it began to beat the selected port, three cycles after that tick. With
wait_restore = 0 it is proposed three cycles after it first beats the selected port.
Because the check lags by a cycle, a change of quality can leave a stale proposal
standing for up to three cycles.

Commit and deselect
~~~~~~~~~~~~~~~~~~~

A commit in cycle t is taken when prop_valid is high in cycle t and the proposed port
neither fails nor is disabled in cycle t. Then, in cycle t + 1, the proposed port is
SELECTED and the port that was SELECTED in cycle t (if any) is STANDBY, or FAILED or
DISABLED if it failed or was disabled in cycle t. Both changes happen in one cycle, so at
most one port is ever SELECTED. A commit that is not taken changes nothing, and the servo
sees the unchanged sel_valid and sel_port in cycle t + 1. This is how a commit that meets
a failure of the proposed port in the same cycle is resolved: the proposed port goes to
FAILED and nothing is selected by that commit.

sel.deselect in cycle t returns the SELECTED port to STANDBY in cycle t + 1 unless it
fails or is disabled in cycle t. With no SELECTED port it has no effect. A deselect and a
taken commit in the same cycle give the same result as the commit alone.

sel_valid and sel_port are decoded from the states, so they change in the same cycle as
the port states.

Port count
~~~~~~~~~~

The selector takes NUM_PORTS as a parameter (8 as shipped). The best candidate is found
by a tree of key comparisons padded to the next power of two, so any count from 2 to 8
ranks the same way, and port numbers stay PORT_W (3) bits wide on the interfaces.

Checks
~~~~~~

The bound checker (dnd_source_select_chk) asserts during every simulation that at most
one port is SELECTED (one_selected), that sel_valid and sel_port report it, that a
proposal names a STANDBY port, and that a port enters and leaves SELECTED only for the
causes above.

The formal job formal/select proves one_selected for every input sequence at
NUM_PORTS = 2. Updates, ticks, babbling flags, port and selector configuration, commit
and deselect are free inputs, with only the update rule of the table above imposed (an
update names a port that exists and is not DISABLED). Commit and deselect may come in
any cycle, which includes every sequence the servo can produce. A cover shows a
switchover, a taken commit that moves the selection from one port to the other.
