#!/usr/bin/env python3
"""Replays a top-level trace through the reference model and checks it per update."""

import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dnd_model as m  # noqa: E402

FIELD_COUNTS = {
    "CFG": 2, "TICK": 0, "BUS_STEP": 4, "MSG": 6, "PD": 3, "GREQ": 3, "GRSP": 3, "LREQ": 4,
    "LRSP": 4, "FREQ": 1, "STEP": 3, "SEL": 7, "STATE": 2, "MODE": 3, "HOLD": 5, "TE": 2,
    "HSAMP": 1, "HLEVEL": 3,
}
# kinds whose every occurrence the model predicts; one it did not expect is a mismatch
PREDICTED = {"PD", "GREQ", "GRSP", "LREQ", "LRSP", "STEP", "HSAMP"}

# Replay order of the events of one clock (see trace_format.rst, "Events of one clock"):
# responses and transfers that finish earlier requests come before new requests, the
# selector and mode lines before the next message, and estimates after it.
REPLAY_ORDER = ("CFG", "TICK", "BUS_STEP", "PD", "GRSP", "LRSP", "FREQ", "STEP", "GREQ",
                "LREQ", "SEL", "STATE", "MODE", "HLEVEL", "HSAMP", "MSG", "HOLD", "TE")
REPLAY_RANK = {kind: rank for rank, kind in enumerate(REPLAY_ORDER)}

# TE is the time error modulo 16 s, in ps
TE_SPAN_PS = 16 * 10**12

# request to response, in cycles; loop filter figures from m.LOOP_LATENCY
# GATE_ADJUST walks one record per port after a six-cycle pipeline
GATE_ADJUST_BASE = 6


def gate_latency(ports):
    return {m.GATE_SAMPLE: 11, m.GATE_RESTART: 1, m.GATE_ADJUST: GATE_ADJUST_BASE + ports}

# Latest holdover estimates: the first after a freeze may wait for a block mean (140),
# a solve (220) and the estimate itself (120), one after a tick for 12 cycles.
FREEZE_EST_CYCLES = 140 + 220 + 120
TICK_EST_CYCLES = 12
MESSAGE_STEPS = ("real step", "seconds check")
# a software step written this close before a queue transfer may wait for the next boundary
STEP_RACE_CYCLES = 3


class TraceError(Exception):
    pass


def unused_fields(kind, fields):
    """Indices of the fields that carry no value for this event (written as 0)."""
    if kind == "GREQ":
        return {m.GATE_RESTART: (2,), m.GATE_ADJUST: (1,)}.get(fields[0], ())
    if kind == "LREQ":
        return {m.LOOP_UPDATE: (3,), m.LOOP_LOAD: (1, 2), m.LOOP_SWITCH: (2, 3)}.get(fields[0], ())
    if kind == "HOLD":
        return () if fields[2] else (3,)
    if kind == "SEL":
        return () if fields[0] else (1, 2, 3, 4)
    return ()


def parse(line, number, notes=None):
    """Parse one line. An undriven unused field written as x is taken as 0 and noted."""
    words = line.split()
    if len(words) < 2:
        raise TraceError(f"line {number}: too short")
    kind = words[1]
    if kind not in FIELD_COUNTS:
        raise TraceError(f"line {number}: unknown kind {kind}")
    if len(words) - 2 != FIELD_COUNTS[kind]:
        raise TraceError(f"line {number}: {kind} needs {FIELD_COUNTS[kind]} fields")
    try:
        clock = int(words[0])
        if kind == "CFG":
            return clock, kind, (words[2], int(words[3]))
        fields = tuple(None if w.lower() == "x" else int(w) for w in words[2:])
    except ValueError as exc:
        raise TraceError(f"line {number}: {exc}") from exc
    undriven = [index for index, value in enumerate(fields) if value is None]
    if undriven:
        if 0 in undriven or (kind == "HOLD" and 2 in undriven) or (kind == "SEL" and 0 in undriven):
            raise TraceError(f"line {number}: undriven field in {kind}")
        unused = unused_fields(kind, fields)
        used = [index for index in undriven if index not in unused]
        if used:
            raise TraceError(f"line {number}: {kind} field {used[0]} undriven")
        if notes is not None:
            notes.append(f"line {number}: {kind} unused field {undriven[0]} written as x, "
                         f"not 0")
        fields = tuple(0 if value is None else value for value in fields)
    return clock, kind, fields


class Checker:
    def __init__(self, max_report, drift_en=True, ports=8):
        self.servo = m.Servo(ports)
        self.gate_latency = gate_latency(ports)
        self.hold = m.HoldoverMemory(drift_en)
        self.expected = []
        self.matches = 0
        self.mismatches = []
        self.not_covered = []
        self.updates = 0
        self.max_report = max_report
        self.last_lrsp = None
        self.freq_owed = False
        self.loop_request = None
        self.loop = m.LoopFilter()
        self.gate_request = None
        self.commit_pending = False
        self.commit_clock = None
        self.mode_waiting = []
        self.pending = []
        self.source_failed = None
        self.source_fail_clock = None
        self.loaded_free = self.servo.regs.free_freq()
        self.state_since = [0] * self.servo.ports
        self.msg_line = None
        self.te = []
        self.line = 0
        self.clock = None
        self.hold_levels = (0, 0, 0)
        self.hold_events = {}
        self.estimates = []

    # Reporting

    def mismatch(self, text):
        self.mismatches.append(f"line {self.line}: {text}")

    def uncovered(self, text):
        self.not_covered.append(f"line {self.line}: {text}")

    def compare(self, kind, seen, want, why):
        for index, (a, b) in enumerate(zip(seen, want)):
            if b is not None and a != b:
                self.mismatch(f"{kind} ({why}) field {index}: expected {want} seen {seen}")
                return False
        self.matches += 1
        return True

    # Expectations

    def find(self, kind, op=None):
        for index, exp in enumerate(self.expected):
            if exp.kind == kind and (op is None or exp.fields[0] == op):
                return index
        return None

    def take(self, kind, seen, op=None):
        index = self.find(kind, op)
        if index is None and op is not None:
            index = self.find(kind)
        if index is not None:
            exp = self.expected.pop(index)
            return self.compare(kind, seen, exp.fields, exp.why)
        if kind in PREDICTED:
            self.mismatch(f"{kind} {seen} not expected by the model")
        else:
            self.uncovered(f"{kind} {seen}")
        return False

    def stamp(self):
        for exp in self.expected:
            if exp.clock is None:
                exp.clock = self.clock

    def close_segment(self, final=False):
        carried = []
        for exp in self.expected:
            if (not final and exp.kind == "STEP" and exp.why == "software step"
                    and self.clock - exp.clock <= STEP_RACE_CYCLES):
                carried.append(exp)
            elif not final and exp.clock == self.clock:
                # raised in the clock of the queue transfer: due at the next boundary
                carried.append(exp)
            elif exp.required:
                self.mismatch(f"missing {exp.kind} {exp.fields} ({exp.why}) for the message "
                              f"at line {self.msg_line}")
        self.expected = carried
        if self.source_failed is not None:
            self.mismatch("current source left SELECTED with neither a switchover nor holdover")
            self.source_failed = None

    def message_steps_first(self):
        """Boundary action 0 comes ahead of a software step still waiting."""
        steps = [exp for exp in self.expected if exp.kind == "STEP"]
        if len(steps) < 2:
            return
        order = sorted(steps, key=lambda exp: exp.why not in MESSAGE_STEPS)
        slots = [index for index, exp in enumerate(self.expected) if exp.kind == "STEP"]
        for index, exp in zip(slots, order):
            self.expected[index] = exp

    # Events

    def on_cfg(self, name, value):
        servo = self.servo
        regs = servo.regs
        if name.startswith("STEP_") and servo.sw_step_busy:
            # refused with SLVERR while a software step is pending
            return
        if name == "STEP_SEC_HI":
            regs.write(name, value)
            servo.software_step(self.expected)
            return
        if name == "COMMAND":
            if value & 2:
                servo.pbo = (0, 0, 0)
            return
        before_enable = regs["CTRL"] & 1
        regs.write(name, value)
        servo.sync_config()
        if name == "CTRL" and before_enable and not value & 1 and servo.mode != m.MODE_FREE_RUN:
            self.expected.append(m.Expected("SEL", (0, None, None, None, None, 0, 1),
                                            "servo disabled"))
            servo.disable(self.expected)
            self.loaded_free = regs.free_freq()
        if name == "FREE_FREQ_HI" and servo.mode == m.MODE_FREE_RUN:
            word = regs.free_freq()
            if word != self.loaded_free:
                servo.load(m.free_run_integ(word), self.expected, "free-run word")
                self.loaded_free = word

    def on_bus_step(self, fields):
        epoch, sec, ns, frac = fields
        servo = self.servo
        want_epoch = (servo.epoch + 1) % 4
        flight = servo.step_in_flight
        self.compare("BUS_STEP", (epoch, sec, ns, frac),
                     (want_epoch,) + (flight[0] if flight else (None,) * 3), "step on the bus")
        if flight is None:
            self.mismatch("step on the bus with no step taken by the counter")
        servo.bus_step(epoch, self.expected)

    def on_msg(self, fields):
        self.close_segment()
        self.msg_line = self.line
        port, payload, sec, ns, frac, epoch = fields
        servo = self.servo
        msg = m.decode_payload(payload)
        stamp = (sec, ns, frac)
        if epoch != servo.epoch:
            return
        if servo.state[port] == m.PORT_DISABLED:
            return
        if msg.kind == 1:
            servo.seconds_message(port, msg, stamp, self.expected)
        elif msg.kind == 0:
            self.updates += 1
            servo.time_message(port, msg, stamp, self.expected)
        else:
            self.uncovered(f"message of type {msg.kind} reached the servo")
        self.message_steps_first()

    def on_greq(self, fields):
        op, port, value = fields
        if self.gate_request is not None:
            self.mismatch(f"GREQ {fields} while a gate request is outstanding")
        self.gate_request = (op, self.clock)
        if op == m.GATE_RESTART:
            for exp in self.expected:
                if exp.kind == "STEP" and exp.why in MESSAGE_STEPS:
                    self.mismatch(f"restart of port {port} ahead of the {exp.why} STEP")
                    break
            waiting = [exp.fields[1] for exp in self.expected
                       if exp.kind == "GREQ" and exp.fields[0] == m.GATE_RESTART
                       and exp.clock < self.clock - 2]
            if waiting and min(waiting) < port:
                self.mismatch(f"restart of port {port} ahead of port {min(waiting)}")
            for index, exp in enumerate(self.expected):
                if exp.kind == "GREQ" and exp.fields[:2] == (m.GATE_RESTART, port):
                    del self.expected[index]
                    self.matches += 1
                    return
            self.mismatch(f"GREQ {fields} not expected by the model")
            return
        self.take("GREQ", fields, op)

    def on_grsp(self, fields):
        if self.gate_request is None:
            self.mismatch(f"GRSP {fields} with no gate request")
        else:
            op, clock = self.gate_request
            self.gate_request = None
            self.check_latency("gate", op, clock, self.gate_latency)
            if op != m.GATE_SAMPLE:
                return
        self.take("GRSP", fields)

    def check_latency(self, unit, op, clock, table):
        want = table.get(op)
        seen = self.clock - clock
        if want is None:
            self.mismatch(f"{unit} request with unknown op {op}")
        elif seen != want:
            self.mismatch(f"{unit} op {op} answered after {seen} cycles, expected {want}")
        else:
            self.matches += 1

    def on_lreq(self, fields):
        op, track, u, load = fields
        if self.loop_request is not None:
            self.mismatch(f"LREQ {fields} while the filter is busy (the request is lost)")
        if self.freq_owed:
            self.mismatch(f"LREQ {fields} before the word of the last response went to the "
                          f"counter")
        self.loop_request = (op, self.clock, m.LOOP_LATENCY.get(op))
        index = self.find("LREQ", op)
        if index is not None:
            self.quote_loop(self.expected[index].fields)
        if op == m.LOOP_UPDATE:
            self.take("LREQ", (op, track, u), op)
        elif op == m.LOOP_SWITCH:
            self.take("LREQ", (op, track, None), op)
        else:
            self.take("LREQ", (op, None, None, load), op)

    def quote_loop(self, request):
        """Form the response of a predicted request with the gains and clamp of its own
        cycle, which a register write may have changed since the message arrived."""
        op, track, u = request[:3]
        load = request[3] if op == m.LOOP_LOAD else 0
        self.loop.cfg = self.servo.regs.loop_config()
        res = self.loop.request(op, track, u, load)
        index = self.find("LRSP")
        if index is not None:
            self.expected[index].fields = (res.freq, res.integ, int(res.clamp_hi),
                                           int(res.clamp_lo))
        index = self.find("HSAMP")
        if op == m.LOOP_UPDATE and index is not None:
            self.expected[index].fields = (res.integ,)

    def sync_loop(self):
        """The servo model goes on from the loop state of the requests seen so far."""
        if self.find("LREQ") is None:
            self.servo.loop = copy.copy(self.loop)
            self.servo.loop.cfg = self.servo.regs.loop_config()

    def on_lrsp(self, fields):
        if self.loop_request is None:
            self.mismatch(f"LRSP {fields} with no loop request")
        else:
            op, clock, cycles = self.loop_request
            self.loop_request = None
            self.check_latency("loop", op, clock, {} if cycles is None else {op: cycles})
        self.last_lrsp = fields
        self.freq_owed = True
        self.take("LRSP", fields)

    def on_freq(self, fields):
        if self.last_lrsp is None:
            self.mismatch(f"FREQ {fields[0]} before any loop response")
        elif fields[0] != self.last_lrsp[0]:
            self.mismatch(f"FREQ {fields[0]} differs from the last LRSP {self.last_lrsp[0]}")
        elif not self.freq_owed:
            self.mismatch(f"FREQ {fields[0]} handed to the counter twice")
        else:
            self.matches += 1
        self.freq_owed = False
        index = self.find("FREQ")
        if index is not None:
            del self.expected[index]

    def on_step(self, fields):
        if not self.servo.step_taken(fields):
            self.mismatch(f"STEP {fields} matches no step the model requested")
        self.take("STEP", fields)

    def on_sel(self, fields):
        upd_valid, _, _, _, _, commit, deselect = fields
        if upd_valid:
            self.take("SEL", fields)
        elif deselect:
            self.take("SEL", fields)
        if commit:
            self.commit_pending = True
            self.commit_clock = self.clock

    def on_state(self, fields):
        port, state = fields
        servo = self.servo
        servo.state[port] = state
        self.state_since[port] = self.clock
        if state == m.PORT_DISABLED:
            # the servo drops the update still owed to a port disabled in the meantime
            self.expected = [exp for exp in self.expected
                             if not (exp.kind == "SEL" and exp.fields[:2] == (1, port))]
        if state == m.PORT_QUALIFYING:
            servo.gate.restart(port)
            self.expected.append(m.Expected("GREQ", (m.GATE_RESTART, port, None),
                                            "entry to QUALIFYING"))
        if state == m.PORT_SELECTED and self.commit_pending:
            self.commit_pending = False
            if self.source_failed is not None:
                servo.src = self.source_failed
                self.source_failed = None
            servo.commit(port, self.expected)
            self.commit_clock = None
            self.replay_modes()
        elif port == servo.src and state != m.PORT_SELECTED:
            if state in (m.PORT_FAILED, m.PORT_DISABLED):
                self.source_failed = port
                self.source_fail_clock = self.clock
                servo.src = None

    def on_mode(self, fields):
        if self.commit_clock is not None:
            # mode and source of a commit may change a clock before the port states do
            self.mode_waiting.append((self.line, self.check_mode, fields))
            return
        self.check_mode(fields)

    def replay_modes(self):
        """Check the MODE and holdover lines held back until the commit was applied."""
        waiting, self.mode_waiting = self.mode_waiting, []
        line = self.line
        for self.line, check, fields in waiting:
            check(fields)
        self.line = line

    def check_mode(self, fields):
        servo = self.servo
        if fields[0] == m.MODE_HOLDOVER and self.source_failed is not None:
            # a proposal seen in the cycle after the failure wins over holdover
            standby = [port for port, state in enumerate(servo.state)
                       if state == m.PORT_STANDBY
                       and self.state_since[port] <= self.source_fail_clock]
            if standby:
                self.mismatch(f"HOLDOVER entered although port {standby[0]} was STANDBY when "
                              f"the source failed")
            self.source_failed = None
            servo.source_lost(self.expected)
        index = self.find("MODE")
        if index is not None:
            exp = self.expected.pop(index)
            self.compare("MODE", fields, exp.fields, exp.why)
            return
        want = servo.mode_fields()
        if fields[0] == want[0] and fields[1] == want[1] and (not want[1] or fields[2] == want[2]):
            self.matches += 1
        else:
            self.mismatch(f"MODE {fields} but the model is in {want}")

    # Holdover memory

    def on_hold(self, fields):
        freeze, clear, est_valid, est, fill = fields
        events = self.hold_events
        if est_valid:
            self.check_estimate(est, fill)
            if self.servo.mode == m.MODE_HOLDOVER:
                self.servo.load(est, self.expected, "holdover estimate")
        if clear:
            events["clear"] = True
        if freeze:
            events["freeze"] = True
        if clear or freeze:
            if self.commit_clock is not None:
                # a clear of the commit clock is matched once the commit is applied
                self.mode_waiting.append((self.line, self.match_hold, fields))
            else:
                self.match_hold(fields)

    def match_hold(self, fields):
        freeze, clear = fields[:2]
        if clear:
            index = self.find("HCLEAR")
            if index is None:
                self.uncovered(f"HOLD clear {fields}")
            else:
                del self.expected[index]
                self.matches += 1
        if freeze:
            index = self.find("HFREEZE")
            if index is None:
                self.uncovered(f"HOLD freeze {fields}")
            else:
                del self.expected[index]
                self.matches += 1

    def check_estimate(self, est, fill):
        if not self.estimates:
            self.mismatch(f"holdover estimate {est} not expected by the model")
            return
        want, want_fill, deadline = self.estimates.pop(0)
        if self.clock > deadline:
            self.mismatch(f"holdover estimate {est} at clock {self.clock}, due by {deadline}")
        self.compare("HOLD", (est, fill), (want, want_fill), "holdover estimate")

    def on_hsamp(self, fields):
        if not self.hold_levels[0]:
            self.mismatch(f"HSAMP {fields} while hold.record is low")
        self.hold_events["sample"] = fields[0]
        self.take("HSAMP", fields)

    def on_hlevel(self, fields):
        self.hold_levels = fields

    def end_cycle(self):
        """Apply the holdover pulses of the clock just finished to the memory model."""
        events = self.hold_events
        if events:
            regs = self.servo.regs
            record, clamp_hi, clamp_lo = self.hold_levels
            current = self.last_lrsp[1] if self.last_lrsp else 0
            value = self.hold.cycle(
                bool(record), regs["HOLD_CTRL"] & 0x1F, regs["HOLD_MAX_DRIFT"],
                events.get("sample", current), sample_valid="sample" in events,
                tick=events.get("tick", False), freeze=events.get("freeze", False),
                clear=events.get("clear", False), clamp_hi=bool(clamp_hi),
                clamp_lo=bool(clamp_lo))
            if events.get("clear"):
                self.estimates = []
            elif value is not None:
                if events.get("freeze") and self.estimates:
                    self.mismatch(f"{len(self.estimates)} holdover estimates never given")
                    self.estimates = []
                wait = FREEZE_EST_CYCLES if events.get("freeze") else TICK_EST_CYCLES
                self.estimates.append((value, self.hold.fill, self.clock + wait))
            self.hold_events = {}
        while self.estimates and self.estimates[0][2] < self.clock:
            want = self.estimates.pop(0)
            self.mismatch(f"holdover estimate {want[0]} not given by clock {want[2]}")

    def feed(self, clock, kind, fields, line=0):
        """Collect the events of one clock; replay them when the clock is complete."""
        if self.clock is not None and clock != self.clock:
            self.flush()
            if clock < self.clock:
                self.line = line
                self.mismatch(f"clock {clock} after clock {self.clock}: a reset restarts the "
                              f"trace file")
        self.clock = clock
        self.pending.append((line, kind, fields))

    def flush(self):
        events = sorted(self.pending, key=lambda event: REPLAY_RANK[event[1]])
        self.pending = []
        for self.line, kind, fields in events:
            self.dispatch(kind, fields)
            self.stamp()
        if self.commit_clock is not None and self.commit_clock < self.clock:
            # no port state followed the commit within a clock
            self.commit_clock = None
            self.replay_modes()
        self.end_cycle()

    def dispatch(self, kind, fields):
        self.sync_loop()
        handlers = {
            "BUS_STEP": self.on_bus_step, "MSG": self.on_msg, "GREQ": self.on_greq,
            "GRSP": self.on_grsp, "LREQ": self.on_lreq, "LRSP": self.on_lrsp,
            "FREQ": self.on_freq, "STEP": self.on_step, "SEL": self.on_sel,
            "STATE": self.on_state, "MODE": self.on_mode, "HOLD": self.on_hold,
            "HSAMP": self.on_hsamp, "HLEVEL": self.on_hlevel,
        }
        if kind == "CFG":
            self.on_cfg(*fields)
        elif kind == "TICK":
            self.hold_events["tick"] = True
        elif kind == "TE":
            self.te.append(fields)
        elif kind == "PD":
            self.take(kind, fields)
        else:
            handlers[kind](fields)

    def finish(self):
        if self.clock is not None:
            self.flush()
        if self.commit_clock is not None:
            self.commit_clock = None
            self.replay_modes()
        for want in self.estimates:
            self.uncovered(f"holdover estimate {want[0]} due by clock {want[2]} after the end")
        self.close_segment(final=True)


def te_share(te, start, count, limit_ps):
    half = TE_SPAN_PS // 2
    errors = np.array([(value + half) % TE_SPAN_PS - half for value, _ in te], dtype=np.int64)
    window = errors[start:start + count] if count else errors[start:]
    return m.time_error_share(window, limit_ps), len(window)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("--max-report", type=int, default=20)
    parser.add_argument("--te-start", type=int, default=None,
                        help="first update (TE line) of the acceptance window")
    parser.add_argument("--te-count", type=int, default=0,
                        help="updates in the window, 0 for the rest of the trace")
    parser.add_argument("--te-limit-ps", type=int, default=4000)
    parser.add_argument("--te-min-share", type=float, default=None,
                        help="fail when the share within the limit is below this")
    parser.add_argument("--drift-en", type=int, choices=(0, 1), default=1,
                        help="DRIFT_EN of the build that wrote the trace")
    parser.add_argument("--ports", type=int, default=8,
                        help="NUM_PORTS of the build that wrote the trace")
    args = parser.parse_args()

    checker = Checker(args.max_report, bool(args.drift_en), args.ports)
    unparsed = []
    notes = []
    with open(args.trace, encoding="ascii") as trace:
        for number, line in enumerate(trace, 1):
            if not line.strip():
                continue
            checker.line = number
            try:
                clock, kind, fields = parse(line, number, notes)
            except TraceError as exc:
                unparsed.append(str(exc))
                continue
            checker.feed(clock, kind, fields, number)
    checker.finish()

    print(f"updates {checker.updates}, matches {checker.matches}, "
          f"mismatches {len(checker.mismatches)}, not covered {len(checker.not_covered)}, "
          f"unparsed {len(unparsed)}, format {len(notes)}")
    for text in unparsed[:args.max_report]:
        print(f"UNPARSED {text}")
    for text in notes[:args.max_report]:
        print(f"FORMAT {text}")
    for text in checker.mismatches[:args.max_report]:
        print(f"MISMATCH {text}")
    for text in checker.not_covered[:args.max_report]:
        print(f"NOT COVERED {text}")

    failed = bool(unparsed or notes or checker.mismatches or checker.updates == 0)
    if checker.updates == 0:
        print("FAILED: the trace has no updates")
    if args.te_start is not None:
        share, used = te_share(checker.te, args.te_start, args.te_count, args.te_limit_ps)
        print(f"time error within +/-{args.te_limit_ps} ps: {share:.6f} of {used} updates")
        if used == 0:
            print("FAILED: no TE lines in the window")
            failed = True
        elif args.te_min_share is not None and share < args.te_min_share:
            print(f"FAILED: share below {args.te_min_share}")
            failed = True
    print("trace check", "FAILED" if failed else "PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
