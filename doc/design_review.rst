Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the
requirements and the plan and worked concrete cases through it. A second reading of the
plan and the requirements added rows 11 to 14, and the protocol models added row 15.
Every row held for the plan and was fixed there. Rows 16 to 20 were found after release
1.1, rows 21 and 22 after release 1.2 and rows 23 and 24 after release 1.3, by working the
requirements' scenarios through the design, and were fixed in the specification, the RTL
and the checkers. The last column names the test that
covers the row now; a test is given as suite/test of make test.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - 1. A step or frequency word accepted a few cycles before a grid event is still
       inside the counter pipeline when the lock is granted, so the broadcast carries
       a time off by the step, and timestamps of those cycles carry the new epoch with
       the old time.
     - data corruption
     - The counter stops accepting under a lock request and grants only D cycles after
       the last accept. Frequency word and epoch are published aligned with the bus.
     - time_counter/lock (a word, a step or both accepted 0 to 8 cycles before the
       request, prediction checked at every cycle of the lock), and every committed
       broadcast of the top-level tests checked against the bus at its launch cycle.
       make formal proves it for the regenerator with the counter and the lock (job
       regen, two ports, narrowed widths, by k-induction), and proves that the time
       never runs backward except by a commanded step (job counter).
   * - 2. The phase error was saturated at ±2.1 s while steps were applied to medians
       and PBO in full. A first acquisition 5.4 s away modulo 16 s, or a -37 s
       software step, leaves the loop open while the mode reads TRACK.
     - data corruption
     - e, the medians and PBO16 are offsets modulo 16 s and steps are reduced modulo
       16 s. Only the loop input u is saturated.
     - servo/first_step (1.7e9 s, 5.4 s offset), servo/sw_step (-36.75 s and +37 s),
       outlier_gate/wrap, top/first_acquire (1.9e9 s, 5.65 s ahead modulo 16 s),
       top/soft_step (-37 s while tracking)
   * - 3. After a switchover to a standby 1 µs ahead, its full-seconds message
       launched 20 ns after its second arrives while our seconds still read the
       previous one, and the seconds check steps +1 s.
     - data corruption
     - The check compares the carried seconds with our estimate of the master's launch
       time and acts only on a whole multiple of 16 s seen twice in a row.
     - servo/seconds (mismatches at the rounding boundary, single mismatches, two
       agreeing ones)
   * - 4. A software step lands at the counter while the servo is between reading and
       writing a tracker record, so the write-back loses the adjustment.
     - data corruption
     - The servo is the only step source and takes software steps at a message
       boundary. It takes no message until the new epoch is on the bus.
     - servo/sw_step, servo/stall (step_ready held low with the queue closed)
   * - 5. After a switchover with PBO = 1 µs the master steps 5 µs. Stepping by e
       overshoots by 1 µs.
     - missed requirement
     - Steps are e - PBO, unsaturated and modulo 16 s.
     - top/failover (failover to a standby 1 µs ahead, then a 5 µs step of its master:
       our time ends 5 µs ahead of the first master within 20 ns), servo/real_step
   * - 6. The holdover estimate bypassed the integrator and the clamp, so a steep drift
       passed 200 ppm and leaving holdover stepped the frequency.
     - missed requirement
     - The estimate is loaded into the integrator with P = 0 through the clamp, the
       slope stops at the clamp and is capped, and leaving holdover continues from it.
     - holdover/clamp, holdover/cap, loop_filter/load, servo/holdover, top/holdover
   * - 7. After a +1.9e9 s step the time-based update tick fired every cycle and every
       port was declared lost. A -1 s step stopped it for a second.
     - hang
     - The update-interval tick counts cycles. PPS, tick and grid are re-seeded after
       each step, and events inside the re-seed are skipped.
     - time_counter/row7 (+1.9e9 s, -1 s and -37 s steps), top/first_acquire
   * - 8. The holdover ring kept blocks from before a gap, and blocks closed on counts
       stretched with drops, so the fit gained a false slope.
     - missed requirement
     - Blocks close on update-interval ticks, the ring is frozen in HOLDOVER and cleared
       on leaving it and on falling from TRACK to ACQUIRE.
     - holdover/clear_refill (second holdover eight blocks later), holdover/short
       (holdover entered with fewer than two blocks), top/holdover_acquire (holdover
       entered during acquisition), top/holdover (2 ppm/s ramp, 8,192-update window)
   * - 9. The sequence window never resynchronized after a long outage, a master restart
       or one corrupted far-ahead sequence, and the selected port was declared lost.
     - missed requirement
     - The window moves directly only up to 64 ahead, a larger jump is a candidate
       confirmed by the next message, and the window clears on QUALIFYING and on a new
       master identity.
     - ingress/review_outage, ingress/review_restart, ingress/review_far_once
   * - 10. Building a regenerated message takes about 8 cycles, so a lead of 8 would
       withdraw every offer.
     - minor
     - The lead is 16 to 64 cycles.
     - regenerator/lead_min, regenerator/lead_range
   * - 11. With a one-token-per-tick bucket, a healthy master at +40 ppm plus the
       full-seconds message drains the bucket in about 3.5 s and the port fails as
       babbling.
     - missed requirement
     - Each update-interval tick refills the bucket to its full depth, and depths below
       4 act as 4.
     - ingress/rate_slip (400 ppm and 40 ppm masters with full-seconds messages and
       duplicates at depth 4 and 8, and a real flood that must be limited)
   * - 12. Two similar delayed messages form a run of two that no later sample can
       replace, so a real master step is never recognized and the port is declared
       lost.
     - data corruption
     - Two rejected samples in a row that miss the anchor restart the run, and a step
       moves every anchor with the medians.
     - outlier_gate/misses, outlier_gate/runs, outlier_gate/adjust, top/step_burst (a
       5 µs step inside a burst of delayed messages)
   * - 13. A software step of more than 8 s leaves PBO short by a multiple of 16 s, and
       the seconds check undoes that part of the step.
     - data corruption
     - PBO is kept at full seconds width and the software step is subtracted from it
       whole. The seconds estimate uses this PBO.
     - servo/sw_step (+37 s and -36.75 s, then full-seconds messages), top/soft_step
   * - 14. A holdover block that closes with no update divides zero by zero and puts a
       bogus mean into the fit.
     - data corruption
     - A block with a count of zero takes the current integrator as its mean.
     - holdover/zero_count
   * - 15. A link that answers an offer one cycle after it saw it can launch a
       broadcast that the regenerator has counted as refused.
     - minor
     - Answers count only in a cycle with tx_valid high, the last open cycle is L - 1,
       and a link must answer in the cycle it sees the offer.
     - make model (offer model with a late link), regenerator/late_answer
   * - 16. One message of a returning port's first samples arrives 3 µs late. In
       warm-up the median moves a quarter of the way toward it, the port is committed
       from HOLDOVER with PBO16 = m_B, and the time stays about 178 ns off in TRACK.
     - data corruption
     - Build-outs and the first-selection step take the tracker's offset mean, which
       counts only samples within the gate threshold, in warm-up too.
     - outlier_gate/warmup_delayed, top/return_delayed (3 µs at the second to sixth
       sample, and 300 ns)
   * - 17. The failover build-out PBO + wrap(m_B - m_A) uses two running medians that
       wander about 1.4 ns rms each with ±8 ns of jitter, so about one failover in 30
       moves the output by more than 4 ns.
     - missed requirement
     - The build-out takes the difference of the two offset means, which average up to
       32 samples.
     - servo_select/failover_many (2,000 failovers), top/failover_repeat, make test
       (check_failover.py, 2,000 failovers in the model's closed loop)
   * - 18. A gain switch moves (Kp_old - Kp_new)·u_last into the integrator, so the
       proportional term of the sample that completes the lock stays in the frequency.
       With u = 8 ns the time error runs to -13.9 ns after the switch.
     - missed requirement
     - A switch leaves I as it is (row 21).
     - loop_filter/switch_hold, top/switch_late
   * - 19. Our time and the master's lie on opposite sides of the 2^48 s wrap. The
       seconds check forms k without reducing the difference, and every second
       full-seconds message applies a zero seconds step, with a new epoch that drops
       the queued messages.
     - data corruption
     - S_c - S_e is reduced modulo 2^48 into [-2^47, 2^47 - 1] before k is formed.
     - servo/seconds_wrap, top/seconds_wrap
   * - 20. The counter checker fires at the specified seconds wrap, and the phase
       detector checker zero-extends e_pbo, so it flags a correctly saturated u for a
       master 2.15 s to 4.3 s ahead.
     - minor
     - a_monotonic allows the wrap from 2^48 - 1 s to 0, and the fit test of
       a_u_saturation and c_u_saturated sign-extends.
     - time_counter/seconds_wrap, top/time_wrap, servo/u_saturation, top/far_master
   * - 21. The fix of row 18 moved (Kp_old - Kp_new)·ū of a smoothed input ū into I. ū
       lags a loop that is still pulling in and carries the phase error of an ordinary
       lock, so the switch left a frequency offset in I. With a steady master 4 of 16
       locks ended 4.1 to 6.4 ns off, and a lock taken while pulling in from 300 to
       900 ns reached -105 ns and was lost.
     - missed requirement
     - A switch is an update of the last input with the new gains and no integral
       term, so I, the only state that carries frequency, is kept.
     - loop_filter/switch_keeps_integ, top/lock_steady, top/lock_pullin,
       top/unlock_switch
   * - 22. Two messages of a returning port's first samples arrive 3 µs late. The first
       moves the warm-up median and deviation a quarter of the way toward it, the
       threshold opens to about 3 µs, and the second counts in the offset mean. The port
       is committed from HOLDOVER 633 to 751 ns off.
     - data corruption
     - The warm-up judges every sample against the threshold (row 24).
     - outlier_gate/warmup_two_delayed, top/return_two_delayed, top/first_two_delayed
   * - 23. The switch of row 21 keeps I, so a lock declared while the loop still pulls in
       a frequency offset drops the part of it that the acquisition gain's proportional
       term carries. With a +40 ppm master at 32,768 updates/s the lock came 16 updates
       after the first selection and the time error reached -41 ns after it, and was
       7 to 9 ns 256 updates after it.
     - missed requirement
     - The lock detector takes blocks of LOCK_COUNT samples and locks on two blocks in a
       row whose samples are within LOCK_THR and whose mean is within LOCK_THR / 16, so
       the loop has stopped pulling in.
     - servo/lock_mean, top/lock_during_pullin, top/lock_pullin_jitter,
       egress_system/lock_step
   * - 24. The fix of row 22 still let a warm-up sample beyond the threshold widen it by
       up to 2.75 times, so the fourth of four messages delayed by 3.9, 3.2, 3.6 µs and
       345 ns counted in the offset mean, and every warm-up sample was accepted, so a
       delayed message of a source still in warm-up reached the loop. A return was
       committed 59 to 121 ns off, or ran 5 to 8 ns off.
     - data corruption
     - A warm-up sample is judged against the threshold like any other. A rejected one
       goes to the run rules and moves d by at most 1/16, and only an accepted one takes
       the warm-up's quarter-way pull.
     - outlier_gate/warmup_burst, outlier_gate/warmup_late, outlier_gate/warmup_after_step,
       top/return_burst_four, top/source_warmup_delayed, top/step_warmup_delayed,
       top/first_burst_four, top/failover_standby_burst

Egress scheduler
----------------

The egress scheduler's plan was reviewed the same way before its RTL was written, by a
reviewer who had only the requirements and the plan. Rows E1 to E7 held for the plan and
were fixed there. A reading of the RTL against the specification found row E8, a fault
of the specification itself, which was fixed there and in the RTL, and a later reading
of the RTL found row E9, a fault of the RTL. A test is given as suite/test of make test.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - E1. A commit whose change time is itself a start of the new grid (1,000 s with
       C = 125 µs) anchored its pending grid only when the bus reached the change time,
       so the swap fell one whole cycle late, and eight ports on one change time ended
       427 ns late.
     - missed requirement
     - The pending grid is anchored as soon as the commit check passes and tracked from
       then on. The change-time compare uses the same bus sample as the crossing, and
       the swap is on the first pending-grid start at or after the change time.
     - egress_top/e1_common_change (every port commits one change time that is a grid
       start, swap cycle checked by the model), egress_top/change_on_grid,
       egress_port/swap_times
   * - E2. The fit window ended only at the running list's own cycle end, so a long
       frame granted before a swap, the first list or a resumption ran into another
       VC's reserved window, and safe and no-list modes had no fit check.
     - missed requirement
     - Every list start ahead of the port is a window end, with entry 0 of the starting
       list as the next entry. A safe port grants nothing until its anchors are done and
       then checks against the resumption.
     - egress_top/e2_gate_close (swap in mid-entry and on a cycle end with a long frame
       waiting, a jump with a safe-mask VC backlogged, the first list after enable);
       every grant of every top-level test is checked against its gate's closing
   * - E3. With a lane lost, a 256-byte frame outlasts every window of a list of 500 ns
       entries that keeps VC0 open for 20 µs, so VC0 is blocked while the lane is down.
     - hang
     - A run table per bank gives each entry's open run per VC, and the window is the
       rest of the entry plus the next entry's run. A head that can never fit its VC's
       longest run is dropped and counted.
     - egress_top/e3_lane_loss_drop, egress_top/lane_loss, egress_selector/drops
   * - E4. One VC backlogged with short frames and an always-ready link was granted every
       fourth cycle, because the new head's length had to be registered, multiplied and
       compared first.
     - missed requirement
     - Each queue also shows its second frame's length, so the next duration is ready
       when the head is taken, and the selector picks for both outcomes of the present
       grant.
     - egress_top/e4_rate_rank (a grant in every cycle, no lower-priority grant while the
       higher VC is eligible), egress_selector/rate
   * - E5. With C = 1 µs and pending changes on all eight ports, a step queues 16 anchors
       and the last ends 853 ns after the jump, past the next cycle start.
     - missed requirement
     - The list resumes at the first cycle start after its own anchor, and every anchor
       ends within 2·NUM_PORTS·40 cycles of the last jump.
     - egress_top/e5_jump_anchor (resumption cycle of every port and the anchor bound);
       the port checker asserts the bound on every anchor of every test
   * - E6. An entry cut by the cycle end to 1 ns is crossed in the same sample as the
       cycle start, so entry 0 shows a cycle late and entry 1 cannot be fetched in time.
     - minor
     - An entry that the cycle end would cut below 32 ns is not started. The entry
       before it runs to the cycle end, and the short interval is counted.
     - egress_top/e6_short_entries, egress_port/e6_short, egress_port/model_examples
   * - E7. Grants to two VCs in consecutive cycles leave two frames waiting for done
       strobes, and one in-flight register loses the first one's overrun.
     - minor
     - A four-deep queue of frames in flight, popped in order by the done strobes.
     - egress_top/e7_retry_overruns, egress_top/retry_overruns
   * - E8. A head whose duration lies within the fit margin below its VC's longest run
       can never fit, because the fit check wants 64 ns beyond the duration, and it was
       never dropped, because the drop rule wanted the duration beyond the run. Its VC
       stayed blocked.
     - hang
     - A head is dropped when its duration plus the fit margin, 32 ns for the window's
       lag and one run unit exceeds the longest run. No drop is given in the four cycles
       after a list start, so that the new list's runs are in place.
     - egress_selector/drop_rule, egress_selector/drop_hold, the port testbench's hold
       checks, and the selector checker's drop-reason assertion
   * - E9. In the first cycle after a port left SAFE_ANCHOR (or IDLE or DISABLED) for a
       mode with the fit check, the selector ranked heads by fit flags formed in the cycle
       before, without the check, so a frame wider than every window was granted into a
       closed gate (seen in a resumption and in a swap straight from SAFE_ANCHOR).
     - data corruption
     - The port holds grant_en low in the first cycle of the fit check, so the first
       grant uses flags formed with it. The specification says so under frame selection.
     - egress_top/e9_safe_fit (SAFE_MASK opens a VC whose frames fit no window, four
       jumps, no grant of it allowed), the port checker's a_grant_anchor and the port
       model's enable checks
