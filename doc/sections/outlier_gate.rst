Outlier gate
------------

Each port has a tracker record: a running median m and anchor (offsets), a running
median absolute deviation d (unsigned 32-bit, ns with 16 fraction bits), a run count
(4 bits), a miss flag and a warm-up count (8 bits, saturating). All arithmetic below is
on raw integers in units of 2^-16 ns. wrap() is the modulo-16 s wrap of the offset
format, >> on d is a logical shift and >>> on an offset an arithmetic one.

For a sample e on port p, with the programmed K (6.2 fixed point), floor, tolerance,
run length L (2 to 15), warm-up W and initial deviation d0:

* r = wrap(e - m) and a = min(|r|, 2^32 - 1).
* If the warm-up count is 0 the record starts: m = e, d = d0, the sample is accepted.
* Else if the warm-up count is below W: m = wrap(m + (r >>> 2)),
  d = d + ((a - d) >>> 2) in signed arithmetic, and the sample is accepted.
* Otherwise the sample is judged against thr = max(min((K·d) >> 2, 2^32 - 1), floor).
  It is rejected when a > thr. Whether or not it is rejected, the median takes a step
  s = min(a, max(d >> 3, 1)) toward it (m = wrap(m + s) for r > 0, wrap(m - s) for
  r < 0), and d moves multiplicatively: d + max(d >> 4, 1) when a > d, d - (d >> 4)
  when a < d.

After each of these, d is held in [1, 2^32 - 1], and the warm-up count increases by
one (saturating at 255). A warm-up or starting sample clears the run and the miss flag.

Runs of rejected samples:

* An accepted sample clears the run and the miss flag.
* A rejected sample with no run becomes the anchor, with a run of 1.
* A rejected sample with |wrap(e - anchor)| no more than the tolerance joins the run
  (run + 1) and clears the miss flag. When the run reaches L it is a real step: the
  record is re-centred (m = e, d = d0, warm-up count 1, run 0, miss 0), so the tracker
  rejects nothing for the next W - 1 samples.
* A rejected sample that misses the anchor becomes the new anchor with a run of 1 when
  the run has fewer than 2 members or the previous sample also missed. Otherwise it
  sets the miss flag and the run stays. So two misses in a row always restart the run,
  and a pair of similar delayed messages can never block a real step.

A join completes the run when run + 1 ≥ L, so a programmed L of 0 or 1 acts as 2.

A sample is live (for loss detection) when it is accepted, when it joins a run, or when
it completes a real step. A new anchor is not live.

GATE_RESTART on port p sets its warm-up count, run and miss flag to zero; the selector's
entry to QUALIFYING causes one. GATE_ADJUST with Δ applies m = wrap(m - Δ) and
anchor = wrap(anchor - Δ) to every record. After reset every record is in the restarted
state.

The records are held in flops, because GATE_ADJUST and the median port reach them outside
the sample pipeline. Only the warm-up count, run and miss flag are reset. The responses
come a fixed time after req_valid:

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

At most one request is outstanding. median shows the median of the record that med_port
named in the previous cycle.
