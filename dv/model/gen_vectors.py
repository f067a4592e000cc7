#!/usr/bin/env python3
"""Vector files for the outlier gate and loop filter unit benches, from dnd_model."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dnd_model as m  # noqa: E402

NS = 1 << 16
REPO = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
GATE_FILE = "dv/tests/cases/outlier_gate_vectors.txt"
GATE_PORTS_FILE = "dv/tests/cases/outlier_gate_vectors_{ports}ports.txt"
LOOP_FILE = "dv/tests/cases/loop_filter_vectors.txt"


class GateWriter:
    """Drives the gate model and records every request with its expected result."""

    def __init__(self, lines, ports=8):
        self.lines = lines
        self.ports = ports
        self.gate = m.OutlierGate(ports)
        self.owner = {}
        self.lines.append(f"P {ports}")

    def section(self, name):
        self.lines.append(f"T {name}")
        self.reset()

    def port(self, number):
        """Port of the build that stands in for port number of the eight-port sections."""
        return number % self.ports

    def fresh(self, number):
        # A smaller build reuses ports within a section, so a reused port is restarted
        # first and starts its record again as the eight-port section expects
        port = self.port(number)
        if self.owner.get(port, number) != number:
            self.restart(port)
        self.owner[port] = number
        return port

    def reset(self):
        self.gate.reset()
        self.owner = {}
        self.lines.append("X")

    def config(self, **kw):
        cfg = self.gate.cfg
        for key, value in kw.items():
            setattr(cfg, key, value)
        self.lines.append(f"C {cfg.k} {cfg.warmup} {cfg.run_len} {cfg.floor} {cfg.run_tol} "
                          f"{cfg.d_init}")

    def mean(self, port):
        rec = self.gate.records[port]
        if rec.mean_known:
            self.lines.append(f"M {port} {rec.mean}")

    def sample(self, port, e):
        e = m.wrap(e)
        res = self.gate.sample(port, e)
        self.lines.append(f"Q {m.GATE_SAMPLE} {port} {e} {int(res.accept)} {int(res.live)} "
                          f"{int(res.real_step)}")
        self.mean(port)
        return res

    def restart(self, port):
        self.gate.restart(port)
        self.lines.append(f"Q {m.GATE_RESTART} {port} 0 0 0 0")
        self.mean(port)

    def adjust(self, delta):
        delta = m.wrap(delta)
        self.gate.adjust(delta)
        self.lines.append(f"Q {m.GATE_ADJUST} 0 {delta} 0 0 0")
        for port in range(len(self.gate.records)):
            self.mean(port)


def gate_directed(w):
    base = 1_000 * NS

    w.section("warmup")
    w.config(k=16, warmup=8, run_len=4, floor=100 * NS, run_tol=50 * NS, d_init=20 * NS)
    port = w.fresh(0)
    for i in range(12):
        w.sample(port, base + (i % 3 - 1) * 7 * NS + i * 13)
    w.config(warmup=0)
    port = w.fresh(1)
    for i in range(4):
        w.sample(port, -base + i * 5 * NS)
    w.config(warmup=1)
    port = w.fresh(2)
    for i in range(4):
        w.sample(port, base * 3 - i * 5 * NS)
    w.config(warmup=255)
    port = w.fresh(3)
    for i in range(300):
        w.sample(port, base + (i % 7) * 3 * NS)

    w.section("mean")
    w.config(k=16, warmup=4, run_len=3, floor=20 * NS, run_tol=50 * NS, d_init=4 * NS)
    # delayed messages in warm-up leave the mean alone
    port = w.fresh(0)
    for i, delay in enumerate((0, 0, 3_000, 0, 0, 5_000, 0, 0, 0)):
        w.sample(port, base + (i % 3) * NS + delay * NS)
    # every weight from 1 to 1/32, with jitter of both signs
    port = w.fresh(1)
    for i in range(40):
        w.sample(port, -base + ((i * 7) % 17 - 8) * NS + i)
    for i in range(3):
        w.sample(port, -base + 700 * NS)
    w.adjust(3 * NS + 5)
    for i in range(4):
        w.sample(port, -base + 697 * NS - 5 + i)
    w.restart(port)
    w.sample(port, base)

    w.section("reject")
    w.config(k=16, warmup=4, run_len=4, floor=100 * NS, run_tol=50 * NS, d_init=20 * NS)
    for i in range(8):
        w.sample(0, base + (i % 2) * NS)
    for offset in (5_000, -5_000, 99, 101, 200, -150, 3, 0, 1_000_000, -7_000_000_000):
        w.sample(0, base + offset * NS)
        w.sample(0, base)
    w.config(k=0, floor=0)
    for i in range(6):
        w.sample(0, base + i)
    w.config(k=255, floor=(1 << 32) - 1)
    for offset in (4_000, -60_000, 70_000):
        w.sample(0, base + offset * NS)

    w.section("runs")
    w.config(k=16, warmup=4, run_len=4, floor=100 * NS, run_tol=50 * NS, d_init=20 * NS)
    for i in range(6):
        w.sample(0, base)
    # a real step of 1 us
    for i in range(8):
        w.sample(0, base + 1_000 * NS + (i % 2) * 10 * NS)
    # a run broken by one accepted sample
    w.sample(0, base + 3_000 * NS)
    w.sample(0, base + 3_000 * NS)
    w.sample(0, base + 1_000 * NS)
    w.sample(0, base + 3_000 * NS)
    # one miss inside a run, then the run goes on
    w.sample(0, base + 3_000 * NS)
    w.sample(0, base + 9_000 * NS)
    w.sample(0, base + 3_000 * NS)
    for i in range(4):
        w.sample(0, base + 3_000 * NS)
    for run_len in (2, 15):
        w.config(run_len=run_len)
        for i in range(6):
            w.sample(1, -base)
        for i in range(run_len + 6):
            w.sample(1, -base - 40_000 * NS + i * NS)

    w.section("misses")
    w.config(k=16, warmup=4, run_len=4, floor=100 * NS, run_tol=50 * NS, d_init=20 * NS)
    for i in range(6):
        w.sample(0, base)
    # two similar delayed samples, then a real step: two misses restart the run
    w.sample(0, base + 500 * NS)
    w.sample(0, base + 510 * NS)
    for i in range(6):
        res = w.sample(0, base + 2_000 * NS)
    assert res.accept or m.wrap(w.gate.records[0].median - (base + 2_000 * NS)) == 0
    # alternating misses never build a run
    for i in range(6):
        w.sample(1, base)
    for i in range(10):
        w.sample(1, base + (1 + i % 2) * 4_000 * NS)

    w.section("restart")
    w.config(k=16, warmup=4, run_len=4, floor=100 * NS, run_tol=50 * NS, d_init=20 * NS)
    first = w.fresh(5)
    for i in range(6):
        w.sample(first, base)
    w.sample(first, base + 1_000 * NS)
    w.restart(first)
    for i in range(6):
        w.sample(first, base + 7_000 * NS + i * NS)
    second = w.fresh(6)
    w.restart(second)
    w.sample(second, base)
    w.restart(second)
    w.restart(second)
    w.sample(second, -base)

    w.section("adjust")
    w.config(k=16, warmup=4, run_len=3, floor=100 * NS, run_tol=50 * NS, d_init=20 * NS)
    for port in range(w.ports):
        for i in range(5):
            w.sample(port, port * 1_000_000 * NS + i)
    port = w.port(2)
    far = port * 1_000_000 * NS + 5_000 * NS
    w.sample(port, far)
    for delta in (1_234 * NS + 7, -5 * NS, 7_999_999_999 * NS, -8_000_000_000 * NS, 0,
                  m.OFS_HALF - 1):
        w.adjust(delta)
        w.sample(port, far - delta)
    w.sample(port, far - m.OFS_HALF + 1)
    port = w.port(3)
    w.restart(port)
    w.adjust(100 * NS)
    w.sample(port, 0)

    w.section("wrap")
    w.config(k=16, warmup=4, run_len=3, floor=100 * NS, run_tol=50 * NS, d_init=20 * NS)
    edge = m.OFS_HALF
    for i in range(8):
        w.sample(0, edge - 30 * NS + i * 10 * NS)
    for i in range(8):
        w.sample(0, -edge + i * 3 * NS)
    for i in range(5):
        w.sample(0, -edge + 2_000 * NS)
    for i in range(5):
        w.sample(0, edge - 2_000 * NS)
    for i in range(6):
        w.sample(1, 0)
    w.sample(1, edge - 1)
    w.sample(1, -edge)

    w.section("saturate")
    w.config(k=255, warmup=2, run_len=2, floor=0, run_tol=(1 << 32) - 1, d_init=(1 << 32) - 1)
    for i in range(6):
        w.sample(0, (i % 2) * m.OFS_HALF)
    w.config(k=4, d_init=1)
    w.restart(0)
    for i in range(6):
        w.sample(0, 0)
    w.sample(0, 1)
    w.sample(0, -1)
    w.sample(0, -2)

    # the distance to the anchor is not limited to 32 bits
    w.section("far_anchor")
    w.config(k=4, warmup=2, run_len=2, floor=0, run_tol=(1 << 32) - 1, d_init=1)
    for i in range(4):
        w.sample(0, 0)
    w.sample(0, -1)
    w.sample(0, 1 << 40)
    for distance in ((1 << 32) - 1, 1 << 32, (1 << 32) + 1):
        w.restart(1)
        for i in range(4):
            w.sample(1, 0)
        w.sample(1, 1 << 20)
        w.sample(1, (1 << 20) + distance)
        w.sample(1, (1 << 20) - distance)


RESET_LIKE = dict(k=16, warmup=16, run_len=4, floor=20 * NS, run_tol=50 * NS, d_init=4 * NS)


def on_time(centre, jitter):
    return centre + jitter.randrange(-8 * NS, 8 * NS + 1)


def delayed_warmup_run(w, port, centre, delays, jitter, samples=24):
    """A restarted record fed on-time samples, some of them delayed. Every delayed one must
    be rejected and leave the mean alone."""
    w.restart(port)
    rec = w.gate.records[port]
    for n in range(1, samples + 1):
        e = on_time(centre, jitter)
        if n in delays:
            before = (rec.mean, rec.mean_count)
            res = w.sample(port, e - delays[n])
            assert not res.accept and not res.real_step
            assert (rec.mean, rec.mean_count) == before
        else:
            w.sample(port, e)


def settled_step_run(w, port, centre, step, late_at, delay, jitter):
    """A settled record, a real step of step, then one delayed message late_at samples
    after the step."""
    cfg = w.gate.cfg
    w.restart(port)
    rec = w.gate.records[port]
    for _ in range(cfg.warmup + 8):
        w.sample(port, on_time(centre, jitter))
    for n in range(1, cfg.run_len + 1):
        res = w.sample(port, on_time(centre + step, jitter))
        assert res.real_step == (n == cfg.run_len)
    assert rec.count == 1
    for n in range(1, cfg.warmup + 4):
        e = on_time(centre + step, jitter)
        if n == late_at:
            before = (rec.mean, rec.mean_count)
            res = w.sample(port, e - delay)
            assert not res.accept and not res.real_step
            assert (rec.mean, rec.mean_count) == before
        else:
            assert w.sample(port, e).accept


def gate_warmup_directed(w):
    jitter = random.Random(2)

    def centre():
        return m.wrap(jitter.randrange(-m.OFS_HALF, m.OFS_HALF))

    # one late message at each warm-up count, 3 us and 300 ns late and 3 us early
    w.section("warmup_late")
    w.config(**RESET_LIKE)
    index = 0
    for delay in (3_000 * NS, 300 * NS, -3_000 * NS):
        for count in range(1, RESET_LIKE["warmup"]):
            delayed_warmup_run(w, w.port(index), centre(), {count + 1: delay}, jitter)
            index += 1

    w.section("warmup_two_delayed")
    w.config(**RESET_LIKE)
    runs = []
    for delay in (3_000 * NS, 300 * NS):
        for first in range(2, 8):
            for second in range(first + 1, 8):
                runs.append({first: delay, second: delay})
        for start in (2, 5):
            runs.append({start + i: delay for i in range(3)})
    for index, delays in enumerate(runs):
        delayed_warmup_run(w, w.port(index), centre(), delays, jitter)

    # four late in a row, from the 2nd, 3rd and 4th message, and the same early
    w.section("warmup_burst")
    w.config(**RESET_LIKE)
    burst = (3_853 * NS, 3_197 * NS, 3_600 * NS, 345 * NS)
    index = 0
    for sign in (1, -1):
        for first in (2, 3, 4):
            delays = {first + i: sign * delay for i, delay in enumerate(burst)}
            delayed_warmup_run(w, w.port(index), centre(), delays, jitter)
            index += 1

    # a late starting sample is left by a real step on the RUN_LEN-th on-time one
    w.section("warmup_first_late")
    w.config(**RESET_LIKE)
    index = 0
    for delay in (3_000 * NS, -3_000 * NS, 300 * NS, -300 * NS):
        port = w.port(index)
        index += 1
        middle = centre()
        w.restart(port)
        w.sample(port, middle - delay)
        for n in range(1, 30):
            e = on_time(middle, jitter)
            res = w.sample(port, e)
            if n < RESET_LIKE["run_len"]:
                assert not res.accept and res.live == (n > 1) and not res.real_step
            elif n == RESET_LIKE["run_len"]:
                assert res.real_step and w.gate.records[port].median == m.wrap(e)
            else:
                assert res.accept

    # one late message in the W - 1 samples after a real step
    w.section("warmup_after_step")
    w.config(**RESET_LIKE)
    index = 0
    for step, delay in ((1_000 * NS, 3_000 * NS), (-600 * NS, 345 * NS)):
        for late_at in range(1, RESET_LIKE["warmup"]):
            settled_step_run(w, w.port(index), centre(), step, late_at, delay, jitter)
            index += 1

    # warm-up samples at thr and one beyond, either side of m
    w.section("warmup_threshold")
    for k, floor in ((16, 20 * NS), (13, 20 * NS + 1)):
        w.config(**dict(RESET_LIKE, k=k, floor=floor))
        for index in range(8):
            port = w.port(index)
            w.restart(port)
            w.sample(port, centre())
            rec = w.gate.records[port]
            for count in range(1, RESET_LIKE["warmup"]):
                thr = w.gate.threshold(rec.dev)
                beyond = (count + index) % 2
                offset = thr + beyond
                if (count + index // 2) % 2:
                    offset = -offset
                res = w.sample(port, rec.median + offset)
                assert res.accept != bool(beyond)

    # drifts of 3 us and 200 us per sample from the start are never followed
    w.section("warmup_far")
    w.config(**RESET_LIKE)
    for index, drift in enumerate((3_000 * NS, -3_000 * NS, 200_000 * NS, -200_000 * NS)):
        port = w.fresh(index)
        for n in range(40):
            res = w.sample(port, on_time(n * drift, jitter))
            assert res.accept == (n == 0) and not res.real_step


def gate_random(w, rng, count):
    w.section("random")
    centres = [rng.randrange(-m.OFS_HALF, m.OFS_HALF) for _ in range(w.ports)]
    sigma = [rng.choice((1, 10, 100, 2_000)) * NS for _ in range(w.ports)]

    def random_config():
        w.config(k=rng.choice((0, 4, 12, 16, 24, 40, 255, rng.randrange(256))),
                 warmup=rng.choice((0, 1, 2, 4, 8, 16, rng.randrange(256))),
                 run_len=rng.randrange(2, 16),
                 floor=rng.choice((0, rng.randrange(1 << 16), rng.randrange(1 << 26),
                                   rng.randrange(1 << 32))),
                 run_tol=rng.choice((0, rng.randrange(1 << 20), rng.randrange(1 << 28),
                                     rng.randrange(1 << 32))),
                 d_init=rng.choice((0, 1, rng.randrange(1 << 20), rng.randrange(1 << 32))))

    random_config()
    for _ in range(count):
        roll = rng.random()
        port = rng.randrange(w.ports)
        if roll < 0.01:
            random_config()
        elif roll < 0.02:
            w.restart(port)
        elif roll < 0.03:
            delta = rng.choice((rng.randrange(-(1 << 30), 1 << 30),
                                rng.randrange(-m.OFS_HALF, m.OFS_HALF)))
            w.adjust(delta)
            centres = [m.wrap(c - delta) for c in centres]
        elif roll < 0.035:
            w.reset()
        else:
            if rng.random() < 0.01:
                centres[port] = m.wrap(centres[port] + rng.randrange(-(1 << 40), 1 << 40))
            if rng.random() < 0.002:
                centres[port] = m.wrap(centres[port] + rng.randrange(-m.OFS_HALF, m.OFS_HALF))
            noise = int(rng.gauss(0, sigma[port]))
            if rng.random() < 0.08:
                noise += rng.choice((1, -1)) * rng.randrange(1, 1 << rng.randrange(20, 49))
            w.sample(port, centres[port] + noise)


class LoopWriter:
    """Drives the loop model and records every request with its expected result."""

    def __init__(self, lines):
        self.lines = lines
        self.loop = m.LoopFilter()

    def section(self, name):
        self.lines.append(f"T {name}")
        self.reset()

    def reset(self):
        self.loop.reset()
        self.lines.append("X")

    def config(self, kp_acq=None, ki_acq=None, kp_trk=None, ki_trk=None, clamp=None):
        cfg = self.loop.cfg
        if kp_acq is not None:
            cfg.kp_acq = m.Gain(*kp_acq)
        if ki_acq is not None:
            cfg.ki_acq = m.Gain(*ki_acq)
        if kp_trk is not None:
            cfg.kp_trk = m.Gain(*kp_trk)
        if ki_trk is not None:
            cfg.ki_trk = m.Gain(*ki_trk)
        if clamp is not None:
            cfg.clamp = clamp
        gains = (cfg.kp_acq, cfg.ki_acq, cfg.kp_trk, cfg.ki_trk)
        text = " ".join(f"{g.mant} {g.shift}" for g in gains)
        self.lines.append(f"C {text} {cfg.clamp}")

    def request(self, op, track=0, u=0, load=0):
        res = self.loop.request(op, track, u, load)
        self.lines.append(f"Q {op} {int(track)} {u} {load} {res.freq} {res.integ} "
                          f"{int(res.clamp_hi)} {int(res.clamp_lo)}")
        return res

    def update(self, u, track=0):
        return self.request(m.LOOP_UPDATE, track, u, 0)

    def load(self, value):
        return self.request(m.LOOP_LOAD, 0, 0, value)

    def switch(self, track):
        return self.request(m.LOOP_SWITCH, track, 0, 0)


def loop_directed(w):
    w.section("update")
    w.config(kp_acq=(0x8000, 20), ki_acq=(0x8000, 28), kp_trk=(0x8000, 22),
             ki_trk=(0x8000, 32), clamp=m.CLAMP_MAX)
    for u in (0, 1, -1, 100 * NS, -100 * NS, 12_345, -12_345, 1 << 20, -(1 << 20)):
        w.update(u)
    for u in (5 * NS, -3 * NS, 7):
        w.update(u, track=1)

    w.section("clamp")
    w.config(kp_acq=(0xFFFF, 8), ki_acq=(0xFFFF, 16), clamp=1_000_000)
    res = w.update(1 << 40)
    assert res.clamp_hi
    w.update(1 << 40)
    w.update(1 << 30)
    res = w.update(-(1 << 40))
    assert res.clamp_lo
    w.update(-(1 << 40))
    w.update(-(1 << 20))
    w.update(0)
    # at hi with dI < 0 the integrator still moves
    w.load(m.INTEG_MAX)
    w.config(kp_acq=(0xFFFF, 0), ki_acq=(1, 40))
    w.update(-(1 << 20))
    w.update(-(1 << 20))
    w.load(m.INTEG_MIN)
    w.update(1 << 20)
    w.config(clamp=0)
    w.update(1)
    w.update(-1)
    w.update(0)
    w.config(clamp=m.CLAMP_MAX)
    w.update(m.U_MAX)
    w.update(m.U_MIN)

    # a programmed clamp above the 200 ppm pull-in range
    w.section("clamp_over")
    w.config(kp_acq=(0xFFFF, 8), ki_acq=(0xFFFF, 16), clamp=(1 << 29) - 1)
    w.update(m.U_MAX)
    w.update(m.U_MIN)
    w.load(m.INTEG_MAX)
    w.load(m.INTEG_MIN)
    for clamp in (m.CLAMP_MAX + 1, m.CLAMP_MAX):
        w.config(clamp=clamp)
        for value in (m.CLAMP_MAX << 32, (m.CLAMP_MAX << 32) + 1, -(m.CLAMP_MAX << 32),
                      -(m.CLAMP_MAX << 32) - 1):
            w.load(value)
        w.update(1 << 20)

    w.section("load")
    w.config(kp_acq=(0x4000, 18), ki_acq=(0x4000, 30), kp_trk=(0x4000, 21),
             ki_trk=(0x4000, 34), clamp=366_503_876)
    for value in (0, 1, -1, 12_345 << 32, -(12_345 << 32) - 5, m.CLAMP_MAX << 32,
                  (m.CLAMP_MAX << 32) + 1, -(m.CLAMP_MAX << 32) - 1, m.INTEG_MAX, m.INTEG_MIN,
                  m.free_run_integ(m.FREQ_NOM + 50_000), m.free_run_integ(m.FREQ_NOM - 1)):
        w.load(value)
        w.update(1_000 * NS)
    w.update(77 * NS)
    w.load(5 << 32)
    w.switch(1)
    w.switch(0)

    w.section("switch")
    w.config(kp_acq=(0xC000, 16), ki_acq=(0x8000, 30), kp_trk=(0x3000, 20),
             ki_trk=(0x8000, 34), clamp=m.CLAMP_MAX)
    w.update(300 * NS)
    w.switch(1)
    w.update(-40 * NS, track=1)
    w.switch(0)
    w.switch(0)
    w.update(17 * NS, track=0)
    w.switch(1)
    w.switch(1)
    w.update(-(1 << 30), track=1)
    w.switch(0)
    # P saturated at 2^40 with one set and 0 with the other
    w.config(kp_acq=(0xFFFF, 0), kp_trk=(0, 0), ki_acq=(0, 0), ki_trk=(0, 0))
    w.update(1 << 30)
    w.switch(1)
    w.switch(0)
    w.update(-(1 << 30))
    w.switch(1)

    # gain writes between an update and the switches after it
    w.section("switch_kp")
    w.config(kp_acq=(0xC000, 16), ki_acq=(0x8000, 30), kp_trk=(0x3000, 20),
             ki_trk=(0x8000, 34), clamp=m.CLAMP_MAX)
    w.update(300 * NS)
    w.config(kp_acq=(0xC400, 16))  # set of the last update, mantissa
    w.switch(1)
    w.update(-40 * NS, track=1)
    w.config(kp_trk=(0x3000, 21))  # set of the last update, shift
    w.switch(0)
    w.config(kp_acq=(0xC400, 17))
    w.switch(0)
    w.switch(1)
    w.config(kp_trk=(0x3000, 21))  # rewrite, same value
    w.switch(0)
    w.config(kp_trk=(0x1000, 19))  # other set
    w.switch(1)
    w.config(kp_trk=(0x2000, 19))
    w.config(kp_trk=(0x1000, 19))  # changed and restored
    w.switch(0)
    w.config(kp_acq=(0x6200, 16))  # same gain, other encoding
    w.switch(1)
    w.config(kp_trk=(0xFFFF, 1))
    w.update(m.U_MIN, track=1)
    w.config(kp_trk=(0xFFFF, 0))  # P saturated with either Kp
    w.switch(0)
    w.update(1, track=0)
    w.config(kp_acq=(0x0001, 63))  # P is 0 with either Kp
    w.switch(1)
    w.config(kp_trk=(0x5555, 20))
    w.load(9 << 32)
    w.switch(0)
    w.update(0)
    w.config(kp_acq=(0x1234, 18))
    w.switch(1)
    w.update(5 * NS, track=1)
    w.config(kp_acq=(0x4321, 18))
    w.reset()
    w.config(kp_trk=(0x4000, 18))
    w.switch(1)

    # the last input behind the switch
    w.section("switch_last")
    w.config(kp_acq=(0xC000, 16), ki_acq=(0x8000, 30), kp_trk=(0x3000, 20),
             ki_trk=(0x8000, 34), clamp=m.CLAMP_MAX)
    for _ in range(40):
        w.update(20 * NS)
    w.update(28 * NS)  # late last sample
    w.switch(1)
    for _ in range(8):
        w.update(-3 * NS, track=1)
    w.switch(0)
    for u in (-1, -15, -16, -17, 1, 15, 16, 17):
        w.reset()
        w.update(u)
        w.update(u)
        w.switch(1)
    w.reset()
    for u in (m.U_MIN, m.U_MIN, m.U_MAX, m.U_MAX, m.U_MIN):
        w.update(u)
    w.switch(1)
    w.switch(0)
    w.update(5 * NS)
    w.load(-(3 << 32))
    w.switch(1)
    w.update(-7 * NS, track=1)
    w.switch(0)

    # switches at the clamp and with P at its limit
    w.config(kp_acq=(1, 0), ki_acq=(0, 0), kp_trk=(4, 0), ki_trk=(0, 0), clamp=100)
    for sign in (1, -1):
        w.load(sign * (90 << 32))
        w.update(sign * 320)
        w.switch(1)
        w.switch(0)
    w.reset()
    w.config(kp_acq=(0xFFFF, 0), kp_trk=(0, 0), clamp=m.CLAMP_MAX)
    for _ in range(20):
        w.update(m.U_MAX)
    w.switch(1)
    w.switch(0)
    w.switch(1)
    for _ in range(40):
        w.update(m.U_MIN, track=1)
    w.switch(0)
    w.switch(1)

    w.section("switch_keeps_integ")
    w.config(kp_acq=(0xC000, 16), ki_acq=(0x8000, 30), kp_trk=(0x3000, 20),
             ki_trk=(0x8000, 34), clamp=m.CLAMP_MAX)
    # 20 us puts F on the clamp with the ACQUIRE Kp only, 2^40 with either
    for track in (0, 1):
        for u in (3 * NS, -3 * NS, 2_000 * NS, -2_000 * NS, 20_000 * NS, -20_000 * NS,
                  1 << 40, -(1 << 40), 1, -1):
            w.update(u, track)
            w.switch(1 - track)
            w.switch(1 - track)
            w.switch(track)
    # I near the clamp, so a small P of either sign crosses it
    for sign in (1, -1):
        w.load(sign * ((m.CLAMP_MAX - 1_000) << 32))
        w.update(sign * 300 * NS, track=1)
        w.switch(0)
        w.switch(1)
        w.update(-sign * 300 * NS, track=0)
        w.switch(1)
        w.switch(0)
    # after a load the last input is 0
    for value in (5 << 32, -(5 << 32) - 7, (m.CLAMP_MAX << 32) + 1, m.INTEG_MIN):
        w.update(20_000 * NS)
        w.load(value)
        w.switch(1)
        w.switch(0)
        w.update(-40 * NS, track=1)
        w.switch(0)
    # a narrow clamp, with I on it from the updates
    w.config(clamp=1_000_000)
    for sign in (1, -1):
        for _ in range(3):
            w.update(sign * 20_000 * NS)
        w.switch(1)
        w.update(sign * 7 * NS, track=1)
        w.switch(0)
        w.switch(1)
    w.reset()
    w.switch(1)
    w.switch(0)

    w.section("shifts")
    for shift in (0, 1, 31, 32, 33, 47, 48, 62, 63):
        w.config(kp_acq=(0xFFFF, shift), ki_acq=(0xFFFF, shift), kp_trk=(1, shift),
                 ki_trk=(1, shift), clamp=m.CLAMP_MAX)
        for u in (m.U_MAX, m.U_MIN, 1, -1, 0xFFFF, -0x10000):
            w.load(0)
            w.update(u)
            w.update(u, track=1)
            w.switch(0)
    w.config(kp_acq=(0, 0), ki_acq=(0, 0))
    w.update(m.U_MAX)

    w.section("reset")
    w.config(kp_acq=(0x8000, 16), ki_acq=(0x8000, 24), kp_trk=(0x8000, 18),
             ki_trk=(0x8000, 30), clamp=m.CLAMP_MAX)
    w.update(2_000 * NS, track=1)
    w.reset()
    w.switch(0)
    w.update(-2_000 * NS)
    w.reset()
    w.switch(1)


def loop_random(w, rng, count):
    w.section("random")

    def gain():
        return (rng.choice((0, 1, 0xFFFF, rng.randrange(1 << 16))),
                rng.choice((0, 63, rng.randrange(64), rng.randrange(12, 40))))

    def random_config():
        w.config(kp_acq=gain(), ki_acq=gain(), kp_trk=gain(), ki_trk=gain(),
                 clamp=rng.choice((0, 1, m.CLAMP_MAX, rng.randrange(m.CLAMP_MAX + 1),
                                   rng.randrange(1 << 16))))

    def random_u():
        width = rng.randrange(0, 49)
        mag = rng.randrange(1 << width) if width else 0
        u = -mag if rng.random() < 0.5 else mag
        return m.saturate(u, m.U_MIN, m.U_MAX)

    random_config()
    for _ in range(count):
        roll = rng.random()
        if roll < 0.02:
            random_config()
        elif roll < 0.025:
            w.reset()
        elif roll < 0.06:
            width = rng.randrange(0, 65)
            value = rng.randrange(1 << width) if width else 0
            w.load(m.saturate(value if rng.random() < 0.5 else -value, m.INTEG_MIN, m.INTEG_MAX))
        elif roll < 0.12:
            w.switch(rng.randrange(2))
        else:
            w.update(random_u(), track=rng.randrange(2))


def write(path, command, lines, legend):
    with open(os.path.join(REPO, path), "w", encoding="ascii") as out:
        out.write(f"# generated by dv/model/gen_vectors.py: {command}\n")
        for text in legend:
            out.write(f"# {text}\n")
        for line in lines:
            out.write(line + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gate-count", type=int, default=4000)
    parser.add_argument("--loop-count", type=int, default=4000)
    parser.add_argument("--ports", type=int, nargs="*", default=[2],
                        help="port counts below eight to write gate vectors for")
    args = parser.parse_args()
    for ports in args.ports:
        if ports not in (2, 4):
            parser.error("--ports takes 2 or 4")
    command = (f"python3 dv/model/gen_vectors.py --seed {args.seed} "
               f"--gate-count {args.gate_count} --loop-count {args.loop_count} "
               f"--ports {' '.join(str(ports) for ports in args.ports)}")

    gate_legend = [
        "P ports: port count of the build the vectors are made for",
        "T name: section, X: reset, C k warmup run_len floor run_tol d_init",
        "Q op port value accept live real_step: request and response (flags of samples only)",
        "M port mean: offset mean read back after the request above",
    ]
    rng = random.Random(args.seed)
    gate_lines = []
    writer = GateWriter(gate_lines)
    gate_directed(writer)
    gate_warmup_directed(writer)
    gate_random(writer, rng, args.gate_count)
    write(GATE_FILE, command, gate_lines, gate_legend)
    outputs = [(GATE_FILE, gate_lines)]

    # Smaller builds draw from their own generator, so the eight-port and loop filter
    # vectors stay the same whatever port counts are asked for
    for ports in args.ports:
        lines = []
        writer = GateWriter(lines, ports)
        gate_directed(writer)
        gate_warmup_directed(writer)
        gate_random(writer, random.Random(args.seed * 100 + ports), args.gate_count)
        path = GATE_PORTS_FILE.format(ports=ports)
        write(path, command, lines, gate_legend)
        outputs.append((path, lines))

    loop_lines = []
    writer = LoopWriter(loop_lines)
    loop_directed(writer)
    loop_random(writer, rng, args.loop_count)
    write(LOOP_FILE, command, loop_lines, [
        "T name: section, X: reset, C kp_acq ki_acq kp_trk ki_trk (mant shift each) clamp",
        "Q op track u load freq integ clamp_hi clamp_lo: request and response",
    ])

    for path, lines in outputs + [(LOOP_FILE, loop_lines)]:
        requests = sum(1 for line in lines if line.startswith("Q"))
        print(f"{path}: {requests} requests, {len(lines)} lines")


if __name__ == "__main__":
    main()
