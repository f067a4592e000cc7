Outlier gate
------------

Each port has a tracker record: a running median m and anchor (offsets), a running
median absolute deviation d (unsigned 32-bit, ns with 16 fraction bits), a run count
(4 bits), a miss flag and a warm-up count (8 bits, saturating). The median and deviation
decide which samples the loop gets. The record also keeps an offset mean o (an offset)
with its sample count c (0 to 31), a quieter average of the samples that pass the
threshold, which the servo uses for its build-outs and steps. All arithmetic below is
on raw integers in units of 2^-16 ns. wrap() is the modulo-16 s wrap of the offset
format, >> on d is a logical shift and >>> on an offset an arithmetic one.

For a sample e on port p, with the programmed K (6.2 fixed point), floor, tolerance,
run length L (2 to 15), warm-up W and initial deviation d0:

* r = wrap(e - m), a = min(|r|, 2^32 - 1), and thr = max(min((K·d) >> 2, 2^32 - 1), floor)
  from the record's d before the sample.
* If the warm-up count is 0 the record starts: m = e, d = d0, the sample is accepted.
* Otherwise the sample is judged against thr, in warm-up as after it. It is rejected
  when a > thr.
* An accepted sample while the warm-up count is below W moves m and d a quarter of the
  way: m = wrap(m + (r >>> 2)) and d = d + ((a - d) >>> 2) in signed arithmetic.
* Any other judged sample, accepted or rejected, moves the median a step
  s = min(a, max(d >> 3, 1)) toward it (m = wrap(m + s) for r > 0, wrap(m - s) for
  r < 0), and d moves multiplicatively: d + max(d >> 4, 1) when a > d, d - (d >> 4)
  when a < d.

After each of these, d is held in [1, 2^32 - 1], and the warm-up count increases by
one (saturating at 255). A starting sample clears the run and the miss flag, and a
rejected sample goes to the run rules below, in warm-up too.

The warm-up only speeds up how m and d settle on the samples it accepts. It judges every
sample like the rest of the record's life, so a rejected warm-up sample stays out of the
offset mean and out of the loop, and moves d by at most d/16. With the reset settings
and on-time samples (d near 4 ns, thr at the 20 ns floor), d must grow past 5 ns before
thr leaves the floor, and each delayed message raises it by at most 1/16. Delayed
messages therefore stay out however many come in a row, in warm-up and after it, unless
L of them agree within the tolerance, which the run rules take as a real step. A starting sample
that was itself delayed leaves m at its delay. The on-time samples after it are rejected,
form a run, and re-centre the record on an on-time sample after L of them (a real step).
Because the first member of that run is a new anchor, which is not live, the port's
qualification starts again.

The offset mean follows every sample, in warm-up too:

* A starting sample, and a sample that completes a real step, set o = e and c = 0. This o
  only holds the place; the next sample that counts replaces it.
* Otherwise an accepted sample counts:
  o = wrap(o + (wrap(e - o) >>> g)) with g = min(floor(log2(c + 1)), 5), and
  c = min(c + 1, 31). A rejected sample leaves o and c as they are.

So the first sample that counts replaces o, and each later one moves o by 1/2, 1/4,
1/8 or 1/16 of its difference once 1, 3, 7 or 15 samples have counted, and by 1/32 from
31 on. With arrival jitter uniform in ±8 ns, o has an rms error of about 0.65 ns after 60
samples and 0.59 ns from about 100 on, against about 1.4 ns for m. Under a steady drift
of v per sample, o lags the samples by about 31·v.

Runs of rejected samples:

* An accepted sample clears the run and the miss flag.
* A rejected sample with no run becomes the anchor, with a run of 1.
* A rejected sample with |wrap(e - anchor)| no more than the tolerance joins the run
  (run + 1) and clears the miss flag. When the run reaches L it is a real step: the
  record is re-centred (m = e, d = d0, warm-up count 1, run 0, miss 0, o = e, c = 0),
  and the next W - 1 samples are a warm-up, judged as above.
* A rejected sample that misses the anchor becomes the new anchor with a run of 1 when
  the run has fewer than 2 members or the previous sample also missed. Otherwise it
  sets the miss flag and the run stays. So two misses in a row always restart the run,
  and a pair of similar delayed messages can never block a real step.

A join completes the run when run + 1 ≥ L, so a programmed L of 0 or 1 acts as 2.

A sample is live (for loss detection) when it is accepted, when it joins a run, or when
it completes a real step. A new anchor is not live.

GATE_RESTART on port p sets its warm-up count, run and miss flag to zero; the selector's
entry to QUALIFYING causes one. GATE_ADJUST with Δ applies m = wrap(m - Δ),
anchor = wrap(anchor - Δ) and o = wrap(o - Δ) to every record. After reset every record
is in the restarted state.

The records are held in flops, because GATE_ADJUST and the mean port reach them outside
the sample pipeline. Only the warm-up count, run and miss flag are reset. The other fields
are not, because every record begins with a starting sample, which sets m, d, o and c, and
the anchor is only read within a run, whose first sample sets it. The responses come a
fixed time after req_valid:

.. list-table::
   :header-rows: 1

   * - operation
     - resp_valid after req_valid
   * - GATE_SAMPLE
     - 11 cycles, with accept, live and real_step
   * - GATE_RESTART
     - 1 cycle
   * - GATE_ADJUST
     - NUM_PORTS + 6 cycles, 14 with eight ports (ports 0 to NUM_PORTS - 1 one per cycle)

At most one request is outstanding. mean shows the offset mean o of the record that
mean_port named in the previous cycle.
