#!/usr/bin/env python3
"""Failover build-out error of the bit-exact servo model, over many failovers."""

import argparse
import math
import os
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dnd_model as m  # noqa: E402
from check_bandwidth import ZETA, design_gains  # noqa: E402

CYCLES_PER_NS = 0.6
LSB_PER_NS = 1 << m.FRAC_W
RAW_PER_NS = 1 << m.OFS_FRAC_W
SECOND_LSB = m.NS_PER_SEC << m.FRAC_W

# Two masters 1,003 ns apart, both +40 ppm, at 65,536 updates per second
RATE = 65_536
INTERVAL_NS = Fraction(m.NS_PER_SEC, RATE)
TICK_CYCLES = Fraction(600_000_000, RATE)
PPM = 40
OFFSET_NS = 1_003
# the standby master's link is longer, and its path delay is programmed
PATH_NS = (0, 800)
JITTER_NS = 8.0
# both gain sets for 1/64 of the update rate, damped at 1.0 (ACQUIRE) and 1/sqrt(2) (TRACK)
ACQUIRE_ZETA = 1.0

# Selector settings (SEL_CTRL QUALIFY and LOSS)
QUALIFY = 4
LOSS = 3
SILENT_AFTER = 60

# cycles from the arrival strobe until the new word drives the time, as in the float twin
WORD_LATENCY = 70

LIMIT_NS = 4.0


class Counter:
    """Our time in 2^-40 ns, one word per cycle, with words that take effect later."""

    def __init__(self, value):
        self.value = value
        self.cycle = 0
        self.freq = m.FREQ_NOM
        self.words = []

    def advance(self, cycle):
        while self.words and self.words[0][0] <= cycle:
            at, word = self.words.pop(0)
            self.value += self.freq * (at - self.cycle)
            self.cycle = at
            self.freq = word
        self.value += self.freq * (cycle - self.cycle)
        self.cycle = cycle

    def stamp(self, cycle):
        self.advance(cycle)
        sec, rest = divmod(self.value, SECOND_LSB)
        return sec, rest >> m.FRAC_W, (rest >> (m.FRAC_W - 16)) & 0xFFFF

    def word(self, cycle, freq):
        self.words.append((cycle + WORD_LATENCY, freq))


class Selector:
    """Qualification and loss of the source selector, for ports that stay enabled."""

    def __init__(self, ports):
        self.state = [m.PORT_QUALIFYING] * ports
        self.count = [0] * ports
        self.live = [False] * ports
        self.missed = [0] * ports

    def update(self, port, live):
        if self.state[port] not in (m.PORT_QUALIFYING, m.PORT_STANDBY, m.PORT_SELECTED):
            return
        if live:
            self.live[port] = True
        if self.state[port] == m.PORT_QUALIFYING:
            self.count[port] = self.count[port] + 1 if live else 0
            if self.count[port] >= QUALIFY:
                self.state[port] = m.PORT_STANDBY

    def tick(self):
        for port, state in enumerate(self.state):
            if state not in (m.PORT_QUALIFYING, m.PORT_STANDBY, m.PORT_SELECTED):
                continue
            self.missed[port] = 0 if self.live[port] else self.missed[port] + 1
            self.live[port] = False
            if self.missed[port] >= LOSS:
                self.state[port] = m.PORT_FAILED


def gain_word(gain):
    return (gain.shift << 16) | gain.mant


def new_servo():
    servo = m.Servo(ports=2)
    kp_acq, ki_acq = design_gains(RATE, 1 / 64, ACQUIRE_ZETA)
    kp_trk, ki_trk = design_gains(RATE, 1 / 64, ZETA)
    for name, value in (("KP_ACQ", gain_word(kp_acq)), ("KI_ACQ", gain_word(ki_acq)),
                        ("KP_TRK", gain_word(kp_trk)), ("KI_TRK", gain_word(ki_trk)),
                        ("PATH_DELAY[1]", PATH_NS[1] * RAW_PER_NS)):
        servo.regs.write(name, value)
    servo.sync_config()
    return servo


def arrivals(rng, port, master_start, updates):
    """Arrival cycles and master times (whole ns) of one master's messages.

    Both masters launch on the same grid of their own time, port 1's master 1,003 ns
    ahead of port 0's, and run 40 ppm fast against our nominal clock.
    """
    ratio = 1 + Fraction(PPM, 10**6)
    ahead = OFFSET_NS if port else 0
    out = []
    for k in range(updates):
        launch = master_start + math.floor(k * INTERVAL_NS) + 2_000
        true_ns = (launch - master_start - ahead) / ratio + PATH_NS[port]
        arrival = float(true_ns) + rng.uniform(-JITTER_NS, JITTER_NS)
        out.append((math.ceil(arrival * CYCLES_PER_NS), port, launch))
    return out


def apply_outputs(servo, counter, out, cycle):
    """Frequency words and steps of the servo's expected events, with the step's adjust."""
    for exp in out:
        if exp.kind == "FREQ":
            counter.word(cycle, exp.fields[0])
    for exp in out:
        if exp.kind == "STEP":
            counter.advance(cycle)
            counter.value += m.step_to_frac40(exp.fields)
            servo.step_taken(exp.fields)
            servo.bus_step((servo.epoch + 1) % 4, [])


def failover(rng):
    """One run from reset to the failover: the PBO change (ns), the mode it was made in and
    whether the first selection stepped."""
    servo = new_servo()
    selector = Selector(2)
    master_start = 5 * m.NS_PER_SEC + int(rng.integers(0, m.NS_PER_SEC))
    offset = int(rng.integers(-m.NS_PER_SEC // 2, m.NS_PER_SEC // 2)) * LSB_PER_NS
    counter = Counter(master_start * LSB_PER_NS + offset)

    updates = SILENT_AFTER + 40
    events = arrivals(rng, 0, master_start, updates) + arrivals(rng, 1, master_start, updates)
    phase = Fraction(int(rng.integers(0, 1 << 16)), 1 << 16) * TICK_CYCLES
    events += [(math.floor(phase + j * TICK_CYCLES), None, j) for j in range(updates)]
    events.sort(key=lambda event: (event[0], event[1] is None))

    ticks_since_start = None
    stepped = False
    for cycle, port, value in events:
        # Ticks: loss, the start of the servo once both ports stand by, and the failover
        if port is None:
            selector.tick()
            if ticks_since_start is not None:
                ticks_since_start += 1
            elif all(state == m.PORT_STANDBY for state in selector.state):
                ticks_since_start = 0
                out = []
                servo.commit(0, out)
                selector.state[0] = m.PORT_SELECTED
                apply_outputs(servo, counter, out, cycle)
                stepped = any(exp.kind == "STEP" for exp in out)
            if selector.state[0] == m.PORT_FAILED:
                if selector.state[1] != m.PORT_STANDBY or servo.src != 0:
                    raise RuntimeError(f"port states {selector.state} at the failover")
                mode = servo.mode
                before = m.pbo_to_raw(servo.pbo)
                servo.commit(1, [])
                return (m.pbo_to_raw(servo.pbo) - before) / RAW_PER_NS, mode, stepped
            continue

        # Messages
        if port == 0 and ticks_since_start is not None and ticks_since_start >= SILENT_AFTER:
            continue
        payload = m.make_time_payload(ns=value % m.NS_PER_SEC,
                                      sec_low=(value // m.NS_PER_SEC) % 16)
        out = []
        servo.time_message(port, m.decode_payload(payload), counter.stamp(cycle), out)
        selector.update(port, next(exp.fields[1] for exp in out if exp.kind == "GRSP"))
        apply_outputs(servo, counter, out, cycle)
    raise RuntimeError("no failover within the run")


def measure(count, seed):
    rng = np.random.default_rng(seed)
    moves = np.empty(count)
    modes = [0] * 4
    stepped = 0
    for index in range(count):
        change, mode, step = failover(rng)
        moves[index] = change - OFFSET_NS
        modes[mode] += 1
        stepped += step
    return moves, modes, stepped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--failovers", type=int, default=2_000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    moves, modes, stepped = measure(args.failovers, args.seed)
    over = int(np.sum(np.abs(moves) > LIMIT_NS))
    worst = float(np.max(np.abs(moves)))
    rms = float(np.sqrt(np.mean(moves**2)))
    print(f"{args.failovers} failovers at {RATE} updates/s, {PPM} ppm, masters {OFFSET_NS} ns "
          f"apart, jitter +/-{JITTER_NS} ns (seed {args.seed})")
    print(f"first selection stepped in {stepped}, failovers in ACQUIRE {modes[m.MODE_ACQUIRE]}, "
          f"in TRACK {modes[m.MODE_TRACK]}")
    print(f"output move (PBO change less {OFFSET_NS} ns): {over} over {LIMIT_NS} ns, "
          f"rms {rms:.3f} ns, worst {worst:.3f} ns, mean {float(np.mean(moves)):+.3f} ns")
    ok = over == 0
    print("failover check", "PASSED" if ok else "FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
