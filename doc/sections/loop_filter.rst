Loop filter
-----------

The loop filter is a proportional-integral filter in position form,
F = F_nom + (I >>> 32) + P. Each gain is a 16-bit mantissa and a 6-bit shift
(gain = mant·2^-shift), with one set (Kp, Ki) for ACQUIRE and one for TRACK. One 16 x 16
multiplier forms the products in three passes over the 16-bit digits of |u|, and every
wide sum is added in 32-bit segments with registered carries. The servo sends one
request at a time on dnd_loop_if and waits for resp_valid.

Arithmetic
~~~~~~~~~~

The gains and the clamp are read from loop_cfg when a request is taken. The clamp used
is clamp = min(loop_cfg.clamp, 366,503,876), so hi = F_nom + clamp and
lo = F_nom - clamp. Because the clamp is the pull-in range, a master near its edge is
followed in frequency at once, and its phase error drains at the difference between the
clamp and the master's frequency.

For an update with input u (raw, ns·2^16) and gain set g (the request's req_track):

* mag = |u|; sign(u) is applied to each product after the shift, so both terms are
  truncated toward zero.
* P = sign(u)·((mag·Kp.mant) >> Kp.shift), saturated to ±2^40, in frequency LSB.
* dI = sign(u)·(((mag·Ki.mant)·2^32) >> Ki.shift), saturated to the signed 64-bit
  range [-2^63, 2^63 - 1], in 2^-32 LSB.
* I' = I + dI, saturated to the signed 64-bit range.
* F_unc = F_nom + (I' >>> 32) + P. If F_unc > hi then F = hi, and I' = I when dI > 0.
  If F_unc < lo then F = lo, and I' = I when dI < 0. Otherwise F = F_unc.
* I = I', and u is kept as the last input.

LOOP_LOAD with a value v sets I = v limited to [-clamp·2^32, clamp·2^32], sets the last
input to 0 and gives F = F_nom + (I >>> 32).

LOOP_SWITCH to gain set g' (req_track) is an update of the last input u with the gains of
g' and no integral term: I stays as it is, and F = F_nom + (I >>> 32) + P_g'(u) with the
clamp above. I is the only state that carries frequency from one update to the next, so
the switch leaves in it the frequency that the loop has integrated, and nothing derived
from the phase error of the moment. The proportional term is a phase correction, which
takes the new gain at once, and the loop's phase does not move at the switch. While the
loop still pulls in a frequency offset, P also carries part of that frequency, which a
switch would drop, so the servo locks only once the loop has stopped pulling in (see
Servo, Lock and unlock). After reset I = 0 and the last input is 0.

.. list-table::
   :header-rows: 1

   * - response
     - value
   * - resp_freq
     - F
   * - resp_integ
     - I after the request
   * - resp_clamp_hi
     - update or switch: F_unc > hi. Load: v > clamp·2^32
   * - resp_clamp_lo
     - update or switch: F_unc < lo. Load: v < -clamp·2^32

The response fields hold their values until the next resp_valid.

Latency
~~~~~~~

The latency is the number of cycles from the cycle of req_valid to the cycle of
resp_valid, so an update requested in cycle 0 is answered in cycle 13. A request
presented while the filter is busy is lost, and the checker flags it.

.. list-table::
   :header-rows: 1

   * - request
     - cycles
   * - LOOP_UPDATE
     - 13
   * - LOOP_SWITCH
     - 13
   * - LOOP_LOAD
     - 5

The loop filter checker asserts these figures, and the latency run of the loop filter
testbench (make test) measures them.

An update issues the three digits of |u| with Ki first, because the integrator path is
the longer one, and then with Kp, one digit per cycle. Each product is assembled, shifted
and saturated while the next one is still in the multiplier. I + dI is formed while the
Kp product is shifted, and the word and both clamp tests come from three sums preset to
F_nom, -clamp - 1 and clamp, to which (I' >>> 32) and then P are added.

A switch runs the same steps on the last input with a zero integral gain, so its dI is 0
and I' = I.

Choosing the gains
~~~~~~~~~~~~~~~~~~

Software computes the gains from the update rate R (updates per second), the wanted
closed-loop bandwidth as a fraction b of R (1/64 to 1/65,536) and the damping ζ. One LSB
of frequency held for one update moves our phase by G raw units of u:

  G = (600·10^6 / R)·2^-40 ns · 2^16 = (600·10^6 / R)·2^-24

We treat the loop as the usual type-2 loop. Its 3 dB bandwidth is ω_n·k(ζ) with
k(ζ) = sqrt(1 + 2ζ² + sqrt((1 + 2ζ²)² + 1)), so, in radians per update,

  ω_n = 2π·b / k(ζ),  Kp = 2ζ·ω_n / G,  Ki = ω_n² / G.

Each gain K is then written as the largest shift s (at most 63) for which
mant = round(K·2^s) stays below 65,536. Kp and Ki share the unit (LSB per raw unit of u),
because the integrator carries 32 extra fraction bits.

For 32,768 updates/s, b = 1/256 and ζ = 1/√2 (the acceptance setting): G = 1.0914·10^-3,
k = 2.058, ω_n = 1.1925·10^-2, Kp = 15.452 and Ki = 0.13030. This gives Kp.mant = 63,292
with Kp.shift = 12, and Ki.mant = 34,157 with Ki.shift = 18.

For 1 update/s, b = 1/65,536 and ζ = 1/√2: G = 35.763, ω_n = 4.6582·10^-5,
Kp = 1.8421·10^-6 and Ki = 6.0674·10^-11. This gives Kp.mant = 63,292 with Kp.shift = 35,
and Ki.mant = 34,157 with Ki.shift = 49. An error of 4 raw units (61 fs) already moves I
by one 2^-32 LSB, so this loop still integrates.

Note that the mantissas depend only on b and ζ, because G scales with 1/R. We recommend
acquisition at b = 1/64 with ζ = 1.0 and tracking at b = 1/256 with ζ = 1/√2, or
narrower for tracking where the master's wander allows. At 32,768 updates/s the
acquisition set is Kp.mant = 37,106, Kp.shift = 9, Ki.mant = 46,960, Ki.shift = 15.
