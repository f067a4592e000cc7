#!/usr/bin/env python3
"""Closed-loop bandwidth and peaking of the discrete PI loop, against theory and the float twin."""

import math
import os
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dnd_model as m  # noqa: E402
from dnd_float_model import FloatLoop  # noqa: E402

CLOCK_HZ = 600_000_000
# The worked gains of the loop filter need 1/sqrt(2) exactly; 0.707 gives 63,287 for Kp.
ZETA = 1 / math.sqrt(2)

# Acceptance limits, fixed ahead of any measurement
BANDWIDTH_TOL = 0.10
PEAKING_TOL_DB = 0.5
# float round-off over up to 400,000 updates
STEP_TOL = 1e-6

# name, updates per second, bandwidth as 1/divisor of the rate, damping
SETTINGS = (
    ("acceptance", 32_768, 256, ZETA),
    ("widest", 32_768, 64, 1.0),
    ("narrowest", 32_768, 65_536, ZETA),
)

# Worked examples of the gain rule: rate, divisor, damping, Kp and Ki as (mant, shift)
GAIN_EXAMPLES = (
    (32_768, 256, ZETA, (63_292, 12), (34_157, 18)),
    (1, 65_536, ZETA, (63_292, 35), (34_157, 49)),
    (32_768, 64, 1.0, (37_106, 9), (46_960, 15)),
)


def plant_gain(rate):
    """Phase change per update, in raw units (2^-16 ns), per frequency LSB (2^-40 ns/cycle)."""
    return (CLOCK_HZ / rate) * 2.0**-24


def quantize(value):
    """Largest shift, at most 63, whose rounded mantissa stays below 65,536."""
    for shift in range(63, -1, -1):
        mant = round(value * 2.0**shift)
        if mant < 65_536:
            break
    if mant < 1:
        raise ValueError(f"gain {value} cannot be represented")
    return m.Gain(mant, shift)


def design_gains(rate, fraction, zeta):
    """Software gain rule of the loop filter: Kp, Ki for bandwidth fraction b and damping."""
    k = math.sqrt(1 + 2 * zeta**2 + math.sqrt((1 + 2 * zeta**2) ** 2 + 1))
    wn = 2 * math.pi * fraction / k
    g = plant_gain(rate)
    return quantize(2 * zeta * wn / g), quantize(wn**2 / g)


def closed_loop(rate, kp, ki):
    """Master phase to our phase, T(z) = L / (1 + L), L = g (Kp + Ki z / (z - 1)) / (z - 1)."""
    g = plant_gain(rate)
    a = g * kp.value()
    b = g * ki.value()
    num = np.array([a + b, -a])
    den = np.array([1.0, a + b - 2.0, 1.0 - a])
    return num, den


def response_figures(w, h, fs):
    mag_db = 20 * np.log10(np.abs(h))
    peak = float(np.max(mag_db))
    above = np.nonzero(mag_db >= -3.0103)[0]
    edge = above[-1]
    if edge + 1 >= len(w):
        return peak, float("nan")
    # linear interpolation of the -3 dB crossing
    x0, x1 = w[edge], w[edge + 1]
    y0, y1 = mag_db[edge], mag_db[edge + 1]
    crossing = x0 + (x1 - x0) * (-3.0103 - y0) / (y1 - y0)
    return peak, crossing * fs / (2 * np.pi)


def discrete_figures(rate, kp, ki):
    num, den = closed_loop(rate, kp, ki)
    w = np.logspace(-9, math.log10(math.pi), 200_000)
    _, h = signal.freqz(num, den, worN=w)
    return response_figures(w, h, rate)


def continuous_figures(rate, kp, ki):
    g = plant_gain(rate)
    a = g * kp.value()
    b = g * ki.value()
    # s-domain equivalent: 2 zeta wn = a / T, wn^2 = b / T^2
    num = [a * rate, b * rate**2]
    den = [1.0, a * rate, b * rate**2]
    w = np.logspace(-6, math.log10(math.pi * rate), 200_000)
    _, h = signal.freqs(num, den, worN=w)
    return response_figures(w, h, 1.0)


def twin_step(rate, kp, ki, count, step_ns=10.0):
    """Phase error of the float twin after a master phase step, with no clamp in play."""
    loop = FloatLoop(kp, ki, m.CLAMP_MAX)
    ours = 0.0
    errors = np.empty(count)
    for k in range(count):
        e = step_ns - ours
        errors[k] = e
        freq = loop.update(e * 65536.0)
        ours += (freq - m.FREQ_NOM) * 2.0**-40 * CLOCK_HZ / rate
    return errors


def transfer_step(rate, kp, ki, count, step_ns=10.0):
    num, den = closed_loop(rate, kp, ki)
    # error = 1 - T, and our phase lags the loop output by the one-update plant delay
    err_num = np.polysub(den, np.concatenate(([0.0], num)))
    _, (y,) = signal.dstep((err_num, den, 1.0), n=count)
    return step_ns * y.ravel()


def main():
    failures = 0
    for rate, divisor, zeta, kp_want, ki_want in GAIN_EXAMPLES:
        kp, ki = design_gains(rate, 1 / divisor, zeta)
        ok = (kp.mant, kp.shift) == kp_want and (ki.mant, ki.shift) == ki_want
        print(f"gain rule at {rate} updates/s, b = 1/{divisor}, zeta = {zeta:.4f}: "
              f"Kp {kp.mant}*2^-{kp.shift}, Ki {ki.mant}*2^-{ki.shift}: "
              f"{'ok' if ok else 'FAILED, expected ' + str((kp_want, ki_want))}")
        failures += not ok
    for name, rate, divisor, zeta in SETTINGS:
        target = rate / divisor
        kp, ki = design_gains(rate, 1 / divisor, zeta)
        num, den = closed_loop(rate, kp, ki)
        poles = np.roots(den)
        peak_d, bw_d = discrete_figures(rate, kp, ki)
        peak_c, bw_c = continuous_figures(rate, kp, ki)
        count = int(min(40 * divisor, 400_000))
        twin = twin_step(rate, kp, ki, count)
        theory = transfer_step(rate, kp, ki, count)
        step_err = float(np.max(np.abs(twin - theory))) / 10.0
        overshoot = float(-np.min(twin)) / 10.0

        checks = {
            "stable": bool(np.all(np.abs(poles) < 1)),
            "bandwidth vs target": abs(bw_d / target - 1) <= BANDWIDTH_TOL,
            "bandwidth vs continuous": abs(bw_d / bw_c - 1) <= BANDWIDTH_TOL,
            "peaking vs continuous": abs(peak_d - peak_c) <= PEAKING_TOL_DB,
            "twin step vs T(z)": step_err <= STEP_TOL,
        }
        print(f"{name}: {rate} updates/s, target bandwidth {target:.4f} Hz "
              f"(1/{divisor} of the update rate), zeta {zeta:.4f}")
        print(f"  Kp = {kp.mant}*2^-{kp.shift} = {kp.value():.6g}, "
              f"Ki = {ki.mant}*2^-{ki.shift} = {ki.value():.6g}")
        print(f"  poles |z| max {np.max(np.abs(poles)):.9f}")
        print(f"  -3 dB bandwidth: discrete {bw_d:.4f} Hz, continuous {bw_c:.4f} Hz, "
              f"target {target:.4f} Hz")
        print(f"  peaking: discrete {peak_d:.3f} dB, continuous {peak_c:.3f} dB")
        print(f"  step of 10 ns: twin vs T(z) max difference {step_err:.2e} of the step, "
              f"error undershoot {overshoot:.3f} of the step")
        for label, ok in checks.items():
            print(f"  {label}: {'ok' if ok else 'FAILED'}")
            failures += not ok
    print("bandwidth check", "PASSED" if failures == 0 else f"FAILED ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
