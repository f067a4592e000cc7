Formal proofs of the egress scheduler
=====================================

Four SymbiYosys jobs prove the grant and swap rules of the egress scheduler on the
shipped RTL. The selector runs at two VCs and the port engine at one port, two VCs and
LIST_DEPTH = 4, and the gate rule is proved on the whole top at two ports as well. The
widths of dnd_egress_pkg are not parameters, so the jobs keep them, and the swap job
narrows the range of the times instead, as described under Bank swaps. The jobs run in
``make formal`` beside the Dornoch-DPLL jobs of doc/sections/formal.rst, through the same
runner and under the same rules. Every proof task must end in an unbounded proof, and the
cover task must reach every cover of its harness. Each job has a harness in
formal/<job>/<job>_harness.sv that instantiates one unit, drives its inputs and holds the
assertions, which are immediate assertions over the unit's outputs and harness state. The
gate job has a second harness for the top. Every harness holds reset in the first cycle
and leaves it free afterwards, so a reset in mid-run is part of each proof.

.. list-table::
   :header-rows: 1

   * - job
     - unit
     - property
     - engine
     - result
   * - egress_gate
     - dnd_egress_selector (NUM_VCS = 2), and dnd_egress_top (NUM_PORTS = 2, NUM_VCS = 2,
       LIST_DEPTH = 4)
     - no grant of a VC whose gate is closed in the grant cycle
     - smtbmc yices
     - k-induction, depth 2 (selector) and 1 (top)
   * - egress_grant
     - dnd_egress_selector (NUM_VCS = 2)
     - at most one grant or drop per cycle, and a grant only while link_ready is high
     - smtbmc yices
     - k-induction, depth 2
   * - egress_progress
     - dnd_egress_selector (NUM_VCS = 2)
     - the eligible top-ranked VC goes in the first cycle it can, and nothing else goes
     - smtbmc bitwuzla
     - k-induction, depth 6
   * - egress_swap
     - dnd_egress_port (NUM_PORTS = 1, NUM_VCS = 2, LIST_DEPTH = 4)
     - each commit swaps the banks at most once, and only at a start of the pending grid
       at or after the change time
     - smtbmc yices
     - k-induction, depth 4, in three tasks

Grants at the outputs
~~~~~~~~~~~~~~~~~~~~~

The first three jobs drive the selector's gate and configuration interfaces from the
harness, so their results hold for any port engine and any register contents that the
stated rules allow. The selector's gate input is the port engine's gate register, and
dnd_egress_top forms gate_mask and grant_valid of a port by gating that register and the
selector's grant with the synchronized reset.

The gate job leaves every input free in every cycle, neighbour faults included. It
asserts that a grant (grant_valid high, grant_drop low) names a VC below NUM_VCS whose
gate is open in the same cycle. Its cover is a grant under the fit check in the last cycle
its VC's gate is open.

Its tasks top and top_cover assert the same rule at the outputs of dnd_egress_top, with
two ports, two VCs and LIST_DEPTH = 4, the register files read from their simulation
models and every input but rst_n free. For each port, a grant names a
VC below NUM_VCS whose bit of gate_mask is high in that cycle, and link_ready of the port
is high. The rule holds in every state of the top, so k-induction at depth 1 proves it.
The cover is a grant at port 0 after the reset, reached at step 6.

The grant job also leaves every input free. It asserts that a grant comes only while
link_ready is high, that grant_drop is high only with grant_valid, and that grant_vc lies
below NUM_VCS. The selector's output carries one grant or drop by construction, so the job
asserts the rule where a second event could show, at the counters. The events that the
selector sends to GRANTS_v and DROPS in each cycle (cfg.granted, one bit per VC, and
cfg.drop) must be the grant or drop of the cycle before, and nothing else. Its covers are a
drop while link_ready is low and one VC granted in two cycles in a row.

Progress
~~~~~~~~

The progress harness ranks the VCs from the Frame selection section of
doc/egress/interface.rst, one cycle ahead like the selector, and compares the selector's
grant or drop with its winner. For a grant or drop in cycle g the ranking takes the
heads, gates and enables of cycle g - 1. The frame of a VC is its head in g, which is the
second frame if the VC was taken in g - 1.

* A VC contends for a drop when drop_en is high, its frame is valid and has been in place
  as head or second frame since g - 4 or earlier at one link rate, and the frame's
  duration plus 64 ns, 32 ns and one run unit exceeds the VC's longest run in ns, with the
  longest run neither 0 nor 255.
* A VC contends for a grant when grant_en is high, its gate is open, its frame is valid
  and fits, and fewer than four frames will be in flight in g. A frame fits when fit_en of
  g - 2 is low, or when its duration plus 64 ns is at most its window of g - 2. The
  duration is the frame's own if the frame has been in place since g - 4 at one rate, and
  that of a 256-byte frame otherwise.
* The winner has the highest VC_PRIORITY, and among equal priorities it is the first VC
  after the one taken last, counting a take in g - 1. A winner due for a drop goes as a
  drop.

The winner goes in g if its head is still valid and link_rate has not changed in g - 1
or g. A grant also needs grant_en, an open gate, link_ready and fewer than four frames in
flight in g, and a drop needs drop_en. Durations are exact, in units of 1/256 ns, as the
frame length times the BYTE_TIME that link_rate selects plus OVERHEAD. A change of
link_rate makes every frame count as first seen in that cycle.

The job asserts two things in every settled cycle. When the winner can go, the selector
grants or drops exactly that VC, and whatever the selector grants or drops is the winner
and could go. A VC that is eligible and ranked first is therefore granted in the first
cycle of link_ready after the cycle in which it ranks first. A VC that becomes eligible
in cycle t ranks in t and goes in t + 1 if the link is ready then, which is within the
two cycles of the specification's target.

A cycle is settled when all of these hold:

* six or more cycles have passed since reset;
* BYTE_TIME and OVERHEAD have not changed in g - 4 to g, because a write applies from the
  fifth cycle after its bvalid;
* VC_PRIORITY has not changed in g - 1 or g, because a write applies from the second
  cycle;
* the longest runs and the run unit have not changed in g - 3 to g.

The specification holds drops in the four cycles after a swap or a resumption, while the
selector's drop limits move to the new longest runs. The port engine does that by holding
drop_en low, but the job leaves drop_en free, so it claims nothing in the four cycles
after a change of the longest runs or the run unit. It also claims nothing in the first
six cycles after a reset, where the specification does not say how a frame seen across
the reset counts. These register changes read as the harness sees
them at the selector, where a write shows in the cycle its bvalid rises.

The queues follow the specification's rules in the harness. Frame lengths are 1 to 256
bytes, a head stays with its length until it is taken, the second frame keeps its length
while it waits and becomes the head when the head is taken, and there is no second frame
without a head. This leaves out the neighbour faults of a head that falls or changes its
length, for which the specification lets the selector use old lengths. The gate and grant
jobs keep those faults in. link_ready, link_done, link_rate, the gates, enables, windows,
longest runs and all settings are free in every cycle.

The harness counts frames in flight and the VC taken last on its own, and asserts that
the selector's count (u_inflight.count_q) and round-robin pointer (last_q) agree, because
the property alone is not inductive.

A frame's own duration comes from its length and byte time in cycle g - 4, which in a
settled cycle are those of every cycle up to g. The selector registers the lengths and
the byte time of the link rate (head_len_q and next_len_q of each g_vc[v].u_duration,
and byte_time_q) and multiplies them a cycle later. The harness asserts in every cycle
after one outside reset that these registers hold, from the cycle before, the length of
the frame that heads the VC once that cycle's take is done, the length of the second
frame and the byte time that link_rate selected. It forms these from its own inputs and
its record of the takes. It then multiplies the same registers, so that the
solver shares the selector's multiplier instead of proving two multipliers equal. The
duration, the rounding, the fit and drop comparisons and the ranking that follow are the
harness's own. A rename of any of these registers breaks the harness build and so fails
``make formal``. With yices the induction step at depth 6 had not finished after 15
minutes, when the run was stopped, and bitwuzla proves the job in about half a minute.

The covers are a grant whose own duration plus 64 ns equals its window, a grant at the end
of its window, and a drop in a settled cycle.

Bank swaps
~~~~~~~~~~

The swap job drives the port engine's interfaces from the harness. Samples arrive as
the time front end gives them, with the nanoseconds in stage 2 and the jump flag and
seconds comparison of the same sample one cycle later. A sample is a jump unless it and the
sample before are valid and it is 0 to 7 ns later. The list RAM grants every read at once
and returns free data a cycle later, and the bank facts and longest runs from the commit
unit are free in every cycle. The remainder unit is behavioural, with a free wait for each
ack and each result. The anchor withdraws a request that a jump overtakes before its ack,
and a request acked in the cycle of the jump is collected and dropped.

The job asserts, at the engine's swap decision in stage 3:

* the port has a pending change;
* the sample and the one before it are ordinary;
* the sample is 0 to 7 ns past a start G of the pending grid (nanoseconds congruent to P
  modulo C), and the sample before is not;
* G is at or after the change time, where the seconds of G are those of the sample, less
  one when the sample's nanoseconds are below those of G.

It also asserts that RUN_BANK changes exactly in the cycle after a swap decision and that
the pending change has ended by then. A pending change begins only with pending_start,
which comes once per commit, so each commit swaps the banks at most once.

The harness needs grid positions, which are the time less the phase modulo C, and a
free modulus on 30-bit times is beyond what the solver does in reasonable time. We
therefore keep every time near a known multiple of C.

* Both banks run on C = 1,000 ns, and each bank's phase is free below C. This leaves out
  every other cycle time, among them C = 10^9 with its skipped first crossing.
* Every sample lies in a stretch of 2,048 ns that begins START·C ns into the second. The
  sample's place in the stretch is free in every cycle, so ordinary motion of 0 to 7 ns,
  standing still and jumps to anywhere in the stretch, backward as well, are all included,
  and time_valid is free. Each task fixes START. Task wrap starts at 999,998,000 ns and
  crosses the end of the second 2,000 ns in, task bit29 starts at 536,870,000 ns and
  crosses 2^29 ns 912 ns in, and task start begins at 0. The engine works on differences
  of times less than C + 40 ns apart, apart from comparisons with the change time, which is
  free. The three stretches cover the end of the second and the change of bit 29 of the
  nanoseconds, but a fault tied to another time of day would not be found. With a free
  START the induction at depth 2 gave no answer in 5 minutes with yices, nor in about 2
  minutes with bitwuzla, when that run was stopped.
* Each sample's seconds are free from two below to two above the change time's seconds,
  since a step of whole seconds is ordinary motion. The engine sees the seconds only
  through the flags of the time front end, whose 48-bit arithmetic this job leaves out.
* The change time's nanoseconds are free below 10^9.
* A COMMIT write locks the edit bank's phase and the change time until the commit is
  refused, cancelled or swapped in, and the running bank's phase never changes. As in the
  register block, a swap in the cycle of the write or the cycle after belongs to the
  commit before and keeps the new commit's lock. A check takes at least four cycles, and
  a passed check raises pending_start once, never with CANCEL and never while another
  commit is pending. The commit unit itself is left out.
* The pending grid's remainder is exact. Its dividend is a time in the stretch less the
  phase, and because the stretch begins at a multiple of C the remainder is the time's
  place in the stretch less the phase, reduced modulo C by a few subtractions. The harness
  asserts at every ack that the dividend has that form. The running grid gets any
  remainder below C, so its anchors land anywhere, which the swap decision does not
  depend on.
* CTRL.ENABLE, CANCEL, SAFE_MASK, the list lengths and the run units are free.

The property alone is not inductive. The harness adds lemmas on the engine's pending
grid, proved with the property in each task. A tracked grid means a pending change, and a
pending change means a locked and passed commit. The anchor holds a dropped remainder
only while it waits for it. Every further jump restarts the anchor, as the Jumps section
of doc/egress/interface.rst says, so after a jump or a withdrawn want the anchor is idle or
waits for a remainder that it will drop, and never goes on with the sample before. The pending watch's target lies on the pending grid, with
target_hi one second above it, and the next start is ready whenever the watch is armed. The anchor's sample lies in the stretch, and its request, its sums and its
first start are on the pending grid in each state of the anchor. These lemmas read
dut.swap, dut.pending, dut.pend_on and registers of u_pend_grid, u_pend_watch and
u_pend_next_start by their hierarchical names, so a rename breaks the harness build and
fails ``make formal``.

The covers, run in the wrap stretch, are a swap and a swap whose grid start lies in the
second before the crossing sample. Both are reached at step 23.

Bound checkers
~~~~~~~~~~~~~~

In simulation the same rules are concurrent assertions of the bound checkers in
dv/egress/checkers/.

.. list-table::
   :header-rows: 1

   * - job
     - assertions
   * - egress_gate
     - a_grant_rules of dnd_egress_selector_chk, and a_grant_gate_open and
       a_grant_link_ready of dnd_egress_top_chk
   * - egress_grant
     - a_grant_rules, a_drop_rules, a_vc_range, a_granted and a_drop_event of
       dnd_egress_selector_chk
   * - egress_progress
     - a_top_goes and a_top_only of dnd_egress_selector_chk, and a_conserving and a_rank
       under steady gates and enables with 256-byte fits
   * - egress_swap
     - a_swap_pending, a_run_bank_swap, a_swap_on_grid, a_swap_change_time and
       a_swap_once of dnd_egress_port_chk

a_top_goes and a_top_only rank on the rules above. a_top_goes asserts that the winner goes
when it can, and a_top_only that nothing else goes. Both apply when no setting has changed
in the grant cycle or the four cycles before it, and no head has fallen or changed its
length for six cycles. a_swap_on_grid and a_swap_change_time compute the grid position
with a modulus of the pending bank's own C, so in simulation they hold for every cycle
time. The swap job's rule that pending_start comes once per commit is a_passed of
dnd_egress_commit_chk in simulation, which allows a pending start only while a commit is
under way and ends that commit with it.

The five egress suites of ``make test`` (egress_top, egress_port, egress_selector,
egress_regs and egress_system) bind these checkers, egress_port and egress_selector those
of their own unit only. All their runs pass with them (26, 37, 27, 35 and 1 runs).

Failing on purpose
~~~~~~~~~~~~~~~~~~

Each job was also run on copies of the RTL with one deliberate test bug each. These copies
were made in the build folder only and are not part of the project. Every job ended
without a proof, so ``make formal`` would fail on each. All but one of them failed in the
induction step, and the length register bug with a trace from reset.

.. list-table::
   :header-rows: 1

   * - job
     - deliberate test bug
     - result
   * - egress_gate
     - the selector's grant ignores the gate
     - open gate fails, in the selector and at the top
   * - egress_gate
     - gate_mask of the top shows VC 0 closed whatever its gate
     - open gate fails at the top
   * - egress_grant
     - the selector's grant ignores link_ready
     - grant only with link_ready fails
   * - egress_grant
     - a drop counts as a grant at the counters
     - counter events fail
   * - egress_progress
     - the pick after a take starts its round robin after the old pointer
     - nothing else goes fails
   * - egress_progress
     - the 256-byte fit leaves out the 64 ns margin
     - nothing else goes fails
   * - egress_progress
     - a change of link_rate no longer makes the head's need unknown
     - winner goes fails
   * - egress_progress
     - the drop limit leaves out the 32 ns lag
     - winner goes fails
   * - egress_progress
     - the head's length register ignores a take
     - length registers fail, with a trace from reset at step 4
   * - egress_swap
     - the swap ignores the change time
     - at or after the change time fails
   * - egress_swap
     - the swap leaves the change pending
     - pending change ended fails
   * - egress_swap
     - the anchor's first start is one ns late
     - anchor sums on the grid fails
   * - egress_swap
     - a remainder acked in the cycle of a jump is used instead of dropped
     - anchor restarted on a jump fails

The last bug leaves the swap property itself intact. The remainder then belongs to the
sample before the jump, which the anchor still holds, so the anchor still finds a start of
the pending grid and the swap still comes at a start at or after the change time. After a
backward jump, though, that start can lie far ahead of the time, so the swap comes late.
The swap job catches it with the lemma on restarts, which was added for it. In simulation
the same rule is a_pend_anchor_ack of dnd_egress_port_chk, which fails when the pending
grid is anchored with no remainder acked after the last restart. All 37 runs of the
egress_port suite pass on this copy, with that assertion bound, so no run of the suite
puts a jump on the cycle of a pending anchor's ack.

In simulation the same kind of copies were run against the unit suites. On the selector
suite, the round-robin bug fired a_top_goes, a_top_only and a_rank, the drop-lag bug
a_top_goes and a_top_only, and the margin bug a_fit, a_top_goes and a_top_only. On the
port engine suite, the change-time bug fired a_swap_change_time and the pending bug
a_swap_once. The late anchor failed 36 of the 37 port engine runs on the testbench's
model comparison, without a swap assertion.

Results
~~~~~~~

The figures below were measured by formal/run_formal.py, the script that ``make formal``
calls, with one task at a time (--jobs 1) on a machine shared with other work, at a load
average of 10 to 17 on 8 cores. The run time is sby's elapsed time of the task. The four
jobs took 104 s of wall clock together, including the runner's start of each task, and
no task took more than 25 s.

.. list-table::
   :header-rows: 1

   * - job
     - task
     - result
     - run time
   * - egress_gate
     - prove
     - proved, k-induction at depth 2
     - 1 s
   * - egress_gate
     - cover
     - 1 of 1 covers reached, at step 4
     - 1 s
   * - egress_gate
     - top
     - proved, k-induction at depth 1
     - 10 s
   * - egress_gate
     - top_cover
     - 1 of 1 covers reached, at step 6
     - 24 s
   * - egress_grant
     - prove
     - proved, k-induction at depth 2
     - 1 s
   * - egress_grant
     - cover
     - 2 of 2 covers reached, at steps 4 and 5
     - 1 s
   * - egress_progress
     - prove
     - proved, k-induction at depth 6
     - 24 s
   * - egress_progress
     - cover
     - 2 of 2 covers reached, at step 7
     - 2 s
   * - egress_swap
     - wrap
     - proved, k-induction at depth 4
     - 8 s
   * - egress_swap
     - bit29
     - proved, k-induction at depth 4
     - 8 s
   * - egress_swap
     - start
     - proved, k-induction at depth 4
     - 6 s
   * - egress_swap
     - cover
     - 2 of 2 covers reached, at step 23
     - 10 s

With sby on a copy of the job file, the progress proof also passes at depth 4, in 22 s,
and its induction fails at depth 3. A whole ``make formal`` with two tasks at a time
(the default) ran the eight jobs of both blocks in 10 min 34 s of wall clock, and 8 min
28 s in a run before the lemma on restarts was added. The runner counted 165 s for the
egress tasks in the first of these runs. The two longest Dornoch-DPLL jobs (merge and
regen) set the wall clock.
