#!/usr/bin/env python3
"""Floating-point twin of the servo loop, and its comparison with the bit-exact model."""

import argparse
import math
import os
import sys
from dataclasses import dataclass
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dnd_model as m  # noqa: E402

CLOCK_HZ = 600_000_000
CYCLE_NS = Fraction(5, 3)
LSB_NS = 2.0**-40
RAW_PER_NS = 2.0**16
SPAN_NS = 16e9
# cycles from the arrival strobe until a new word drives the time (servo plus counter)
WORD_LATENCY = 70

# Twin against the bit-exact model on the acceptance setting: largest and RMS difference
# of the phase error once the loop has settled.
TWIN_MAX_NS = 3.0
TWIN_RMS_NS = 1.0


def wrap_ns(x):
    return (x + SPAN_NS / 2) % SPAN_NS - SPAN_NS / 2


class FloatLoop:
    """PI filter in float64 with the fixed-point gains taken as real numbers."""

    def __init__(self, kp, ki, clamp):
        self.kp = kp.value()
        self.ki = ki.value()
        self.clamp = float(clamp)
        self.integ = 0.0
        self.freq = float(m.FREQ_NOM)

    def load(self, offset_lsb):
        self.integ = min(max(offset_lsb, -self.clamp), self.clamp)
        self.freq = m.FREQ_NOM + self.integ
        return self.freq

    def update(self, u_raw):
        p = self.kp * u_raw
        d_i = self.ki * u_raw
        integ = self.integ + d_i
        f_unc = m.FREQ_NOM + integ + p
        hi = m.FREQ_NOM + self.clamp
        lo = m.FREQ_NOM - self.clamp
        if f_unc > hi:
            self.freq = hi
            integ = self.integ if d_i > 0 else integ
        elif f_unc < lo:
            self.freq = lo
            integ = self.integ if d_i < 0 else integ
        else:
            self.freq = f_unc
        self.integ = integ
        return self.freq


def float_phase_detect(master_ns, path_delay_ns, arrival_ns, pbo_ns=0.0):
    e = wrap_ns(master_ns + path_delay_ns - arrival_ns)
    e_pbo = wrap_ns(e - pbo_ns)
    return e, e_pbo, min(max(e_pbo * RAW_PER_NS, m.U_MIN), m.U_MAX)


@dataclass
class Scenario:
    rate: int = 32_768
    updates: int = 32_768
    ppm: float = 50.0
    master_phase_ns: float = 300.0
    path_delay_ns: float = 1_234.5
    kp: m.Gain = None
    ki: m.Gain = None
    clamp: int = m.CLAMP_MAX


def launches(sc):
    """Master launch times (exact, ns of master time) and our arrival cycles."""
    period = Fraction(10**9, sc.rate)
    ratio = 1 + Fraction(sc.ppm).limit_denominator(10**9) / 10**6
    phase = Fraction(sc.master_phase_ns).limit_denominator(1000)
    delay = Fraction(sc.path_delay_ns).limit_denominator(1000)
    out = []
    for k in range(1, sc.updates + 1):
        # the master launches on its own cycle grid
        launch = math.ceil(k * period / CYCLE_NS) * CYCLE_NS
        arrival = (launch - phase) / ratio + delay
        out.append((launch, math.ceil(arrival / CYCLE_NS)))
    return out


def run_fixed(sc, events):
    loop = m.LoopFilter(m.LoopConfig(kp_trk=sc.kp, ki_trk=sc.ki, clamp=sc.clamp))
    delay_raw = int(round(sc.path_delay_ns * 65536))
    time_val = 0
    last_cycle = 0
    freq = m.FREQ_NOM
    pending = None
    errors = []
    ns_span = m.NS_PER_SEC << m.FRAC_W

    def advance(to_cycle):
        nonlocal time_val, last_cycle
        time_val += freq * (to_cycle - last_cycle)
        last_cycle = to_cycle

    for launch, cycle in events:
        if pending is not None and pending[0] <= cycle:
            advance(pending[0])
            freq = pending[1]
            pending = None
        advance(cycle)
        sec, rest = divmod(time_val, ns_span)
        stamp = (sec, rest >> m.FRAC_W, (rest >> (m.FRAC_W - 16)) & 0xFFFF)
        master_ns = math.floor(launch)
        pd = m.phase_detect((master_ns // m.NS_PER_SEC) % 16, master_ns % m.NS_PER_SEC,
                            delay_raw, *stamp, 0)
        errors.append(pd.e / RAW_PER_NS)
        res = loop.update(pd.u, track=True)
        pending = (cycle + WORD_LATENCY, res.freq)
    return np.array(errors)


def run_float(sc, events):
    loop = FloatLoop(sc.kp, sc.ki, sc.clamp)
    time_val = 0.0
    last_cycle = 0
    freq = float(m.FREQ_NOM)
    pending = None
    errors = []

    def advance(to_cycle):
        nonlocal time_val, last_cycle
        time_val += freq * LSB_NS * (to_cycle - last_cycle)
        last_cycle = to_cycle

    for launch, cycle in events:
        if pending is not None and pending[0] <= cycle:
            advance(pending[0])
            freq = pending[1]
            pending = None
        advance(cycle)
        e, _, u = float_phase_detect(float(launch), sc.path_delay_ns, time_val)
        errors.append(e)
        new_freq = loop.update(u)
        pending = (cycle + WORD_LATENCY, new_freq)
    return np.array(errors)


def compare(sc, settle):
    events = launches(sc)
    fixed = run_fixed(sc, events)
    ideal = run_float(sc, events)
    diff = fixed - ideal
    tail = diff[settle:]
    return fixed, ideal, float(np.max(np.abs(tail))), float(np.sqrt(np.mean(tail**2)))


def main():
    import check_bandwidth

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--updates", type=int, default=32_768)
    parser.add_argument("--ppm", type=float, default=50.0)
    args = parser.parse_args()

    rate = 32_768
    kp, ki = check_bandwidth.design_gains(rate, 1 / 256, check_bandwidth.ZETA)
    sc = Scenario(rate=rate, updates=args.updates, ppm=args.ppm, kp=kp, ki=ki)
    settle = int(8 * rate / (rate / 256))
    fixed, ideal, worst, rms = compare(sc, settle)
    print(f"gains kp {kp.mant}*2^-{kp.shift} ki {ki.mant}*2^-{ki.shift}")
    print(f"fixed-point vs float twin after {settle} updates: max {worst:.3f} ns "
          f"(bound {TWIN_MAX_NS}), rms {rms:.3f} ns (bound {TWIN_RMS_NS})")
    print(f"fixed-point |e| <= 4 ns share after settling: "
          f"{np.mean(np.abs(fixed[settle:]) <= 4.0):.4f}")
    ok = worst <= TWIN_MAX_NS and rms <= TWIN_RMS_NS
    print("twin check", "PASSED" if ok else "FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
