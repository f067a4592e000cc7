Formal proofs
-------------

The four required properties are proved with SymbiYosys on the shipped RTL, at two
ports and narrowed widths. A
harness in formal/<job>/<job>_harness.sv instantiates the units with narrowed
parameters, drives their inputs freely under the interface rules and holds the
assertions. The RTL is read as it ships, and only parameters differ. The tasks of a job
are listed in formal/<job>/<job>.sby. Every proof task must end in an unbounded proof,
and the cover task must reach every cover of the harness, so a harness whose
assumptions rule out the behaviour cannot pass.

``make formal`` runs every task of every job through formal/run_formal.py into
build/formal/, two at a time (FORMAL_JOBS), and prints one line per job with the
verdict, the engine, the kind and depth of each proof, the covers reached and the run
time summed over the tasks. It fails on any job with a task that is not proved, that
times out or whose covers are not all reached. A task is given 900 s.

.. list-table::
   :header-rows: 1

   * - job
     - units
     - property
     - engine
     - result
   * - counter
     - dnd_time_counter
     - the time never runs backward except by a commanded step
     - smtbmc bitwuzla
     - k-induction, depth 12
   * - regen
     - dnd_regenerator, dnd_time_counter and the launch lock between them
     - each committed broadcast carries the time of its launch cycle
     - smtbmc bitwuzla
     - k-induction, depth 8, in two tasks (lock and prove)
   * - select
     - dnd_source_select (NUM_PORTS = 2)
     - at most one port is SELECTED
     - smtbmc yices
     - k-induction, depth 2
   * - merge
     - two dnd_ingress_port (WINDOW = 8) and dnd_merge_queue (NUM_PORTS = 2,
       FIFO_DEPTH = 2, STAMP_W = 7)
     - an accepted message leaves within 43 cycles, exactly once, in acceptance order,
       with its own port and contents, and nothing leaves an empty queue
     - smtbmc bitwuzla
     - k-induction, depth 12 (progress) and 4 (prove)

The run times are listed under Results below. The egress scheduler's four jobs
(egress_gate, egress_grant, egress_progress and egress_swap) run in the same ``make
formal`` and are described in doc/egress/formal.rst.

Inputs and assumptions
~~~~~~~~~~~~~~~~~~~~~~

Both harnesses hold rst in the first cycle and leave it free afterwards, so a reset in
mid-run is part of the proof. The frequency word is free within F_nom ± CLAMP_MAX (the
largest clamp of the loop filter), a step is free with its nanoseconds below the
rollover, and each of them keeps valid high and its data stable while ready is low.
Both harnesses take these rules from formal/counter_ctl_rules.sv, with the nanosecond
limit as a parameter (the rollover of 16 in the counter job, 10^9 in the regen job).
The lock request of the counter job is free. In the regen job the grid event, the
regenerator settings (regen_cfg and own_quality) and the answers tx_commit and
tx_refuse of each port are free in every cycle.

.. list-table::
   :header-rows: 1

   * - parameter
     - shipped
     - counter job
     - regen job
   * - dnd_time_counter NS_ROLLOVER
     - 10^9
     - 16
     - 10^9
   * - dnd_time_counter SEC_COUNT_W
     - 48
     - 8
     - 8
   * - dnd_regenerator NUM_PORTS
     - 8
     - none
     - 2
   * - dnd_regenerator LEAD_MIN, LEAD_MAX
     - 16, 64
     - none
     - 10, 12

The narrowed counter keeps its segment structure. Its seconds are still split into a
low and a high segment with a carry between them, and a rollover of 16 lets a proof
trace carry into the seconds every few cycles. The narrowed lead range still has both
ends of the clamp in use and an offer window of two cycles or more. Steps reach any
time within a few cycles of reset, so the nanosecond rollover and the seconds wrap are
within reach of both jobs.

Time counter
~~~~~~~~~~~~

The counter job asserts, in every cycle out of reset:

* while bus.valid was high in the previous cycle and bus.step_valid is low, bus.now is
  not below the previous bus.now, except when the seconds wrap from 2^SEC_COUNT_W - 1
  to 0;
* bus.step_valid is high exactly when a step was accepted on the handshake six cycles
  earlier, and bus.step is that step;
* bus.now.ns is below the rollover while bus.valid is high.

The cover is a step reaching the bus. In simulation the assertions a_monotonic,
a_step_commanded and a_ns_range of dv/checkers/dnd_time_counter_chk.sv hold the same
properties. a_step_commanded checks that every step on the bus was accepted six cycles
earlier, which is the direction the property needs, and a_monotonic allows the same
wrap from 2^48 - 1 s to 0, which time_counter/seconds_wrap and top/time_wrap reach.

Regenerator
~~~~~~~~~~~

The regen harness records the payload and the launch cycle of every offer that a port
commits. In the cycle whose bus.cycle equals that launch cycle it asserts that the bus
is valid and that the payload matches bus.now. A time message must carry bus.now.ns and
bus.now.sec[3:0], and a full-seconds message must carry bus.now.sec. The full-seconds
comparison is made on the low SEC_COUNT_W bits, because the counter of the proof wraps
its seconds there while the regenerator computes 48 bits. The covers are a committed
time message and a committed full-seconds message, each reaching its launch cycle.

The property alone is not inductive at a useful depth, because the multiplication of
the lead by the snapshot word meets the repeated addition in the counter only at the
launch cycle, up to LEAD_MAX cycles after the grant. The harness therefore adds
lemmas, each an assertion like the property, in two groups.

The lock group is proved by the task lock on its own:

* while grant is high, the bus is valid without a step, bus.freq equals snap_freq, the
  bus is 1 to LEAD_MAX + 1 cycles past snap_cycle, and bus.now equals snap_time
  advanced by (bus.cycle - snap_cycle)·snap_freq;
* the nanoseconds of the bus and of the snapshot are below 10^9;
* the lock state of the regenerator agrees with lock.req and lock.grant, its lead is
  in the clamp range, and while the lock is held the launch cycle is LEAD_MIN to
  LEAD_MAX cycles after snap_cycle.

The task prove takes the lock group as assumptions and proves the build group with the
property:

* the build pipeline holds at most one broadcast, runs only under the lock, and holds
  lead·snap_freq from its third stage until the next grant;
* an offer is open only under the lock with no build running, and it closes in the
  cycle before its launch cycle;
* every open offer and every committed one carries snap_time advanced by that product.

The lock task does not use the build group, so the split is not circular. The cover
task also takes the lock group as assumptions.

The lemmas on the lock state and the build read registers of dnd_regenerator by their
hierarchical names (lock_state_q, req_q, stage_q, lead_q, part0_q, mid_q and
prod_hi_q), so a rename there breaks the harness build and fails ``make formal``.

In simulation the property is the assertion launch_time of dv/checkers/
dnd_regenerator_chk.sv, bound to every regenerator of the unit and top-level tests.

Source selector
~~~~~~~~~~~~~~~

Updates, ticks, babbling flags, the port and selector configuration, commit and
deselect are free inputs. The only assumptions are reset in the first cycle and that an
update names a port that exists and is not DISABLED. The job asserts that at most one
port is SELECTED in every cycle, the same rule as one_selected in
dv/checkers/dnd_source_select_chk.sv. Its cover is a taken commit that moves the
selection from one port to the other.

Merge queue
~~~~~~~~~~~

A free choice tags one message as it is accepted by one of the two ingress ports. The
job asserts that the tagged message leaves exactly once, after every message accepted
ahead of it, with its own port and contents, and that nothing leaves an empty queue. In
simulation the same rules are a_in_order and a_conserved of
dv/checkers/dnd_merge_queue_chk.sv. The cover is a full FIFO while the tagged message
waits, followed by the tagged message leaving.

The order rule of the queue holds only while no message waits 2^(STAMP_W-1) cycles or
more (64 cycles here). The progress task proves that every accepted message leaves the
queue at most 43 cycles after the cycle of its enqueue, provided the servo behaves as
the servo section allows, and the prove task takes this bound as its assumption. The
prove task leaves out.ready free, so its result holds for any servo that keeps to the
bound.

The servo takes one message at a time and is back at the message boundary within 64
cycles of the handshake (Cycle budget in the servo section), so a presented message
waits at most that long for out.ready. The harness scales this rule down with the
queue and assumes only that a message on out.valid is taken by its fourth cycle there
(SERVICE = 4). Note that the servo's 64 cycles leave out the cycles a frequency word
waits for freq_ready and the boundary actions, so the rule, and with it the bound, does
not cover those waits. Arrivals in the progress task go straight into the queue with
valid free on every port, which covers every pattern the ingress ports can offer, and
their contents are left out.

The bound comes from a lemma that the progress task proves with it. A message alone in
the queue leaves within 11 cycles: 6 until it is presented, 2 more when the other FIFO
is refilled from empty just then, and up to 3 cycles waiting for the servo. Every
message ahead of it adds at most GAP = 8 cycles, the longest time between two
departures while an older message waits. The next load can lag a departure by 4 cycles
when a FIFO has just been refilled from empty, and the servo may then hold the message
for 4 cycles. The lemma therefore asserts, for every queued message, that its age plus
8 times the number of messages ahead of it is at most 43. At most 4 messages can be
ahead, and 11 + 4 · 8 = 43.

The harness holds lemmas on the queue's registers (FIFO pointers and counts, stamps by
position, the arbiter's snapshot registers and the output register), proved with the
property, because the property alone is not inductive. They read those registers by
hierarchical name, so a rename breaks the harness build and fails ``make formal``.
The wait task runs with the progress task's inputs and rules. It covers a message taken
in the last cycle the servo may hold it while every FIFO is full, so the servo rule
does not rule out a stall, and it reaches the tag cover as well.

The harness takes the port count as a parameter. At four ports the cover was reached,
but the induction did not finish within the job's 10-minute limit, so the job runs at
two ports. Two more runs of the prove task at four ports (STAMP_W = 6, depth 4, with the
order rule's own 31-cycle condition as the assumption) were made outside ``make
formal``, one with yices and one with boolector. Each passed its base case within
seconds and then spent its 10 minutes on the last induction step without an answer. The
shipped arbiter, with halves of four ports, is checked in simulation by a_in_order.

Results
~~~~~~~

The figures below were measured by formal/run_formal.py, the script that ``make
formal`` calls, with one task at a time (--jobs 1) on a machine shared with other work.
The whole run of these four jobs took about 7 minutes of wall clock.

.. list-table::
   :header-rows: 1

   * - job
     - task
     - result
     - run time
   * - counter
     - prove
     - proved, k-induction at depth 12
     - 21 s
   * - counter
     - cover
     - 1 of 1 covers reached
     - under 1 s
   * - regen
     - lock
     - proved, k-induction at depth 8
     - 45 s
   * - regen
     - prove
     - proved, k-induction at depth 8
     - 33 s
   * - regen
     - cover
     - 2 of 2 covers reached
     - 89 s
   * - select
     - prove
     - proved, k-induction at depth 2
     - under 1 s
   * - select
     - cover
     - 1 of 1 covers reached
     - 3 s
   * - merge
     - progress
     - proved, k-induction at depth 12
     - 172 s
   * - merge
     - prove
     - proved, k-induction at depth 4
     - 49 s
   * - merge
     - cover
     - 1 of 1 covers reached
     - 7 s
   * - merge
     - wait
     - 2 of 2 covers reached
     - 2 s

As a check that the regen job can fail, the prove task was also run on a copy of the
regenerator whose nanoseconds were one too high, and it ended without a proof.
