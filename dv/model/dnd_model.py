"""Bit-exact transaction-level reference model of the Dornoch-DPLL servo."""

from dataclasses import dataclass, field

import numpy as np

# Formats
NS_PER_SEC = 10**9
OFS_FRAC_W = 16
OFS_SPAN = (16 * NS_PER_SEC) << OFS_FRAC_W
OFS_HALF = (8 * NS_PER_SEC) << OFS_FRAC_W
U_MIN = -(1 << 47)
U_MAX = (1 << 47) - 1
DIST_MAX = (1 << 32) - 1
INTEG_MIN = -(1 << 63)
INTEG_MAX = (1 << 63) - 1
P_LIMIT = 1 << 40
FRAC_W = 40
SEC_W = 48
FREQ_NOM = 0x1AA_AAAA_AAAB
CLAMP_MAX = 366_503_876
RUN_MAX = 15
WARMUP_MAX = 255
MEAN_COUNT_MAX = 31

CRC_POLY = 0x2F
CRC_INIT = 0xFF

MODE_FREE_RUN, MODE_ACQUIRE, MODE_TRACK, MODE_HOLDOVER = range(4)
MODE_NAMES = ("FREE_RUN", "ACQUIRE", "TRACK", "HOLDOVER")
(PORT_DISABLED, PORT_QUALIFYING, PORT_STANDBY, PORT_SELECTED, PORT_FAILED,
 PORT_HOLD_OFF) = range(6)
GATE_SAMPLE, GATE_RESTART, GATE_ADJUST = range(3)
LOOP_UPDATE, LOOP_LOAD, LOOP_SWITCH = range(3)


def wrap(x):
    """Wrap a raw offset (2^-16 ns) into [-8 s, 8 s)."""
    return (x + OFS_HALF) % OFS_SPAN - OFS_HALF


def saturate(x, low, high):
    return low if x < low else high if x > high else x


def asr(x, n):
    """Arithmetic shift right, flooring like >>> on a signed vector."""
    return x >> n


def to_signed(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


# Broadcast payloads

def crc8(data56):
    """CRC-8 over payload bits 63:8 (given as a 56-bit integer), MSB first."""
    crc = CRC_INIT
    for i in range(55, -1, -1):
        bit = (data56 >> i) & 1
        top = (crc >> 7) & 1
        crc = (crc << 1) & 0xFF
        if top ^ bit:
            crc ^= CRC_POLY
    return crc


def payload_check_ok(payload):
    return crc8(payload >> 8) == payload & 0xFF


def make_time_payload(ns, sec_low, seq=0, identity=0, quality=0):
    body = ((0 << 62) | (ns << 32) | ((sec_low & 0xF) << 28) | ((seq & 0x3FF) << 18)
            | ((identity & 0xF) << 14) | ((quality & 0xF) << 10))
    return body | crc8(body >> 8)


def make_seconds_payload(sec, identity=0):
    body = ((1 << 62) | (((sec >> 18) & ((1 << 30) - 1)) << 32)
            | (((sec >> 14) & 0xF) << 28) | (((sec >> 4) & 0x3FF) << 18)
            | ((sec & 0xF) << 14) | ((identity & 0xF) << 10))
    return body | crc8(body >> 8)


@dataclass
class Message:
    kind: int
    ns: int = 0
    sec_low: int = 0
    seq: int = 0
    identity: int = 0
    quality: int = 0
    sec: int = 0


def decode_payload(payload):
    kind = (payload >> 62) & 3
    if kind == 0:
        return Message(kind=0, ns=(payload >> 32) & ((1 << 30) - 1),
                       sec_low=(payload >> 28) & 0xF, seq=(payload >> 18) & 0x3FF,
                       identity=(payload >> 14) & 0xF, quality=(payload >> 10) & 0xF)
    if kind == 1:
        sec = ((((payload >> 32) & ((1 << 30) - 1)) << 18) | (((payload >> 28) & 0xF) << 14)
               | (((payload >> 18) & 0x3FF) << 4) | ((payload >> 14) & 0xF))
        return Message(kind=1, sec=sec, identity=(payload >> 10) & 0xF)
    return Message(kind=kind)


# Offsets, steps and build-out

def stamp_mod16(sec, ns, frac16):
    return (sec % 16) * NS_PER_SEC * (1 << 16) + (ns << 16) + frac16


def pbo16(pbo):
    """Reduce a full build-out offset (sec, ns, frac16) modulo 16 s."""
    sec, ns, frac = pbo
    return wrap(((sec % 16) * NS_PER_SEC << 16) + (ns << 16) + frac)


def pbo_from_raw(raw):
    """Full build-out offset from a signed raw count of 2^-16 ns."""
    span = NS_PER_SEC << 16
    sec, rest = divmod(raw, span)
    return (sec, rest >> 16, rest & 0xFFFF)


def pbo_to_raw(pbo):
    sec, ns, frac = pbo
    return ((sec * NS_PER_SEC + ns) << 16) + frac


def step_from_raw(raw):
    """Normalized step (sec, ns, frac40) for a signed offset in 2^-16 ns."""
    return step_from_frac40(raw << (FRAC_W - OFS_FRAC_W))


def step_from_frac40(total):
    sec, rest = divmod(total, NS_PER_SEC << FRAC_W)
    return (sec, rest >> FRAC_W, rest & ((1 << FRAC_W) - 1))


def step_to_frac40(step):
    sec, ns, frac = step
    return ((sec * NS_PER_SEC + ns) << FRAC_W) + frac


def step_mod16(step):
    """A step reduced modulo 16 s in offset units, as used for GATE_ADJUST."""
    sec, ns, frac = step
    return wrap(((sec % 16) * NS_PER_SEC << 16) + (ns << 16) + (frac >> (FRAC_W - 16)))


# Phase detector

@dataclass
class PhaseResult:
    e: int
    e_pbo: int
    u: int


def phase_detect(sec_low, ns, path_delay, stamp_sec, stamp_ns, stamp_frac16, pbo16_raw):
    master = ((sec_low & 0xF) * NS_PER_SEC + ns) << 16
    arrival = stamp_mod16(stamp_sec, stamp_ns, stamp_frac16)
    e = wrap(master + path_delay - arrival)
    e_pbo = wrap(e - pbo16_raw)
    return PhaseResult(e, e_pbo, saturate(e_pbo, U_MIN, U_MAX))


# Outlier gate

@dataclass
class GateConfig:
    k: int = 16
    warmup: int = 8
    run_len: int = 4
    floor: int = 100 << 16
    run_tol: int = 50 << 16
    d_init: int = 20 << 16


@dataclass
class GateResult:
    accept: bool
    live: bool
    real_step: bool


@dataclass
class Tracker:
    median: int = 0
    anchor: int = 0
    dev: int = 1
    run: int = 0
    miss: bool = False
    count: int = 0
    mean: int = 0
    mean_count: int = 0
    median_known: bool = False
    anchor_known: bool = False
    mean_known: bool = False


def mean_shift(count):
    """Weight of a new sample in the offset mean: 2^-g after count samples."""
    return min((count + 1).bit_length() - 1, 5)


class OutlierGate:
    """Per-port running median trackers with run detection and offset means."""

    def __init__(self, ports=8, cfg=None):
        self.cfg = cfg if cfg is not None else GateConfig()
        self.records = [Tracker() for _ in range(ports)]

    def reset(self):
        self.records = [Tracker() for _ in self.records]

    def restart(self, port):
        rec = self.records[port]
        rec.count = 0
        rec.run = 0
        rec.miss = False

    def adjust(self, delta):
        for rec in self.records:
            rec.median = wrap(rec.median - delta)
            rec.anchor = wrap(rec.anchor - delta)
            rec.mean = wrap(rec.mean - delta)

    def threshold(self, dev):
        cfg = self.cfg
        return max(min((cfg.k * dev) >> 2, DIST_MAX), cfg.floor)

    @staticmethod
    def restart_mean(rec, e):
        rec.mean = e
        rec.mean_count = 0
        rec.mean_known = True

    @staticmethod
    def add_to_mean(rec, e):
        rec.mean = wrap(rec.mean + asr(wrap(e - rec.mean), mean_shift(rec.mean_count)))
        rec.mean_count = min(rec.mean_count + 1, MEAN_COUNT_MAX)

    def sample(self, port, e):
        cfg = self.cfg
        rec = self.records[port]
        r = wrap(e - rec.median)
        a = min(abs(r), DIST_MAX)
        thr = self.threshold(rec.dev)

        # Starting sample
        if rec.count == 0:
            rec.median = e
            rec.dev = saturate(cfg.d_init, 1, DIST_MAX)
            rec.median_known = True
            rec.count = 1
            rec.run = 0
            rec.miss = False
            self.restart_mean(rec, e)
            return GateResult(True, True, False)

        # Judged sample, in warm-up too
        rejected = a > thr
        if not rejected and rec.count < cfg.warmup:
            rec.median = wrap(rec.median + asr(r, 2))
            rec.dev = rec.dev + asr(a - rec.dev, 2)
        else:
            step = min(a, max(rec.dev >> 3, 1))
            if r > 0:
                rec.median = wrap(rec.median + step)
            elif r < 0:
                rec.median = wrap(rec.median - step)
            if a > rec.dev:
                rec.dev = rec.dev + max(rec.dev >> 4, 1)
            elif a < rec.dev:
                rec.dev = rec.dev - (rec.dev >> 4)
        rec.dev = saturate(rec.dev, 1, DIST_MAX)
        rec.count = min(rec.count + 1, WARMUP_MAX)

        if not rejected:
            self.add_to_mean(rec, e)
            rec.run = 0
            rec.miss = False
            return GateResult(True, True, False)

        # Runs of rejected samples
        if rec.run == 0:
            rec.anchor = e
            rec.anchor_known = True
            rec.run = 1
            rec.miss = False
            return GateResult(False, False, False)
        if abs(wrap(e - rec.anchor)) <= cfg.run_tol:
            rec.run = min(rec.run + 1, RUN_MAX)
            rec.miss = False
            if rec.run >= cfg.run_len:
                # d is held in [1, 2^32 - 1] here too, as at the start of a record
                rec.median = e
                rec.dev = saturate(cfg.d_init, 1, DIST_MAX)
                rec.count = 1
                rec.run = 0
                rec.miss = False
                self.restart_mean(rec, e)
                return GateResult(False, True, True)
            return GateResult(False, True, False)
        if rec.run < 2 or rec.miss:
            rec.anchor = e
            rec.run = 1
            rec.miss = False
        else:
            rec.miss = True
        return GateResult(False, False, False)


# Loop filter

@dataclass
class Gain:
    mant: int
    shift: int

    def value(self):
        return self.mant / float(1 << self.shift)


@dataclass
class LoopConfig:
    kp_acq: Gain = field(default_factory=lambda: Gain(0x8000, 20))
    ki_acq: Gain = field(default_factory=lambda: Gain(0x8000, 28))
    kp_trk: Gain = field(default_factory=lambda: Gain(0x8000, 22))
    ki_trk: Gain = field(default_factory=lambda: Gain(0x8000, 32))
    clamp: int = CLAMP_MAX

    def gains(self, track):
        return (self.kp_trk, self.ki_trk) if track else (self.kp_acq, self.ki_acq)


@dataclass
class LoopResult:
    freq: int
    integ: int
    clamp_hi: bool
    clamp_lo: bool


def signed_term(u, product_shifted):
    return -product_shifted if u < 0 else product_shifted


def prop_term(u, kp):
    mag = abs(u)
    return saturate(signed_term(u, (mag * kp.mant) >> kp.shift), -P_LIMIT, P_LIMIT)


def integ_term(u, ki):
    mag = abs(u)
    return saturate(signed_term(u, ((mag * ki.mant) << 32) >> ki.shift), INTEG_MIN, INTEG_MAX)


# request to response, in cycles
LOOP_LATENCY = {LOOP_UPDATE: 13, LOOP_SWITCH: 13, LOOP_LOAD: 5}


class LoopFilter:
    """Position-form PI filter with clamp and anti-windup."""

    def __init__(self, cfg=None):
        self.cfg = cfg if cfg is not None else LoopConfig()
        self.reset()

    def reset(self):
        self.integ = 0
        self.u_last = 0
        self.freq = FREQ_NOM
        self.clamp_hi = False
        self.clamp_lo = False

    def clamp(self):
        return min(self.cfg.clamp, CLAMP_MAX)

    def _limit(self, f_unc):
        hi = FREQ_NOM + self.clamp()
        lo = FREQ_NOM - self.clamp()
        if f_unc > hi:
            return hi, True, False
        if f_unc < lo:
            return lo, False, True
        return f_unc, False, False

    def _result(self):
        return LoopResult(self.freq, self.integ, self.clamp_hi, self.clamp_lo)

    def update(self, u, track):
        kp, ki = self.cfg.gains(track)
        p = prop_term(u, kp)
        d_i = integ_term(u, ki)
        integ_next = saturate(self.integ + d_i, INTEG_MIN, INTEG_MAX)
        f_unc = FREQ_NOM + (integ_next >> 32) + p
        self.freq, self.clamp_hi, self.clamp_lo = self._limit(f_unc)
        if (self.clamp_hi and d_i > 0) or (self.clamp_lo and d_i < 0):
            integ_next = self.integ
        self.integ = integ_next
        self.u_last = u
        return self._result()

    def load(self, value):
        limit = self.clamp() << 32
        # A load cut at the clamp reports it, so that holdover stops extrapolating past it
        self.integ = saturate(value, -limit, limit)
        self.u_last = 0
        self.freq = FREQ_NOM + (self.integ >> 32)
        self.clamp_hi = value > limit
        self.clamp_lo = value < -limit
        return self._result()

    def switch(self, track):
        """An update of the last input with the gains of the new set and no integral term."""
        kp, _ = self.cfg.gains(track)
        f_unc = FREQ_NOM + (self.integ >> 32) + prop_term(self.u_last, kp)
        self.freq, self.clamp_hi, self.clamp_lo = self._limit(f_unc)
        return self._result()

    def request(self, op, track, u, load):
        if op == LOOP_UPDATE:
            return self.update(u, track)
        if op == LOOP_LOAD:
            return self.load(load)
        return self.switch(track)


def free_run_integ(free_freq):
    return saturate((free_freq - FREQ_NOM) << 32, INTEG_MIN, INTEG_MAX)


# Holdover memory

HOLD_RING = 32
HOLD_BLOCK_MAX = 65_535


def trunc_div(dividend, divisor):
    quotient = abs(dividend) // divisor
    return -quotient if dividend < 0 else quotient


def hold_shift(window_log2):
    return saturate(window_log2, 5, 20) - 5


def hold_divisor(n):
    return n * (n * n - 1) // 6


class HoldoverMemory:
    """Block means of the integrator, their line fit and the estimate after a freeze."""

    def __init__(self, drift_en=True):
        self.drift_en = drift_en
        self.est = 0
        self.clear()

    def clear(self):
        self.ring = []
        self.sum_f = 0
        self.sum_kf = 0
        self.block_sum = 0
        self.block_count = 0
        self.block_ticks = 0
        self.frozen = False
        self.slope = 0

    @property
    def fill(self):
        return len(self.ring)

    def enter(self, mean):
        if len(self.ring) == HOLD_RING:
            oldest = self.ring.pop(0)
            self.sum_kf -= self.sum_f - oldest
            self.sum_f -= oldest
        self.sum_kf += len(self.ring) * mean
        self.sum_f += mean
        self.ring.append(mean)

    def fit(self, shift):
        """Mean M and slope b per update, both in integrator units."""
        n = len(self.ring)
        mean = trunc_div(self.sum_f, n)
        if not self.drift_en or n < 2:
            return mean, 0
        t = 2 * self.sum_kf - (n - 1) * self.sum_f
        return mean, trunc_div(abs(t) >> shift, hold_divisor(n)) * (-1 if t < 0 else 1)

    def estimate(self, shift, ticks, max_drift, sample):
        n = len(self.ring)
        if n < 2:
            self.slope = 0
            return sample
        mean, slope = self.fit(shift)
        if not self.drift_en:
            self.slope = 0
            return mean
        cap = max_drift << 16
        self.slope = -min(-slope, cap) if slope < 0 else min(slope, cap)
        span = n * (1 << shift) + 2 * ticks
        return saturate(mean + ((self.slope * span) >> 1), INTEG_MIN, INTEG_MAX)

    def cycle(self, record, window_log2, max_drift, sample, sample_valid=False, tick=False,
              freeze=False, clear=False, clamp_hi=False, clamp_lo=False):
        """One clock of the memory. Returns the new estimate, or None."""
        if clear:
            self.clear()
            return None
        shift = hold_shift(window_log2)
        if freeze and not self.frozen:
            self.frozen = True
            ticks = self.block_ticks
            self.block_sum = self.block_count = self.block_ticks = 0
            self.est = self.estimate(shift, ticks, max_drift, sample)
            return self.est
        if self.frozen:
            if not tick:
                return None
            step = self.slope
            if (step > 0 and clamp_hi) or (step < 0 and clamp_lo):
                step = 0
            self.est = saturate(self.est + step, INTEG_MIN, INTEG_MAX)
            return self.est
        if not record:
            return None
        if sample_valid and self.block_count < HOLD_BLOCK_MAX:
            self.block_sum += sample
            self.block_count += 1
        if tick:
            self.block_ticks += 1
            # a window shrunk below the partial block closes it on the next tick
            if self.block_ticks >= 1 << shift:
                if self.block_count:
                    self.enter(trunc_div(self.block_sum, self.block_count))
                else:
                    self.enter(sample)
                self.block_sum = self.block_count = self.block_ticks = 0
        return None


# Servo quality

def own_quality(mode, q, hold_fill):
    if mode == MODE_FREE_RUN:
        return 15
    if mode == MODE_ACQUIRE:
        return min(q + 3, 14)
    if mode == MODE_TRACK:
        return min(q + 1, 14)
    if hold_fill >= 32:
        return min(q + 2, 14)
    if hold_fill >= 2:
        return min(q + 4, 14)
    return 14


def seconds_mismatch(seconds_carried, arrival, path_delay, pbo, mean):
    """Seconds check: k for a full-seconds message.

    arrival is (sec, ns, frac16), pbo the full build-out offset and mean the offset
    mean of the current source's tracker.
    """
    t_a = ((arrival[0] * NS_PER_SEC + arrival[1]) << 16) + arrival[2]
    estimate = t_a - path_delay + pbo_to_raw(pbo) + wrap(mean - pbo16(pbo))
    s_e = estimate // (NS_PER_SEC << 16)
    # both are times of day modulo 2^48 s
    difference = to_signed(seconds_carried - s_e, SEC_W)
    return (difference + 8) // 16


def time_error_share(errors_ps, limit_ps=4000):
    values = np.asarray(errors_ps, dtype=np.int64)
    if values.size == 0:
        return 0.0
    return float(np.mean(np.abs(values) <= limit_ps))


# Register map, as far as the servo model reads it

REG_RESET = {
    "CTRL": 0, "FREE_FREQ_LO": 0xAAAA_AAAB, "FREE_FREQ_HI": 0x1AA,
    "KP_ACQ": 0, "KI_ACQ": 0, "KP_TRK": 0, "KI_TRK": 0, "CLAMP": 0x15D8_67C4,
    "LOCK_THR": 0x0014_0000, "LOCK_COUNT": 16, "UNLOCK_THR": 0x0064_0000, "UNLOCK_COUNT": 4,
    "STEP_THR": 1000, "GATE_CTRL": 0x0004_1010, "GATE_FLOOR": 0x0014_0000,
    "GATE_TOL": 0x0032_0000, "GATE_D_INIT": 0x0004_0000, "STEP_FRAC_LO": 0, "STEP_FRAC_HI": 0,
    "STEP_NS": 0, "STEP_SEC_LO": 0, "STEP_SEC_HI": 0, "HOLD_CTRL": 13,
    "HOLD_MAX_DRIFT": 0xFFFF_FFFF,
}
for _port in range(8):
    REG_RESET[f"PORT_CTRL[{_port}]"] = 0x0880_0000
    REG_RESET[f"RX_LATENCY[{_port}]"] = 0
    REG_RESET[f"PATH_DELAY[{_port}]"] = 0


def gain_of(word):
    return Gain(word & 0xFFFF, (word >> 16) & 0x3F)


class Registers:
    """Register values as written, with the staging of the free-run word."""

    def __init__(self):
        self.values = dict(REG_RESET)
        self.free_staged = self.values["FREE_FREQ_LO"]

    def write(self, name, value):
        if name == "FREE_FREQ_LO":
            self.free_staged = value
            return
        if name == "FREE_FREQ_HI":
            self.values["FREE_FREQ_LO"] = self.free_staged
        self.values[name] = value

    def __getitem__(self, name):
        return self.values.get(name, 0)

    def gate_config(self):
        ctrl = self["GATE_CTRL"]
        return GateConfig(k=ctrl & 0xFF, warmup=(ctrl >> 8) & 0xFF, run_len=(ctrl >> 16) & 0xF,
                          floor=self["GATE_FLOOR"], run_tol=self["GATE_TOL"],
                          d_init=self["GATE_D_INIT"])

    def loop_config(self):
        return LoopConfig(kp_acq=gain_of(self["KP_ACQ"]), ki_acq=gain_of(self["KI_ACQ"]),
                          kp_trk=gain_of(self["KP_TRK"]), ki_trk=gain_of(self["KI_TRK"]),
                          clamp=self["CLAMP"] & ((1 << 29) - 1))

    def free_freq(self):
        return ((self["FREE_FREQ_HI"] & 0x3FF) << 32) | self["FREE_FREQ_LO"]

    def sw_step(self):
        sec = to_signed(((self["STEP_SEC_HI"] & 0xFFFF) << 32) | self["STEP_SEC_LO"], 48)
        frac = ((self["STEP_FRAC_HI"] & 0xFF) << 32) | self["STEP_FRAC_LO"]
        return (sec, self["STEP_NS"] & ((1 << 30) - 1), frac)


@dataclass
class Expected:
    kind: str
    fields: tuple
    why: str
    required: bool = True
    clock: int = None


class Servo:
    """Per-message decisions and boundary actions of the servo.

    The selector is not modelled here: port states and commits are taken as observed, and
    the servo's reaction to them is predicted.
    """

    def __init__(self, ports=8):
        self.regs = Registers()
        self.gate = OutlierGate(ports)
        self.loop = LoopFilter()
        self.ports = ports
        self.mode = MODE_FREE_RUN
        self.src = None
        self.pbo = (0, 0, 0)
        self.clear_lock()
        self.unlock_run = 0
        self.pending_k = 0
        self.epoch = 0
        self.state = [PORT_DISABLED] * ports
        self.pending_steps = []
        self.step_in_flight = None
        self.sw_step_busy = False
        self.sync_config()

    def sync_config(self):
        self.gate.cfg = self.regs.gate_config()
        self.loop.cfg = self.regs.loop_config()

    def exceeds_step_threshold(self, offset):
        return abs(offset) >> OFS_FRAC_W > self.regs["STEP_THR"]

    def path_delay(self, port):
        return self.regs[f"PATH_DELAY[{port}]"]

    def phase(self, port, msg, stamp):
        return phase_detect(msg.sec_low, msg.ns, self.path_delay(port), *stamp, pbo16(self.pbo))

    def request_step(self, step, out, why, adjust=None, software=False):
        out.append(Expected("STEP", step, why))
        self.pending_steps.append((step, step_mod16(step) if adjust is None else adjust,
                                   software))

    def step_taken(self, step):
        """The counter took a step: it is the next one the bus announces."""
        for index, entry in enumerate(self.pending_steps):
            if entry[0] == tuple(step):
                self.step_in_flight = self.pending_steps.pop(index)
                return True
        return False

    def loop_response(self, lres, out, why):
        out.append(Expected("LRSP", (lres.freq, lres.integ, int(lres.clamp_hi),
                                     int(lres.clamp_lo)), why))
        out.append(Expected("FREQ", (lres.freq,), why))

    def time_message(self, port, msg, stamp, out):
        """Expected events for a time message, with the gate and loop run on the model."""
        pd = self.phase(port, msg, stamp)
        out.append(Expected("PD", (pd.e, pd.e_pbo, pd.u), "phase error"))
        out.append(Expected("GREQ", (GATE_SAMPLE, port, pd.e), "gate sample"))
        res = self.gate.sample(port, pd.e)
        out.append(Expected("GRSP", (int(res.accept), int(res.live), int(res.real_step)),
                            "tracker"))
        out.append(Expected("SEL", (1, port, int(res.live), msg.quality, msg.identity, None, None),
                            "selector update"))
        if port != self.src or self.mode not in (MODE_ACQUIRE, MODE_TRACK):
            return
        if res.real_step:
            if self.exceeds_step_threshold(pd.e_pbo):
                self.request_step(step_from_raw(pd.e_pbo), out, "real step")
            if self.mode == MODE_TRACK:
                # handled as a lock loss: memory cleared, acquisition gains without a bump
                out.append(Expected("HCLEAR", (), "real step in TRACK"))
                self.switch(MODE_ACQUIRE, out, "real step in TRACK")
            else:
                self.set_mode(MODE_ACQUIRE, out, "real step")
            return
        if not res.accept:
            return

        # Update and lock counter
        track = self.mode == MODE_TRACK
        out.append(Expected("LREQ", (LOOP_UPDATE, int(track), pd.u), "loop update"))
        lres = self.loop.update(pd.u, track)
        self.loop_response(lres, out, "loop update")
        if not track:
            if self.lock_sample(pd.u):
                self.switch(MODE_TRACK, out, "lock gained")
            return
        self.unlock_run = self.unlock_run + 1 if abs(pd.u) > self.regs["UNLOCK_THR"] else 0
        if self.unlock_run >= max(self.regs["UNLOCK_COUNT"], 1):
            out.append(Expected("HCLEAR", (), "lock lost"))
            self.switch(MODE_ACQUIRE, out, "lock lost")
        else:
            out.append(Expected("HSAMP", (lres.integ,), "holdover sample"))

    def lock_sample(self, u):
        """Block of the lock detector in ACQUIRE. True when the mode moves to TRACK."""
        thr = self.regs["LOCK_THR"]
        if abs(u) >= thr:
            self.clear_lock()
            return False
        self.lock_count += 1
        self.lock_sum += u
        size = max(self.regs["LOCK_COUNT"] & 0xFFFF, 1)
        if self.lock_count < size:
            return False
        passed = 16 * abs(self.lock_sum) <= size * thr
        if passed and self.lock_pass:
            return True
        self.lock_pass = passed
        self.lock_count = 0
        self.lock_sum = 0
        return False

    def clear_lock(self):
        self.lock_count = 0
        self.lock_sum = 0
        self.lock_pass = False

    def switch(self, mode, out, why):
        track = mode == MODE_TRACK
        out.append(Expected("LREQ", (LOOP_SWITCH, int(track), None), why))
        self.loop_response(self.loop.switch(track), out, why)
        self.set_mode(mode, out, why)

    def set_mode(self, mode, out, why):
        if mode != self.mode:
            self.clear_lock()
            self.unlock_run = 0
        self.mode = mode
        out.append(Expected("MODE", self.mode_fields(), why, required=False))

    def mode_fields(self):
        return (self.mode, int(self.src is not None), self.src if self.src is not None else None)

    def load(self, value, out, why):
        out.append(Expected("LREQ", (LOOP_LOAD, None, None, value), why))
        self.loop_response(self.loop.load(value), out, why)

    def seconds_message(self, port, msg, stamp, out):
        if port != self.src or self.mode not in (MODE_ACQUIRE, MODE_TRACK):
            return
        k = seconds_mismatch(msg.sec, stamp, self.path_delay(port), self.pbo,
                             self.gate.records[port].mean)
        if k == 0:
            self.pending_k = 0
        elif k == self.pending_k:
            self.pending_k = 0
            self.request_step((to_signed(16 * k, SEC_W), 0, 0), out, "seconds check",
                              adjust=0)
        else:
            self.pending_k = k

    def commit(self, port, out):
        """The selector took a commit naming port."""
        mean = self.gate.records[port].mean
        if self.mode == MODE_FREE_RUN:
            self.pbo = (0, 0, 0)
            self.load(free_run_integ(self.regs.free_freq()), out, "first selection")
            if self.exceeds_step_threshold(mean):
                self.request_step(step_from_raw(mean), out, "first selection")
            self.src = port
            self.set_mode(MODE_ACQUIRE, out, "first selection")
        elif self.mode == MODE_HOLDOVER:
            self.pbo = pbo_from_raw(pbo_to_raw(self.pbo) + wrap(mean - pbo16(self.pbo)))
            out.append(Expected("HCLEAR", (), "leaving holdover"))
            self.src = port
            self.set_mode(MODE_ACQUIRE, out, "leaving holdover")
        else:
            old = self.gate.records[self.src].mean if self.src is not None else 0
            self.pbo = pbo_from_raw(pbo_to_raw(self.pbo) + wrap(mean - old))
            self.src = port
            out.append(Expected("MODE", self.mode_fields(), "switchover", required=False))

    def source_lost(self, out):
        self.src = None
        out.append(Expected("HFREEZE", (), "holdover entry"))
        self.set_mode(MODE_HOLDOVER, out, "holdover entry")

    def disable(self, out):
        if self.mode in (MODE_TRACK, MODE_HOLDOVER):
            out.append(Expected("HCLEAR", (), "servo disabled"))
        self.src = None
        self.load(free_run_integ(self.regs.free_freq()), out, "servo disabled")
        self.set_mode(MODE_FREE_RUN, out, "servo disabled")

    def software_step(self, out):
        self.request_step(self.regs.sw_step(), out, "software step", software=True)
        self.sw_step_busy = True

    def bus_step(self, epoch, out):
        self.epoch = epoch
        if self.step_in_flight is None:
            return
        step, delta, software = self.step_in_flight
        self.step_in_flight = None
        if software:
            whole = step_to_frac40(step) >> (FRAC_W - OFS_FRAC_W)
            self.pbo = pbo_from_raw(pbo_to_raw(self.pbo) - whole)
            self.sw_step_busy = False
        # a zero adjust (seconds step) changes nothing, so it may be left out
        out.append(Expected("GREQ", (GATE_ADJUST, None, delta), "step adjust",
                            required=delta != 0))
        self.gate.adjust(delta)
