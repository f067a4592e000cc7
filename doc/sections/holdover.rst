Holdover memory
---------------

The holdover memory keeps a 32-block window of the loop's integrator while the loop
tracks, fits a straight line through the block means by least squares, and on entry to
HOLDOVER produces an estimate of the integrator that follows that line. The estimate is
in the integrator format (signed 64 bits, 32 fraction bits below the frequency LSB, as
an offset from F_nom). The servo loads it into the loop filter, so it passes the loop's
clamp like any other word.

All arithmetic below is exact on integers, and every division truncates toward zero: a
quotient is computed on magnitudes and then takes the sign of the dividend.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - hold_cfg.window_log2
     - window W = 2^window_log2 updates, 5 to 20; a smaller value acts as 5 and a
       larger one as 20
   * - hold_cfg.max_drift
     - largest slope magnitude used for extrapolation, unsigned, in 2^-16 frequency LSB
       per update

With s = window_log2 - 5, a block spans B = 2^s update-interval ticks (1 to 32,768).
Both fields are read when they are used: window_log2 on every tick and solve, max_drift
at the freeze. Software should change them only while the loop is not in TRACK or
HOLDOVER.

Recording blocks
~~~~~~~~~~~~~~~~

The memory records while hold.record is high and it is not frozen. In that state:

* every hold.sample_valid pulse adds hold.sample to the current block sum and counts
  it. A block counts at most 65,535 samples; later samples of the same block are
  ignored.
* every ticks.upd_tick advances the block's tick count. The tick that brings it to B
  closes the block, and the count restarts from zero.

A sample on the same cycle as the closing tick belongs to the closing block. While
record is low (and the memory is not frozen) the partial block, its sum, count and tick
count are held unchanged. A pulse on a cycle with hold.clear high is ignored.

The block mean is f = sum / count, truncated toward zero, from the divider below. A
block that closes with a count of zero takes the value of hold.sample on its closing
cycle as its mean, so blocks stay evenly spaced in time whatever was dropped.

Ring and running sums
~~~~~~~~~~~~~~~~~~~~~

The means enter a 32-entry ring. With the blocks in the ring numbered k = 0 (oldest) to
n - 1 (newest), we keep

* n, the fill (0 to 32), output as hold.fill;
* Σf = the sum of f_k;
* Σkf = the sum of k·f_k.

Both sums are exact 96-bit two's complement values. When the ring is full the oldest
block leaves as the new one enters, so the remaining blocks are renumbered. We update
the sums for that as Σkf = Σkf - (Σf - f_0) and Σf = Σf - f_0 before adding the new block
at k = n - 1, which leaves both equal to the definitions above.

Fit
~~~

After every block enters, and while the memory is idle otherwise, we solve for the mean
and, with DRIFT_EN = 1 and n ≥ 2, the slope:

* M = Σf / n, truncated toward zero;
* T = 2·Σkf - (n - 1)·Σf and D_n = n·(n² - 1)/6 (an integer for every n);
* b = T / (D_n·2^s), truncated toward zero, computed as floor(floor(|T| / 2^s) / D_n)
  with the sign of T.

T / D_n equals the least-squares slope (n·Σkf - Σk·Σf) / (n·Σk² - (Σk)²) with
Σk = n(n - 1)/2 and Σk² = (n - 1)n(2n - 1)/6, so b is that slope per block divided by the
B updates of a block. b is in integrator units (2^-32 frequency LSB) per update. D_n is
a constant function of n evaluated at elaboration.

Freeze and extrapolation
~~~~~~~~~~~~~~~~~~~~~~~~

A hold.freeze pulse freezes the memory: from that cycle on it records nothing, and a
tick or sample on the freeze cycle is ignored. A freeze while already frozen is
ignored. The tick count m of the partial block and hold.sample are captured on the
freeze cycle, and the partial block is discarded. A block that closed before the freeze
cycle still enters the ring and is fitted first. The estimate E is then:

.. list-table::
   :header-rows: 1

   * - case
     - E at the freeze
     - slope used, b_h
   * - n < 2 (including holdover entered before any block closed)
     - hold.sample captured at the freeze
     - 0
   * - n ≥ 2, DRIFT_EN = 0
     - M
     - 0
   * - n ≥ 2, DRIFT_EN = 1
     - M + floor(b_h·(n·B + 2m) / 2)
     - sign(b)·min(\|b\|, max_drift·2^16)

The product b_h·(n·B + 2m) is exact and the halving is an arithmetic right shift by one
(a floor). The result is saturated to the signed 64-bit range. It is the fitted line at
the current update, because the centre of the window lies n·B/2 updates before the end of
the last closed block and m ticks have passed since then.

Each ticks.upd_tick after the freeze cycle, while frozen, adds b_h to E, saturated to the
signed 64-bit range. The step is 0 instead when b_h > 0 and hold.clamp_hi is high, or
b_h < 0 and hold.clamp_lo is high, with the clamp levels taken on the tick cycle. Every
new E, the first one and one for each tick, is given on hold.est with a one-cycle
hold.est_valid pulse, also when the step is 0.

A hold.clear pulse ends the freeze and empties the ring, both sums, the fit and the
partial block, and aborts any work in progress; n reads 0 from the next cycle. hold.est
keeps its last value, and no hold.est_valid follows until the next freeze. Clear takes
precedence over a freeze on the same cycle.

The servo reports the fill at entry as the holdover quality: 32 blocks is holdover
quality, 2 to 31 lowered quality and fewer than 2 the lowest (see the quality table of
the servo).

Without drift compensation
~~~~~~~~~~~~~~~~~~~~~~~~~~

With DRIFT_EN = 0 the memory records blocks and keeps n and Σf exactly as above. The
index-weighted sum, the slope and max_drift are not used, and the estimate is M with no
slope (or the sample at the freeze, with fewer than two blocks). Ticks while frozen still
give an est_valid pulse with an unchanged E.

Arithmetic units
~~~~~~~~~~~~~~~~

The memory has its own small datapath rather than sharing the loop filter's multiplier,
so that a solve never waits on an update and the loop filter keeps a fixed latency. Wide
values are added one 32-bit limb per cycle with a registered carry, and multiplication
by n, n - 1 or n·B + 2m is shift and add over the same adder.

The divider is a restoring radix-2 divider. It takes a dividend magnitude below 2^80, a
divisor from 1 to 2^24 - 1 and a low bit s, and brings in one dividend bit per cycle from
bit 79 down to bit s. Its partial remainder r (25 bits) becomes 2r plus the next bit, and
when that is at least the divisor the divisor is subtracted and the quotient bit is 1.
The quotient is exactly floor(floor(dividend / 2^s) / divisor). Block sums stay below
2^79, |Σf| below 2^68 and |T| below 2^75, so every dividend fits.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - work
     - cycles at most
   * - block mean and ring update after the closing tick
     - 140
   * - solve (mean and slope) after a ring update
     - 220
   * - first estimate after the freeze, once the work above is done
     - 120
   * - estimate after a tick while frozen
     - 12

The memory expects update-interval ticks at least 1,024 cycles apart (the shortest
interval is 9,155 cycles) and at most one sample_valid pulse in any four cycles. A tick
that comes while the previous one is still being applied is an error flagged by the
checker.
