"""Self-tests of the reference model on cases worked by hand from the specification."""

import copy
import os
import random
import sys
from itertools import combinations

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dnd_model as m  # noqa: E402

NS = 1 << 16


def test_crc_examples():
    assert m.crc8(0) == 0x95
    assert m.crc8(0x12_3456_789A_BCDE) == 0xCF


def test_payload_round_trip():
    payload = m.make_time_payload(ns=999_999_999, sec_low=9, seq=1023, identity=5, quality=3)
    msg = m.decode_payload(payload)
    assert (msg.kind, msg.ns, msg.sec_low, msg.seq, msg.identity, msg.quality) == (
        0, 999_999_999, 9, 1023, 5, 3)
    assert m.payload_check_ok(payload)
    assert not m.payload_check_ok(payload ^ (1 << 40))
    payload = m.make_seconds_payload((1 << 48) - 2, identity=12)
    msg = m.decode_payload(payload)
    assert (msg.kind, msg.sec, msg.identity) == (1, (1 << 48) - 2, 12)


def test_phase_error_across_wrap():
    # master at 15.999999999 s (mod 16), we are at 16.000000001 s: we lead by 2 ns
    res = m.phase_detect(15, 999_999_999, 0, 16, 1, 0, 0)
    assert res.e == -2 * NS
    # and the other way round, with a path delay of 1.5 ns
    res = m.phase_detect(0, 1, 3 * NS // 2, 31, 999_999_999, 0x8000, 0)
    assert res.e == 2 * NS + NS // 2 + NS // 2
    # exactly half a span lands on -8 s
    res = m.phase_detect(8, 0, 0, 0, 0, 0, 0)
    assert res.e == -m.OFS_HALF


def test_phase_error_build_out_and_saturation():
    res = m.phase_detect(0, 1_000, 0, 0, 0, 0, 400 * NS)
    assert (res.e, res.e_pbo, res.u) == (1_000 * NS, 600 * NS, 600 * NS)
    res = m.phase_detect(3, 0, 0, 0, 0, 0, 0)
    assert res.e == 3 * m.NS_PER_SEC * NS
    assert res.u == m.U_MAX
    res = m.phase_detect(0, 0, 0, 3, 0, 0, 0)
    assert res.u == m.U_MIN


def test_pbo16_of_negative_seconds():
    assert m.pbo16((-1, 500_000_000, 0)) == -500_000_000 * NS
    assert m.pbo16((17, 0, 5)) == m.NS_PER_SEC * NS + 5
    assert m.pbo_from_raw(-NS) == (-1, 999_999_999, 0)


def test_step_normalization():
    assert m.step_from_frac40(-3 * (m.NS_PER_SEC << 40) // 2) == (-2, 500_000_000, 0)
    assert m.step_from_raw(-NS) == (-1, 999_999_999, 0)
    assert m.step_mod16((-2, 500_000_000, 0)) == -1_500_000_000 * NS
    assert m.step_mod16((32, 0, 0)) == 0
    assert m.step_mod16((0, 7, 1 << 39)) == 7 * NS + (1 << 15)


def test_tracker_run_to_real_step():
    gate = m.OutlierGate(cfg=m.GateConfig(k=16, warmup=2, run_len=3, floor=20 * NS,
                                          run_tol=50 * NS, d_init=4 * NS))
    rec = gate.records[0]
    assert gate.sample(0, 0) == m.GateResult(True, True, False)
    assert (rec.median, rec.dev, rec.count) == (0, 262_144, 1)
    assert gate.sample(0, 0) == m.GateResult(True, True, False)
    assert (rec.median, rec.dev, rec.count) == (0, 196_608, 2)
    # judged: thr = max(4 * d, floor) = 20 ns, so 100 ns is rejected and becomes the anchor
    assert gate.sample(0, 100 * NS) == m.GateResult(False, False, False)
    assert (rec.median, rec.dev, rec.run, rec.anchor) == (24_576, 208_896, 1, 100 * NS)
    assert gate.sample(0, 110 * NS) == m.GateResult(False, True, False)
    assert rec.run == 2
    assert gate.sample(0, 90 * NS) == m.GateResult(False, True, True)
    assert (rec.median, rec.dev, rec.count, rec.run) == (90 * NS, 4 * NS, 1, 0)
    # the warm-up after the step judges its samples too: m steps d / 8 and d grows d / 16
    assert gate.sample(0, 5_000 * NS) == m.GateResult(False, False, False)
    assert (rec.median, rec.dev, rec.count, rec.run) == (90 * NS + NS // 2, 278_528, 2, 1)


def test_tracker_two_misses_restart_run():
    gate = m.OutlierGate(cfg=m.GateConfig(k=16, warmup=1, run_len=4, floor=20 * NS,
                                          run_tol=50 * NS, d_init=4 * NS))
    rec = gate.records[3]
    gate.sample(3, 0)
    gate.sample(3, 500 * NS)
    gate.sample(3, 510 * NS)
    assert rec.run == 2
    gate.sample(3, 2_000 * NS)
    assert (rec.run, rec.miss, rec.anchor) == (2, True, 500 * NS)
    gate.sample(3, 2_000 * NS)
    assert (rec.run, rec.miss, rec.anchor) == (1, False, 2_000 * NS)
    gate.sample(3, 2_000 * NS)
    gate.sample(3, 2_000 * NS)
    assert gate.sample(3, 2_000 * NS).real_step


def test_tracker_adjust_and_restart():
    gate = m.OutlierGate(cfg=m.GateConfig(warmup=1))
    gate.sample(1, m.OFS_HALF - NS)
    gate.adjust(-2 * NS)
    assert gate.records[1].median == -m.OFS_HALF + NS
    gate.restart(1)
    assert gate.records[1].count == 0
    assert gate.sample(1, 77).accept
    assert gate.records[1].median == 77


def test_tracker_offset_mean():
    gate = m.OutlierGate(cfg=m.GateConfig(k=16, warmup=2, run_len=3, floor=20 * NS,
                                          run_tol=50 * NS, d_init=4 * NS))
    rec = gate.records[0]
    gate.sample(0, 0)
    assert (rec.mean, rec.mean_count) == (0, 0)
    # delayed in warm-up: beyond thr = 20 ns, so rejected, and o is left
    assert not gate.sample(0, 4_000 * NS).accept
    assert (rec.median, rec.dev, rec.mean, rec.mean_count) == (NS // 2, 278_528, 0, 0)
    # thr = 20 ns still: the first sample that counts replaces o
    assert gate.sample(0, 8 * NS).accept
    assert (rec.mean, rec.mean_count) == (8 * NS, 1)
    gate.sample(0, 2 * NS)
    assert (rec.mean, rec.mean_count) == (5 * NS, 2)
    gate.sample(0, 6 * NS)
    assert (rec.mean, rec.mean_count) == (5 * NS + NS // 2, 3)
    gate.sample(0, -5 * NS // 2)
    assert (rec.mean, rec.mean_count) == (3 * NS + NS // 2, 4)
    # rejected samples leave o; the one that completes the run re-centres it
    for e in (9_000, 9_010):
        assert not gate.sample(0, e * NS).accept
        assert (rec.mean, rec.mean_count) == (3 * NS + NS // 2, 4)
    assert gate.sample(0, 9_020 * NS).real_step
    assert (rec.mean, rec.mean_count) == (9_020 * NS, 0)
    gate.adjust(20 * NS)
    assert rec.mean == 9_000 * NS
    gate.adjust(9_000 * NS + m.OFS_HALF)
    assert rec.mean == -m.OFS_HALF
    # a restart leaves o until the starting sample
    gate.restart(0)
    assert rec.mean == -m.OFS_HALF
    gate.sample(0, 77)
    assert (rec.mean, rec.mean_count) == (77, 0)


def test_tracker_offset_mean_weights():
    gate = m.OutlierGate(cfg=m.GateConfig(k=16, warmup=2, run_len=3, floor=20 * NS,
                                          run_tol=50 * NS, d_init=4 * NS))
    rec = gate.records[2]
    for _ in range(31):
        gate.sample(2, 0)
    # 30 samples have counted: g = 4
    assert rec.mean_count == 30
    gate.sample(2, 16 * NS)
    assert (rec.mean, rec.mean_count) == (NS, 31)
    gate.sample(2, NS - 32 * 7)
    assert (rec.mean, rec.mean_count) == (NS - 7, 31)
    # >>> floors: -1 / 32 moves o by one unit
    gate.sample(2, NS - 8)
    assert rec.mean == NS - 8
    assert m.mean_shift(0) == 0 and m.mean_shift(2) == 1 and m.mean_shift(3) == 2
    assert m.mean_shift(30) == 4 and m.mean_shift(31) == 5


RESET_GATE = dict(k=16, warmup=16, run_len=4, floor=20 * NS, run_tol=50 * NS, d_init=4 * NS)


def test_warmup_accepted_and_rejected_samples():
    gate = m.OutlierGate(cfg=m.GateConfig(**RESET_GATE))
    rec = gate.records[0]
    gate.sample(0, 0)
    # thr = 20 ns at the floor: rejected, m steps d / 8 = 0.5 ns and d grows by d / 16
    assert gate.sample(0, -3_000 * NS) == m.GateResult(False, False, False)
    assert (rec.median, rec.dev, rec.mean, rec.mean_count) == (-NS // 2, 278_528, 0, 0)
    assert (rec.run, rec.anchor, rec.count) == (1, -3_000 * NS, 2)

    # thr = 20 ns, r = 8.5 ns: accepted, m and d a quarter of the way, and o replaced
    assert gate.sample(0, 8 * NS) == m.GateResult(True, True, False)
    assert (rec.median, rec.dev, rec.mean, rec.mean_count) == (106_496, 348_160, 8 * NS, 1)
    assert rec.run == 0

    # at thr = 21.25 ns exactly: accepted, a quarter again, and o moves half way
    assert gate.sample(0, 106_496 + 1_392_640).accept
    assert (rec.median, rec.dev, rec.mean, rec.mean_count) == (454_656, 609_280, 1_011_712, 2)

    # one raw unit beyond thr = 2,437,120: rejected, m steps d / 8, d grows d / 16
    assert not gate.sample(0, 454_656 + 2_437_121).accept
    assert (rec.median, rec.dev, rec.mean, rec.mean_count) == (530_816, 647_360, 1_011_712, 2)


def test_warmup_rejected_sample_small_deviation():
    # d below 16 raw units grows by one, and m steps by one
    gate = m.OutlierGate(cfg=m.GateConfig(**dict(RESET_GATE, d_init=5)))
    rec = gate.records[0]
    gate.sample(0, 0)
    assert not gate.sample(0, 1_000 * NS).accept
    assert (rec.median, rec.dev) == (1, 6)
    # K = 0.5 puts thr below d: a rejected sample within d shrinks it by d / 16
    gate = m.OutlierGate(cfg=m.GateConfig(**dict(RESET_GATE, k=2, floor=0, d_init=100 * NS)))
    rec = gate.records[0]
    gate.sample(0, 0)
    assert not gate.sample(0, 60 * NS).accept
    assert (rec.median, rec.dev) == (25 * NS // 2, 375 * NS // 4)


def test_warmup_at_the_distance_range():
    # thr = 2^32 - 1, so a sample 2^40 away is within it: m takes a quarter of the whole r,
    # and d a quarter of a cut to 2^32 - 1
    gate = m.OutlierGate(cfg=m.GateConfig(k=255, warmup=4, floor=m.DIST_MAX, d_init=m.DIST_MAX))
    rec = gate.records[0]
    gate.sample(0, 0)
    assert gate.sample(0, -(1 << 40)).accept
    assert (rec.median, rec.dev) == (-(1 << 38), m.DIST_MAX)
    # a cut to 2^32 - 1 beyond thr = 2^31 + 5 is rejected
    gate = m.OutlierGate(cfg=m.GateConfig(k=4, warmup=4, floor=(1 << 31) + 5, d_init=1))
    rec = gate.records[0]
    gate.sample(0, 0)
    assert not gate.sample(0, 1 << 40).accept
    assert (rec.median, rec.dev) == (1, 2)


def test_warmup_burst_of_four_stays_out_of_mean():
    # on time at 0 and 2 ns, the burst 3,853, 3,197, 3,600 and 345 ns late from message 2
    gate = m.OutlierGate(cfg=m.GateConfig(**RESET_GATE))
    rec = gate.records[0]
    gate.sample(0, 0)
    thresholds = []
    for delay in (3_853, 3_197, 3_600, 345):
        # each is a new anchor: 656, 403 and 3,255 ns apart, all beyond the tolerance
        assert gate.sample(0, -delay * NS) == m.GateResult(False, False, False)
        assert (rec.mean, rec.mean_count, rec.run, rec.anchor) == (0, 0, 1, -delay * NS)
        thresholds.append(gate.threshold(rec.dev))
    # d = 4 ns * 17 / 16 per message, so thr stays at the 20 ns floor until the fourth
    assert thresholds == [20 * NS, 20 * NS, 20 * NS, 1_336_336]
    assert rec.median == -143_880
    assert gate.sample(0, 2 * NS) == m.GateResult(True, True, False)
    assert (rec.mean, rec.mean_count) == (2 * NS, 1)


def warmup_run(delays, jitter, samples=24):
    """Record fed on-time samples with +/-8 ns of jitter, some delayed. Checks that every
    delayed one is rejected, completes no real step and leaves o and c, and returns o."""
    gate = m.OutlierGate(cfg=m.GateConfig(**RESET_GATE))
    rec = gate.records[0]
    for n in range(1, samples + 1):
        e = jitter.randrange(-8 * NS, 8 * NS + 1)
        before = (rec.mean, rec.mean_count)
        if n in delays:
            res = gate.sample(0, e - delays[n])
            assert not res.accept and not res.real_step, (delays, n)
            assert (rec.mean, rec.mean_count) == before, (delays, n)
        else:
            gate.sample(0, e)
            assert rec.mean_count == min(before[1] + 1, m.MEAN_COUNT_MAX) or n == 1
    return rec.mean


def test_warmup_delays_stay_out_of_mean():
    jitter = random.Random(5)
    positions = range(2, 19)
    patterns = [p for size in (1, 2, 3) for p in combinations(positions, size)]
    for delay in (300 * NS, -300 * NS, 3_000 * NS, 1_000_000 * NS):
        for pattern in patterns:
            mean = warmup_run(dict.fromkeys(pattern, delay), jitter)
            # o averages the on-time samples only, so it stays within their +/-8 ns, less
            # a unit for each flooring step
            assert -8 * NS - 23 <= mean <= 8 * NS
    for sign in (1, -1):
        for first in (2, 3, 4):
            delays = {first + i: sign * delay * NS
                      for i, delay in enumerate((3_853, 3_197, 3_600, 345))}
            assert -8 * NS - 23 <= warmup_run(delays, jitter) <= 8 * NS


def test_warmup_late_sample_at_every_count():
    jitter = random.Random(6)
    for count in range(1, 16):
        for delay in (300 * NS, 3_000 * NS, -3_000 * NS):
            gate = m.OutlierGate(cfg=m.GateConfig(**RESET_GATE))
            rec = gate.records[0]
            while rec.count < count:
                gate.sample(0, jitter.randrange(-8 * NS, 8 * NS + 1))
            dev, median = rec.dev, rec.median
            before = (rec.mean, rec.mean_count)
            assert gate.sample(0, -delay) == m.GateResult(False, False, False)
            assert (rec.mean, rec.mean_count) == before
            assert rec.dev == dev + max(dev >> 4, 1)
            step = max(dev >> 3, 1)
            assert rec.median == (median - step if delay > 0 else median + step)


def test_warmup_late_starting_sample():
    # the on-time samples form a run and re-centre the record on the fourth (L = 4)
    for delay, on_time in ((3_000, 5), (300, 5), (-3_000, -7), (30, 0), (5_000_000, 0)):
        gate = m.OutlierGate(cfg=m.GateConfig(**RESET_GATE))
        rec = gate.records[0]
        gate.sample(0, (on_time - delay) * NS)
        assert gate.sample(0, on_time * NS) == m.GateResult(False, False, False)
        assert gate.sample(0, on_time * NS) == m.GateResult(False, True, False)
        assert gate.sample(0, on_time * NS) == m.GateResult(False, True, False)
        assert gate.sample(0, on_time * NS) == m.GateResult(False, True, True)
        assert (rec.median, rec.dev, rec.count, rec.mean, rec.mean_count) == (
            on_time * NS, 4 * NS, 1, on_time * NS, 0)
        # the W - 1 samples after the step are a warm-up that rejects a late one
        assert not gate.sample(0, (on_time - 3_000) * NS).accept
        assert (rec.mean, rec.mean_count) == (on_time * NS, 0)
        assert gate.sample(0, (on_time + 1) * NS).accept
        assert (rec.mean, rec.mean_count) == ((on_time + 1) * NS, 1)


def test_warmup_late_sample_after_real_step():
    jitter = random.Random(7)
    for late_at in range(1, 16):
        gate = m.OutlierGate(cfg=m.GateConfig(**RESET_GATE))
        rec = gate.records[0]
        for _ in range(24):
            gate.sample(0, jitter.randrange(-8 * NS, 8 * NS + 1))
        for _ in range(4):
            res = gate.sample(0, 1_000 * NS + jitter.randrange(-8 * NS, 8 * NS + 1))
        assert res.real_step and rec.count == 1
        for n in range(1, 20):
            e = 1_000 * NS + jitter.randrange(-8 * NS, 8 * NS + 1)
            before = (rec.mean, rec.mean_count)
            if n == late_at:
                assert gate.sample(0, e - 345 * NS) == m.GateResult(False, False, False)
                assert (rec.mean, rec.mean_count) == before
            else:
                assert gate.sample(0, e).accept
        assert abs(rec.mean - 1_000 * NS) <= 8 * NS


def test_warmup_fast_drift_is_not_followed():
    # 200 us per sample: every sample after the first is a new anchor, d grows by 1/16 each
    gate = m.OutlierGate(cfg=m.GateConfig(**RESET_GATE))
    rec = gate.records[0]
    gate.sample(0, 0)
    dev = rec.dev
    for n in range(1, 40):
        assert gate.sample(0, n * 200_000 * NS) == m.GateResult(False, False, False)
        assert rec.dev == dev + (dev >> 4) and rec.anchor == n * 200_000 * NS
        dev = rec.dev
    assert (rec.mean, rec.mean_count) == (0, 0)


def test_warmup_random_samples_follow_the_rules():
    rng = random.Random(11)
    for _ in range(2_000):
        cfg = m.GateConfig(k=rng.randrange(256), warmup=255, floor=rng.randrange(1 << 30),
                           d_init=rng.randrange(1, 1 << 30))
        gate = m.OutlierGate(cfg=cfg)
        rec = gate.records[0]
        gate.sample(0, 0)
        for _ in range(4):
            gate.sample(0, rng.randrange(-(1 << 34), 1 << 34))
        median, dev, thr = rec.median, rec.dev, gate.threshold(rec.dev)
        before = (rec.mean, rec.mean_count)
        r = rng.choice((-1, 1)) * rng.choice((rng.randrange(thr + 1), thr, thr + 1,
                                              rng.randrange(thr + 1, 1 << 45)))
        res = gate.sample(0, m.wrap(median + r))
        a = min(abs(r), m.DIST_MAX)
        if a <= thr:
            assert res.accept and rec.median == m.wrap(median + (r >> 2))
            assert rec.dev == m.saturate(dev + ((a - dev) >> 2), 1, m.DIST_MAX)
        else:
            assert not res.accept and (rec.mean, rec.mean_count) == before
            assert abs(m.wrap(rec.median - median)) == min(a, max(dev >> 3, 1))
            assert abs(rec.dev - dev) <= max(dev >> 4, 1)


def test_build_outs_use_offset_mean():
    servo = m.Servo()
    servo.regs.write("STEP_THR", 50)
    for port, median, mean in ((0, 100, 103), (1, 1_100, 1_110)):
        rec = servo.gate.records[port]
        rec.median, rec.mean = median * NS, mean * NS
    out = []
    servo.commit(0, out)
    assert [exp.fields for exp in out if exp.kind == "STEP"] == [(0, 103, 0)]
    assert servo.pbo == (0, 0, 0)
    servo.commit(1, out)
    assert servo.pbo == (0, 1_007, 0) and servo.mode == m.MODE_ACQUIRE
    servo.source_lost(out)
    servo.commit(0, out)
    assert servo.pbo == (0, 103, 0) and m.pbo16(servo.pbo) == servo.gate.records[0].mean


def test_loop_clamp_and_anti_windup():
    cfg = m.LoopConfig(kp_acq=m.Gain(1, 0), ki_acq=m.Gain(1, 32), clamp=1_000)
    loop = m.LoopFilter(cfg)
    res = loop.update(5_000, track=False)
    # P = 5000 pushes F past hi, and dI = 5000 > 0 is dropped
    assert res == m.LoopResult(m.FREQ_NOM + 1_000, 0, True, False)
    res = loop.update(-200, track=False)
    assert res == m.LoopResult(m.FREQ_NOM - 200 - 1, -200, False, False)
    loop.load(-(1_000 << 32))
    res = loop.update(-1, track=False)
    # F_unc = F_nom - 1000 - 1 - 1 < lo, dI < 0 is dropped
    assert res == m.LoopResult(m.FREQ_NOM - 1_000, -(1_000 << 32), False, True)


def test_loop_truncation_toward_zero():
    cfg = m.LoopConfig(kp_acq=m.Gain(3, 2), ki_acq=m.Gain(3, 34), clamp=m.CLAMP_MAX)
    loop = m.LoopFilter(cfg)
    res = loop.update(-5, track=False)
    # P = -(15 >> 2) = -3, dI = -((15 << 32) >> 34) = -(15 << 32 >> 34) = -3 * 2^30 rounded toward 0
    assert res.integ == -((15 << 32) >> 34)
    assert res.freq == m.FREQ_NOM + (res.integ >> 32) - 3


def test_loop_load_limits_and_switch():
    cfg = m.LoopConfig(kp_acq=m.Gain(1, 0), ki_acq=m.Gain(0, 0), kp_trk=m.Gain(1, 2),
                       ki_trk=m.Gain(0, 0), clamp=100)
    loop = m.LoopFilter(cfg)
    assert loop.load(1 << 50).integ == 100 << 32
    assert loop.load(-(1 << 50)).freq == m.FREQ_NOM - 100
    loop.load(0)
    res = loop.update(240, track=False)
    assert res == m.LoopResult(m.FREQ_NOM + 100, 0, True, False)

    # P of the last input, 240 >> 2 with the TRACK Kp, leaves the clamp
    res = loop.switch(True)
    assert res == m.LoopResult(m.FREQ_NOM + 60, 0, False, False)
    res = loop.switch(False)
    assert res == m.LoopResult(m.FREQ_NOM + 100, 0, True, False)

    # a load sets the last input to 0, so a switch after it gives F_nom + (I >>> 32)
    loop.load((7 << 32) + 5)
    assert loop.u_last == 0
    res = loop.switch(True)
    assert res == m.LoopResult(m.FREQ_NOM + 7, (7 << 32) + 5, False, False)
    res = loop.switch(False)
    assert res == m.LoopResult(m.FREQ_NOM + 7, (7 << 32) + 5, False, False)


def test_loop_switch_keeps_integrator():
    cfg = m.LoopConfig(kp_acq=m.Gain(1, 0), ki_acq=m.Gain(1, 0), kp_trk=m.Gain(1, 2),
                       ki_trk=m.Gain(0, 0), clamp=m.CLAMP_MAX)
    loop = m.LoopFilter(cfg)
    assert loop.update(160, track=False) == m.LoopResult(m.FREQ_NOM + 320, 160 << 32,
                                                         False, False)
    assert loop.update(480, track=False) == m.LoopResult(m.FREQ_NOM + 1_120, 640 << 32,
                                                         False, False)

    # I stays, and P takes the TRACK Kp on the last input: 480 >> 2 = 120
    res = loop.switch(True)
    assert res == m.LoopResult(m.FREQ_NOM + 760, 640 << 32, False, False)
    assert loop.switch(True) == res
    res = loop.switch(False)
    assert res == m.LoopResult(m.FREQ_NOM + 1_120, 640 << 32, False, False)

    # a TRACK update has no integral term here, and P truncates toward zero: -(5 >> 2)
    res = loop.update(-5, track=True)
    assert res == m.LoopResult(m.FREQ_NOM + 639, 640 << 32, False, False)
    res = loop.switch(False)
    assert res == m.LoopResult(m.FREQ_NOM + 635, 640 << 32, False, False)
    res = loop.switch(True)
    assert res == m.LoopResult(m.FREQ_NOM + 639, 640 << 32, False, False)

    # reset clears I and the last input
    loop.reset()
    assert loop.switch(False) == m.LoopResult(m.FREQ_NOM, 0, False, False)


def test_loop_switch_at_clamp_keeps_integrator():
    cfg = m.LoopConfig(kp_acq=m.Gain(1, 0), ki_acq=m.Gain(0, 0), kp_trk=m.Gain(1, 5),
                       ki_trk=m.Gain(0, 0), clamp=100)
    for sign, hi, lo in ((1, True, False), (-1, False, True)):
        loop = m.LoopFilter(cfg)
        loop.load(sign * (90 << 32))
        res = loop.update(sign * 320, track=False)
        assert res == m.LoopResult(m.FREQ_NOM + sign * 100, sign * (90 << 32), hi, lo)

        # P = 320 >> 5 = 10 puts F_unc exactly on the clamp, which is not beyond it
        res = loop.switch(True)
        assert res == m.LoopResult(m.FREQ_NOM + sign * 100, sign * (90 << 32), False, False)
        res = loop.switch(False)
        assert res == m.LoopResult(m.FREQ_NOM + sign * 100, sign * (90 << 32), hi, lo)

        # I is never moved by a switch, whichever way F_unc lies
        loop.update(-sign * 200, track=False)
        res = loop.switch(True)
        assert res == m.LoopResult(m.FREQ_NOM + sign * 84, sign * (90 << 32), False, False)


def test_loop_switch_with_p_at_limit():
    cfg = m.LoopConfig(kp_acq=m.Gain(0xFFFF, 0), ki_acq=m.Gain(0, 0), kp_trk=m.Gain(0, 0),
                       ki_trk=m.Gain(0, 0), clamp=m.CLAMP_MAX)
    loop = m.LoopFilter(cfg)
    loop.load(-(5 << 32))
    assert loop.update(m.U_MAX, track=False) == m.LoopResult(
        m.FREQ_NOM + m.CLAMP_MAX, -(5 << 32), True, False)
    assert loop.switch(True) == m.LoopResult(m.FREQ_NOM - 5, -(5 << 32), False, False)
    assert loop.switch(False) == m.LoopResult(
        m.FREQ_NOM + m.CLAMP_MAX, -(5 << 32), True, False)
    loop.update(m.U_MIN, track=False)
    assert loop.switch(False) == m.LoopResult(
        m.FREQ_NOM - m.CLAMP_MAX, -(5 << 32), False, True)
    assert loop.switch(True).freq == m.FREQ_NOM - 5


def test_loop_clamp_limited_to_pull_in_range():
    cfg = m.LoopConfig(kp_acq=m.Gain(1, 0), ki_acq=m.Gain(0, 0), clamp=(1 << 29) - 1)
    loop = m.LoopFilter(cfg)
    res = loop.update(m.U_MAX, track=False)
    assert res == m.LoopResult(m.FREQ_NOM + m.CLAMP_MAX, 0, True, False)
    # load flags compare v with the clamp used, not the programmed one
    assert loop.load((m.CLAMP_MAX << 32) + 1) == m.LoopResult(
        m.FREQ_NOM + m.CLAMP_MAX, m.CLAMP_MAX << 32, True, False)
    assert loop.load(-(m.CLAMP_MAX << 32)).clamp_lo is False
    # a load clears the last input
    loop.update(5, track=True)
    loop.load(0)
    assert loop.u_last == 0 and loop.switch(False).freq == m.FREQ_NOM


def test_step_threshold_on_whole_ns():
    servo = m.Servo()
    servo.regs.write("STEP_THR", 1_000)
    assert not servo.exceeds_step_threshold(1_000 * NS + NS - 1)
    assert not servo.exceeds_step_threshold(-(1_000 * NS + NS - 1))
    assert servo.exceeds_step_threshold(1_001 * NS)


def test_free_run_load_saturates():
    assert m.free_run_integ((1 << 42) - 1) == m.INTEG_MAX
    assert m.free_run_integ(0) == m.INTEG_MIN
    assert m.free_run_integ(m.FREQ_NOM + 3) == 3 << 32


def hold_blocks(memory, means, shift=0):
    for mean in means:
        for _ in range(1 << shift):
            memory.cycle(True, shift + 5, 0xFFFF_FFFF, mean, sample_valid=True, tick=False)
            memory.cycle(True, shift + 5, 0xFFFF_FFFF, mean, tick=True)


def test_holdover_line_fit():
    memory = m.HoldoverMemory()
    # means 100, 103, 106, 109: sum 418, weighted sum 642, T = 30, D_4 = 10, b = 3
    hold_blocks(memory, [100, 103, 106, 109])
    assert (memory.fill, memory.sum_f, memory.sum_kf) == (4, 418, 642)
    assert memory.fit(0) == (104, 3)
    assert memory.cycle(True, 5, 0xFFFF_FFFF, 7, freeze=True) == 104 + 3 * 4 // 2
    assert memory.cycle(True, 5, 0xFFFF_FFFF, 7, tick=True) == 113
    assert memory.cycle(True, 5, 0xFFFF_FFFF, 7, tick=True, clamp_hi=True) == 113
    assert memory.cycle(True, 5, 0xFFFF_FFFF, 7, tick=True, clamp_lo=True) == 116
    assert memory.cycle(True, 5, 0xFFFF_FFFF, 7, freeze=True) is None
    memory.cycle(True, 5, 0xFFFF_FFFF, 7, clear=True)
    assert memory.fill == 0 and not memory.frozen


def test_holdover_partial_block_at_freeze():
    memory = m.HoldoverMemory()
    # blocks of 2 updates, T = 200, b = (200 >> 1) // 10 = 10 per update, M = 130
    hold_blocks(memory, [100, 120, 140, 160], shift=1)
    assert memory.fit(1) == (130, 10)
    memory.cycle(True, 6, 0xFFFF_FFFF, 500, sample_valid=True, tick=True)
    # one tick into the next block, whose samples are dropped: 130 + 10 * (4 * 2 + 2) / 2
    assert memory.cycle(True, 6, 0xFFFF_FFFF, 0, freeze=True) == 180
    assert memory.fill == 4 and memory.block_count == 0


def test_holdover_falling_slope_and_cap():
    memory = m.HoldoverMemory()
    hold_blocks(memory, [-100, -103, -106, -109], shift=1)
    # T = -30, (30 >> 1) // 10 = 1, so b = -1 per update over blocks of 2 updates
    assert memory.fit(1) == (-104, -1)
    assert memory.cycle(True, 6, 0xFFFF_FFFF, 0, freeze=True) == -104 + ((-1 * 8) >> 1)
    memory = m.HoldoverMemory()
    hold_blocks(memory, [0, 1 << 20, 2 << 20])
    assert memory.fit(0) == (1 << 20, 1 << 20)
    # capped at max_drift * 2^16, halving floors
    est = memory.cycle(True, 5, 3, 0, freeze=True)
    assert memory.slope == 3 << 16 and est == (1 << 20) + ((3 << 16) * 3 >> 1)


def test_holdover_means_and_ring():
    memory = m.HoldoverMemory()
    for sample in (-7, -6):
        memory.cycle(True, 5, 0, sample, sample_valid=True)
    memory.cycle(True, 5, 0, 0, tick=True)
    # -13 / 2 truncates toward zero
    assert memory.ring == [-6]
    # an empty block takes the sample on its closing cycle
    memory.cycle(True, 5, 0, 41, tick=True)
    assert memory.ring == [-6, 41]
    # record low holds the partial block
    memory.cycle(False, 5, 0, 9, sample_valid=True, tick=True)
    assert memory.fill == 2 and memory.block_count == 0
    values = [((k * 7919) % 1000) - 500 for k in range(40)]
    memory = m.HoldoverMemory()
    hold_blocks(memory, values)
    kept = values[-32:]
    assert memory.fill == 32 and memory.sum_f == sum(kept)
    assert memory.sum_kf == sum(k * f for k, f in enumerate(kept))


def test_holdover_without_slope():
    memory = m.HoldoverMemory(drift_en=False)
    hold_blocks(memory, [100, 103, 106, 109])
    assert memory.cycle(True, 5, 0xFFFF_FFFF, 0, freeze=True) == 104
    assert memory.cycle(True, 5, 0xFFFF_FFFF, 0, tick=True) == 104
    memory = m.HoldoverMemory()
    hold_blocks(memory, [100])
    assert memory.cycle(True, 5, 0xFFFF_FFFF, -55, freeze=True) == -55


def test_holdover_block_count_limit():
    memory = m.HoldoverMemory()
    for _ in range(m.HOLD_BLOCK_MAX):
        memory.cycle(True, 5, 0, 2, sample_valid=True)
    memory.cycle(True, 5, 0, 1 << 40, sample_valid=True, tick=True)
    assert memory.ring == [2]


def test_quality_table():
    assert m.own_quality(m.MODE_FREE_RUN, 0, 0) == 15
    assert m.own_quality(m.MODE_ACQUIRE, 12, 0) == 14
    assert m.own_quality(m.MODE_TRACK, 2, 0) == 3
    assert m.own_quality(m.MODE_HOLDOVER, 2, 32) == 4
    assert m.own_quality(m.MODE_HOLDOVER, 2, 31) == 6
    assert m.own_quality(m.MODE_HOLDOVER, 2, 1) == 14


def test_seconds_check():
    # arrival at 100.000000500 s with 500 ns delay: the master launched at 100 s
    arrival = (100, 500, 0)
    assert m.seconds_mismatch(100, arrival, 500 * NS, (0, 0, 0), 0) == 0
    assert m.seconds_mismatch(116, arrival, 500 * NS, (0, 0, 0), 0) == 1
    assert m.seconds_mismatch(84, arrival, 500 * NS, (0, 0, 0), 0) == -1
    assert m.seconds_mismatch(107, arrival, 500 * NS, (0, 0, 0), 0) == 0
    assert m.seconds_mismatch(108, arrival, 500 * NS, (0, 0, 0), 0) == 1


def test_seconds_check_modulo_2_48():
    # master at 0.3 s, our time at 2^48 - 37.25 s, PBO +37.25 s: o = wrap(0.3 s - 10.75 s)
    sec = m.NS_PER_SEC * NS
    arrival = ((1 << 48) - 38, 750_000_000, 0)
    pbo = (37, 250_000_000, 0)
    mean = 5 * sec + 550_000_000 * NS
    assert m.seconds_mismatch(0, arrival, 0, pbo, mean) == 0
    assert m.seconds_mismatch(16, arrival, 0, pbo, mean) == 1
    assert m.seconds_mismatch((1 << 48) - 16, arrival, 0, pbo, mean) == -1
    assert m.seconds_mismatch((1 << 48) - 9, arrival, 0, pbo, mean) == -1
    assert m.seconds_mismatch((1 << 48) - 8, arrival, 0, pbo, mean) == 0
    # reduced into [-2^47, 2^47 - 1]
    assert m.seconds_mismatch(1 << 47, (0, 0, 0), 0, (0, 0, 0), 0) == -(1 << 43)
    assert m.seconds_mismatch((1 << 47) - 1, (0, 0, 0), 0, (0, 0, 0), 0) == 1 << 43


def test_seconds_check_reads_offset_mean():
    servo = m.Servo()
    servo.src, servo.mode = 0, m.MODE_TRACK
    rec = servo.gate.records[0]
    # E = 100.2 s - 0.4 s from the offset mean, so k = floor((107 - 99 + 8) / 16) = 1
    # (the median would give E = 100.8 s and k = 0)
    rec.median, rec.mean = 600_000_000 * NS, -400_000_000 * NS
    msg = m.decode_payload(m.make_seconds_payload(107))
    out = []
    servo.seconds_message(0, msg, (100, 200_000_000, 0), out)
    assert out == [] and servo.pending_k == 1
    msg = m.decode_payload(m.make_seconds_payload(108))
    servo.seconds_message(0, msg, (101, 200_000_000, 0), out)
    assert [exp.fields for exp in out if exp.kind == "STEP"] == [(16, 0, 0)]
    # S_c - S_e = 2^47 - 1 gives k = 2^43, a step of 2^47 s taken modulo 2^48 as signed
    out = []
    msg = m.decode_payload(m.make_seconds_payload((1 << 47) + 98))
    for _ in range(2):
        servo.seconds_message(0, msg, (99, 800_000_000, 0), out)
    assert [exp.fields for exp in out if exp.kind == "STEP"] == [(-(1 << 47), 0, 0)]


LATENCY = {"GRSP": {m.GATE_SAMPLE: 11, m.GATE_RESTART: 1, m.GATE_ADJUST: 14},
           "LRSP": {m.LOOP_UPDATE: 13, m.LOOP_SWITCH: 13, m.LOOP_LOAD: 5}}


class TraceWriter:
    """Writes the model's own expectations as trace lines with the specified latencies."""

    def __init__(self, kp_write=None):
        self.servo = m.Servo()
        self.hold = m.HoldoverMemory()
        self.lines = []
        self.clock = 0
        self.requests = {}
        # (register, value) of a gain of the new set, written just ahead of the first switch
        self.kp_write = kp_write
        self.integ = 0
        self.record = 0

    def emit(self, kind, *fields, gap=1):
        self.clock += gap
        self.lines.append(f"{self.clock} {kind} " + " ".join(str(f) for f in fields))

    def cfg(self, name, value):
        self.emit("CFG", name, value)
        self.servo.regs.write(name, value)
        self.servo.sync_config()

    def request(self, unit, op, *fields):
        self.emit(unit, op, *fields)
        self.requests[unit[0] + "RSP"] = (op, self.clock)

    def response(self, unit, *fields):
        op, clock = self.requests[unit]
        self.clock = clock + LATENCY[unit][op] - 1
        self.emit(unit, *fields)

    def expected(self, out):
        for exp in out:
            fields = [0 if f is None else f for f in exp.fields]
            if exp.kind == "PD":
                self.emit("PD", *fields, gap=10)
            elif exp.kind == "GREQ":
                self.request("GREQ", *fields)
                if fields[0] != m.GATE_SAMPLE:
                    self.response("GRSP", 0, 0, 0)
            elif exp.kind == "GRSP":
                self.response("GRSP", *fields)
            elif exp.kind == "LREQ":
                if fields[0] == m.LOOP_SWITCH and self.kp_write:
                    self.cfg(*self.kp_write)
                    self.kp_write = None
                self.request("LREQ", *(fields + [0, 0, 0, 0])[:4])
            elif exp.kind == "LRSP":
                self.response("LRSP", *fields)
                self.integ = fields[1]
            elif exp.kind == "SEL":
                self.emit("SEL", *(fields[:5] + [0, 0]))
            elif exp.kind == "MODE":
                self.emit("MODE", *fields)
                if self.record != int(fields[0] == m.MODE_TRACK):
                    self.record = int(fields[0] == m.MODE_TRACK)
                    self.emit("HLEVEL", self.record, 0, 0, gap=0)
            elif exp.kind == "HSAMP":
                self.emit("HSAMP", *fields)
                self.hold.cycle(self.record, 5, 0xFFFF_FFFF, fields[0], sample_valid=True)
            elif exp.kind == "HCLEAR":
                self.emit("HOLD", 0, 1, 0, 0, 0)
                self.hold.cycle(self.record, 5, 0xFFFF_FFFF, self.integ, clear=True)
            elif exp.kind != "HFREEZE":
                self.emit(exp.kind, *fields)

    def tick(self):
        self.emit("TICK", gap=400)
        est = self.hold.cycle(self.record, 5, 0xFFFF_FFFF, self.integ, tick=True)
        if est is not None:
            self.estimate(est, 12)

    def estimate(self, est, gap):
        self.emit("HOLD", 0, 0, 1, est, self.hold.fill, gap=gap)
        out = []
        self.servo.load(est, out, "holdover estimate")
        self.expected(out)


def synthetic_trace(standby_port=False, kp_write=None):
    """Qualify and select port 0, track, then lose it and ride holdover for two ticks."""
    w = TraceWriter(kp_write)
    servo = w.servo
    for name, value in (("PORT_CTRL[0]", 0x0880_0001), ("PATH_DELAY[0]", 1_500 * NS),
                        ("KP_ACQ", (12 << 16) | 63292), ("KI_ACQ", (18 << 16) | 34157),
                        ("KP_TRK", (14 << 16) | 63292), ("KI_TRK", (22 << 16) | 34157),
                        ("LOCK_COUNT", 3), ("HOLD_CTRL", 5), ("CTRL", 1)):
        w.cfg(name, value)
    w.emit("STATE", 0, m.PORT_QUALIFYING)
    servo.state[0] = m.PORT_QUALIFYING
    servo.gate.restart(0)
    w.expected([m.Expected("GREQ", (m.GATE_RESTART, 0, 0), "")])
    stamp_ns = 2_500
    for k in range(40):
        if k == 20:
            w.emit("STATE", 0, m.PORT_STANDBY)
            servo.state[0] = m.PORT_STANDBY
            w.emit("SEL", 0, 0, 0, 0, 0, 1, 0)
            w.emit("STATE", 0, m.PORT_SELECTED)
            servo.state[0] = m.PORT_SELECTED
            out = []
            servo.commit(0, out)
            w.expected(out)
        payload = m.make_time_payload(ns=30_517 * k + 1_000, sec_low=0, seq=k, quality=2)
        stamp = (0, 30_517 * k + stamp_ns + (k % 3), 0x1234)
        w.emit("MSG", 0, payload, *stamp, 0, gap=300)
        if w.kp_write:
            # The switch reads the gain written ahead of its request, and the update
            # before it uses the other set, so the write is applied for the whole message.
            probe = copy.deepcopy(servo)
            out = []
            probe.time_message(0, m.decode_payload(payload), stamp, out)
            if any(exp.kind == "LREQ" and exp.fields[0] == m.LOOP_SWITCH for exp in out):
                servo.regs.write(*w.kp_write)
                servo.sync_config()
        out = []
        servo.time_message(0, m.decode_payload(payload), stamp, out)
        w.expected(out)
        w.emit("TE", 1_000 * (k % 5), 0)
        w.tick()
    if standby_port:
        w.emit("STATE", 1, m.PORT_STANDBY)

    # loss of the source
    w.emit("STATE", 0, m.PORT_FAILED, gap=50)
    out = []
    servo.source_lost(out)
    w.emit("MODE", m.MODE_HOLDOVER, 0, 0, gap=3)
    w.record = 0
    w.emit("HLEVEL", 0, 0, 0, gap=0)
    w.emit("HOLD", 1, 0, 0, 0, w.hold.fill, gap=0)
    est = w.hold.cycle(0, 5, 0xFFFF_FFFF, w.integ, freeze=True)
    w.estimate(est, 300)
    for _ in range(2):
        w.tick()
    return w.lines


def run_checker(lines, *options):
    import subprocess
    import tempfile
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "check_trace.py")
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "trace.txt")
        with open(path, "w", encoding="ascii") as out:
            out.write("\n".join(lines) + "\n")
        result = subprocess.run([sys.executable, script, path, "--te-start", "0", *options],
                                capture_output=True, text=True, check=False)
    return result.returncode, result.stdout


def replace_field(lines, marker, field, delta):
    index = next(i for i, line in enumerate(lines) if marker in line)
    words = lines[index].split()
    words[field] = str(int(words[field]) + delta)
    return lines[:index] + [" ".join(words)] + lines[index + 1:]


def shift_clock(lines, marker, delta):
    index = next(i for i, line in enumerate(lines) if marker in line)
    words = lines[index].split()
    words[0] = str(int(words[0]) + delta)
    return lines[:index] + [" ".join(words)] + lines[index + 1:]


def test_check_trace_accepts_model_trace():
    lines = synthetic_trace()
    assert any(" LREQ 0 " in line for line in lines)
    assert any(" MODE 2 " in line for line in lines)
    assert sum(" HOLD 0 0 1 " in line for line in lines) == 3
    code, text = run_checker(lines)
    assert code == 0, text
    assert "time error within +/-4000 ps: 1.000000" in text
    assert "not covered 0" in text


def test_check_trace_switch_after_kp_write():
    lines = synthetic_trace(kp_write=("KP_TRK", (14 << 16) | 60000))
    index = next(i for i, line in enumerate(lines) if " LREQ 2 " in line)
    assert " CFG KP_TRK " in lines[index - 1]
    rsp = next(line for line in lines[index:] if " LRSP " in line)
    assert int(rsp.split()[0]) - int(lines[index].split()[0]) == 13
    code, text = run_checker(lines)
    assert code == 0, text
    code, text = run_checker(shift_clock(lines, rsp, -3))
    assert code != 0, "a switch answered in 10 cycles passed"
    code, text = run_checker(shift_clock(lines, rsp, 1))
    assert code != 0, "a switch answered in 14 cycles passed"
    # the switch forms P with the Kp written just ahead of it, and leaves I alone
    plain = synthetic_trace()
    plain_rsp = next(line for line in plain if " LREQ 2 " in line)
    plain_rsp = next(line for line in plain[plain.index(plain_rsp):] if " LRSP " in line)
    assert rsp.split()[2] != plain_rsp.split()[2]
    assert rsp.split()[3] == plain_rsp.split()[3]
    stale_rsp = " ".join(rsp.split()[:2] + plain_rsp.split()[2:])
    stale = [stale_rsp if line == rsp else
             line.replace(rsp.split()[2], plain_rsp.split()[2])
             if " FREQ " in line and line.split()[2] == rsp.split()[2] else line
             for line in lines]
    code, text = run_checker(stale)
    assert code != 0, "a switch formed with the Kp from before the write passed"


def test_check_trace_rejects_faults():
    lines = synthetic_trace()
    first_est = next(line for line in lines if " HOLD 0 0 1 " in line)
    faults = {
        "changed integrator": replace_field(lines, " LRSP ", 3, 1),
        "missing response": [line for line in lines if " GRSP " not in line],
        "unparsed line": lines + ["12 PD 1 2"],
        "no updates": [line for line in lines if " MSG " not in line and " PD " not in line
                       and " GREQ 0 " not in line and " GRSP " not in line],
        "late loop response": shift_clock(lines, " LRSP ", 1),
        "word not handed over": [line for line in lines if " FREQ " not in line],
        "holdover sample changed": replace_field(lines, " HSAMP ", 2, 1),
        "holdover sample missing": [line for line in lines if " HSAMP " not in line],
        "record level missing": [line for line in lines if " HLEVEL " not in line],
        "holdover estimate changed": [line if line != first_est else
                                      " ".join(line.split()[:5] + [str(int(line.split()[5]) + 1),
                                                                   line.split()[6]])
                                      for line in lines],
        "holdover estimate missing": [line for line in lines if line != first_est],
        "holdover despite a standby port": synthetic_trace(standby_port=True),
    }
    for name, faulty in faults.items():
        code, text = run_checker(faulty)
        assert code != 0, f"{name} passed: {text}"
    code, text = run_checker(lines, "--drift-en", "0")
    assert code != 0, "an estimate with the slope passed as DRIFT_EN = 0"


def move_line(lines, index, clock, before):
    """Move line index to the given clock, placed just ahead of the line text before."""
    words = lines[index].split()
    words[0] = str(clock)
    moved = " ".join(words)
    rest = lines[:index] + lines[index + 1:]
    target = rest.index(before)
    return rest[:target] + [moved] + rest[target:]


def set_field(lines, index, field, value):
    words = lines[index].split()
    words[field] = str(value)
    return lines[:index] + [" ".join(words)] + lines[index + 1:]


def clock_of(line):
    return int(line.split()[0])


def commit_in_one_clock(lines):
    """The first-selection MODE line written in the clock of the commit, its port state a
    clock later, as the table orders lines of one clock."""
    commit = next(i for i, line in enumerate(lines) if " SEL " in line and line.endswith(" 1 0"))
    selected = next(i for i in range(commit, len(lines)) if " STATE 0 3" in lines[i])
    lines = set_field(lines, selected, 0, clock_of(lines[commit]) + 1)
    mode = next(i for i in range(selected, len(lines)) if " MODE 1 " in lines[i])
    return move_line(lines, mode, clock_of(lines[commit]), lines[selected])


def switch_with_word(lines, clocks_early=0):
    """The switch requested in the clock in which the counter takes the update's word."""
    index = next(i for i, line in enumerate(lines) if " LREQ 2 " in line)
    word = max(i for i in range(index) if " FREQ " in lines[i])
    rsp = next(i for i in range(index, len(lines)) if " LRSP " in lines[i])
    delta = clock_of(lines[word]) - clocks_early - clock_of(lines[index])
    lines = set_field(lines, rsp, 0, clock_of(lines[rsp]) + delta)
    return move_line(lines, index, clock_of(lines[word]) - clocks_early, lines[word])


def message_with_last_sel(lines, sel_port=None):
    """A queue transfer in the clock of the previous message's selector update."""
    msgs = [i for i, line in enumerate(lines) if " MSG " in line]
    index = msgs[5]
    sel = max(i for i in range(index) if " SEL 1 " in lines[i])
    if sel_port is not None:
        lines = set_field(lines, sel, 3, sel_port)
    return move_line(lines, index, clock_of(lines[sel]), lines[sel])


def test_check_trace_events_of_one_clock():
    lines = synthetic_trace()
    variants = {
        "MODE in the commit clock": commit_in_one_clock(lines),
        "switch with the word transfer": switch_with_word(lines),
        "message with the last selector update": message_with_last_sel(lines),
    }
    variants["all three"] = message_with_last_sel(switch_with_word(commit_in_one_clock(lines)))
    for name, variant in variants.items():
        assert variant != lines, name
        code, text = run_checker(variant)
        assert code == 0, f"{name}: {text}"
        assert "not covered 0" in text, f"{name}: {text}"
    committed = commit_in_one_clock(lines)
    mode = next(i for i, line in enumerate(committed) if " MODE 1 " in line)
    faults = {
        "wrong source in the commit clock": set_field(committed, mode, 4, 1),
        "wrong mode in the commit clock": set_field(committed, mode, 2, m.MODE_TRACK),
        "switch a clock before the word": switch_with_word(lines, clocks_early=1),
        "wrong port on the selector update": message_with_last_sel(lines, sel_port=1),
    }
    for name, faulty in faults.items():
        code, text = run_checker(faulty)
        assert code != 0, f"{name} passed: {text}"


def test_check_trace_undriven_fields():
    lines = synthetic_trace()
    restart = next(i for i, line in enumerate(lines) if " GREQ 1 " in line)
    code, text = run_checker(set_field(lines, restart, 4, "x"))
    assert code != 0 and "FORMAT" in text and "unparsed 0" in text, text
    rsp = next(i for i, line in enumerate(lines) if " LRSP " in line)
    code, text = run_checker(set_field(lines, rsp, 3, "x"))
    assert code != 0 and "unparsed 1" in text, text


def test_check_trace_restarted_file_and_te_modulo():
    lines = synthetic_trace()
    code, text = run_checker(lines + ["5 TICK"])
    assert code != 0, "a clock running backwards passed"
    te = [i for i, line in enumerate(lines) if " TE " in line]
    wrapped = set_field(lines, te[0], 2, 16 * 10**12 + 1000)
    wrapped = set_field(wrapped, te[1], 2, -16 * 10**12 - 1000)
    code, text = run_checker(wrapped)
    assert code == 0 and "4000 ps: 1.000000" in text, text


def acquiring_servo(lock_count, lock_thr=20 * NS):
    """Servo in ACQUIRE on port 0 whose gate accepts every sample."""
    servo = m.Servo()
    servo.regs.write("LOCK_COUNT", lock_count)
    servo.regs.write("LOCK_THR", lock_thr)
    servo.sync_config()
    servo.gate.sample = lambda port, e: m.GateResult(True, True, False)
    servo.src = 0
    servo.mode = m.MODE_ACQUIRE
    return servo


def feed(servo, errors, port=0):
    """Messages whose phase error is each of errors in turn. Returns the number of the
    message that locked, or None."""
    for number, u in enumerate(errors, 1):
        arrival = (10_000 * NS) - u
        stamp = (0, arrival >> 16, arrival & 0xFFFF)
        out = []
        servo.time_message(port, m.Message(kind=0, ns=10_000), stamp, out)
        assert next(exp for exp in out if exp.kind == "PD").fields[2] == u
        if any(exp.why == "lock gained" for exp in out):
            assert servo.mode == m.MODE_TRACK
            assert number == len(errors), (number, len(errors))
            return number
        assert servo.mode == m.MODE_ACQUIRE
    return None


def test_lock_block_mean_at_the_limit():
    # n = 16, LOCK_THR = 20 ns: a block passes when |S| <= 20 ns, so 16 samples of 1.25 ns
    # pass exactly, and one raw unit more fails
    exact = [5 * NS // 4] * 16
    over = exact[:-1] + [5 * NS // 4 + 1]
    assert feed(acquiring_servo(16), exact + exact) == 32
    assert feed(acquiring_servo(16), [-u for u in exact + exact]) == 32
    # pass, fail, pass, pass
    servo = acquiring_servo(16)
    assert feed(servo, exact + over + exact) is None
    assert feed(servo, exact) == 16
    # fail, then two passing blocks
    servo = acquiring_servo(16)
    assert feed(servo, [-u for u in over] + exact) is None
    assert feed(servo, exact) == 16


def test_lock_block_of_large_errors_with_small_mean():
    # every |u| just below LOCK_THR, alternating in sign, so S = 0
    swing = [20 * NS - 1, -(20 * NS - 1)] * 8
    assert feed(acquiring_servo(16), swing * 2) == 32
    # a steady 1.3 ns fails every block (S = 20.8 ns)
    assert feed(acquiring_servo(16), [13 * NS // 10] * 160) is None


def test_lock_count_zero_and_one():
    # every sample is a block, which passes when 16 |u| <= LOCK_THR, i.e. |u| <= 1.25 ns
    for count in (0, 1):
        assert feed(acquiring_servo(count), [5 * NS // 4, -5 * NS // 4]) == 2
        servo = acquiring_servo(count)
        assert feed(servo, [5 * NS // 4 + 1, 0, 10 * NS, 0, 5 * NS // 4 + 1, 0]) is None
        assert feed(servo, [0]) == 1


def test_lock_sample_at_threshold_empties_block():
    # n = 4: a passing block, two more samples, then one at LOCK_THR, which empties the
    # block and clears the pass flag, so two more blocks are needed
    servo = acquiring_servo(4)
    assert feed(servo, [0] * 6 + [20 * NS] + [0] * 4) is None
    assert feed(servo, [0] * 4) == 4
    servo = acquiring_servo(4)
    assert feed(servo, [0] * 4 + [-20 * NS] + [0] * 4) is None
    assert feed(servo, [0] * 4) == 4
    # one raw unit below LOCK_THR joins the block
    assert feed(acquiring_servo(4), [0] * 4 + [20 * NS - 1, 1 - 20 * NS, 0, 0]) == 8


def test_lock_block_cleared_on_mode_change():
    # a holdover and a return clear the pass flag and the block
    servo = acquiring_servo(4)
    assert feed(servo, [0] * 6) is None
    out = []
    servo.source_lost(out)
    servo.commit(0, out)
    assert servo.mode == m.MODE_ACQUIRE
    assert feed(servo, [0] * 4) is None
    assert feed(servo, [0] * 4) == 4
    # a switchover in ACQUIRE keeps them
    servo = acquiring_servo(4)
    assert feed(servo, [0] * 6) is None
    servo.commit(1, [])
    assert servo.src == 1
    assert feed(servo, [0] * 2, port=1) == 2
    # a lock loss and a real lock need two blocks again
    servo.regs.write("UNLOCK_COUNT", 2)
    for u in (200 * NS, 200 * NS):
        feed_track(servo, u, port=1)
    assert servo.mode == m.MODE_ACQUIRE
    assert feed(servo, [0] * 8, port=1) == 8


def feed_track(servo, u, port=0):
    arrival = (10_000 * NS) - u
    servo.time_message(port, m.Message(kind=0, ns=10_000), (0, arrival >> 16, arrival & 0xFFFF),
                       [])


def test_unlock_run():
    servo = acquiring_servo(1)
    feed(servo, [0, 0])
    assert servo.mode == m.MODE_TRACK
    servo.regs.write("UNLOCK_COUNT", 3)
    for u in (101 * NS, -101 * NS, 100 * NS, 101 * NS, 101 * NS):
        feed_track(servo, u)
    assert servo.mode == m.MODE_TRACK
    feed_track(servo, -101 * NS)
    assert servo.mode == m.MODE_ACQUIRE


def test_real_step_in_track_is_a_lock_loss():
    for mode in (m.MODE_ACQUIRE, m.MODE_TRACK):
        servo = m.Servo()
        servo.src = 0
        servo.state[0] = m.PORT_SELECTED
        servo.mode = mode
        servo.loop.update(5_000, mode == m.MODE_TRACK)
        reference = m.LoopFilter(servo.loop.cfg)
        reference.update(5_000, mode == m.MODE_TRACK)
        servo.gate.sample = lambda port, e: m.GateResult(False, True, True)
        payload = m.make_time_payload(ns=0, sec_low=0)
        out = []
        servo.time_message(0, m.decode_payload(payload), (0, 2_000_000, 0), out)
        kinds = [exp.kind for exp in out]
        assert servo.mode == m.MODE_ACQUIRE and "STEP" in kinds
        assert kinds.index("STEP") < kinds.index("MODE")
        if mode == m.MODE_ACQUIRE:
            assert "LREQ" not in kinds and "HCLEAR" not in kinds
            continue
        assert "HCLEAR" in kinds and "HSAMP" not in kinds
        lreq = next(exp for exp in out if exp.kind == "LREQ")
        assert lreq.fields[:2] == (m.LOOP_SWITCH, 0)
        want = reference.switch(False)
        lrsp = next(exp for exp in out if exp.kind == "LRSP")
        assert lrsp.fields == (want.freq, want.integ, int(want.clamp_hi), int(want.clamp_lo))
        assert next(exp for exp in out if exp.kind == "MODE").fields[0] == m.MODE_ACQUIRE


def run_all():
    tests = [(name, func) for name, func in sorted(globals().items())
             if name.startswith("test_") and callable(func)]
    failed = 0
    for name, func in tests:
        try:
            func()
        except AssertionError as exc:
            failed += 1
            print(f"FAILED {name}: {exc!r}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return failed == 0


if __name__ == "__main__":
    sys.exit(0 if run_all() else 1)
