#!/usr/bin/env python3
import argparse
import hashlib
import re
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import check_trace as ct  # noqa: E402
import pfc_model as pm  # noqa: E402

CODES = ROOT / "dv" / "tests" / "cases" / "codes"
failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL " + message)


def load(name, m_max, lanes=8):
    cfg = pm.Config.default(lanes=lanes, m_max=m_max, t_max=min(64, m_max // 2))
    return cfg, pm.Code.from_words(pm.read_slot_hex(CODES / name / "slot.hex"), cfg)


# LITERAL SCHEDULE
def literal_decode(code, llr_u, llr_v, processors, offset, slots, since, erase, phases, m_max):
    """One check at a time, as the message rules read; inputs and outputs per bit and edge."""
    n, lanes = llr_u.shape
    lam = {"v": llr_v.astype(np.int64), "u": llr_u.astype(np.int64)}
    incoming = {kind: [[lam[kind][t].copy() for _ in range(3)] for t in range(n)] for kind in "vu"}
    hard = {}
    for _ in range(processors):
        c2v = {kind: [[np.zeros(lanes, np.int64) for _ in range(3)] for t in range(n)] for kind in "vu"}
        for s in range(n):
            a, b1, b2, b3 = code.delays[phases[s]]
            terms = [("v", 0, 0), ("v", code.m, 1), ("v", a, 2), ("u", b1, 0), ("u", b2, 1), ("u", b3, 2)]
            inputs, masked = [], []
            for kind, delay, edge in terms:
                if delay > since[s]:
                    inputs.append(np.full(lanes, 0 if erase[s] else pm.MSG_MAX))
                    masked.append(True)
                else:
                    inputs.append(incoming[kind][s - delay][edge])
                    masked.append(False)
            for i, (kind, delay, edge) in enumerate(terms):
                others = [inputs[j] for j in range(6) if j != i]
                sign = np.ones(lanes, np.int64)
                for value in others:
                    sign = np.where(value < 0, -sign, sign)
                magnitude = np.min(np.abs(np.stack(others)), axis=0)
                message = sign * np.maximum(magnitude - offset, 0)
                t = s - delay
                if not masked[i] and slots[s] - slots[t] <= m_max:
                    c2v[kind][t][edge] = message
        for kind in "vu":
            for t in range(n):
                c = c2v[kind][t]
                total = lam[kind][t] + c[0] + c[1] + c[2]
                incoming[kind][t] = [np.clip(total - c[i], -pm.MSG_MAX, pm.MSG_MAX) for i in range(3)]
                hard.setdefault(kind, np.zeros((n, lanes), np.uint8))[t] = total < 0
    return hard["u"], hard["v"]


def test_literal():
    rng = np.random.default_rng(7)
    cases = [("m32_default_s1", 32), ("m16_t3", 16), ("m32_odd", 32), ("m128_default_s2", 128)]
    for number, (name, m_max) in enumerate(cases * 2):
        cfg, code = load(name, m_max)
        n = int(rng.integers(code.m, 3 * code.m + 5))
        start_phase = int(rng.integers(0, code.t))
        rate = int(rng.integers(0, 4))
        u = rng.integers(0, 2, (n, cfg.lanes))
        uu, vv, _ = pm.encode(code, u, False, cfg, start_phase=start_phase)
        sigma = 0.7
        llr = np.clip(np.rint((1 - 2.0 * np.stack([uu, vv]) + sigma * rng.standard_normal((2, n, cfg.lanes)))
                              * 2 / sigma ** 2), -31, 31).astype(int)
        sent = np.array([code.v_sent(rate, k) for k in range(n)], bool)
        llr[1][~sent] = 0
        steps = np.ones(n, int)
        steps[0] = 0
        gaps = rng.random(n) < 0.03
        steps[gaps] += rng.integers(1, m_max + 3, gaps.sum())
        slots = np.cumsum(steps) + 1000
        since = np.minimum(np.arange(n), m_max)
        erase = np.full(n, bool(number % 2)) & (since < m_max)
        phases = (start_phase + np.arange(n)) % code.t
        processors = int(rng.integers(1, 5))
        offset = int(rng.integers(0, 3))
        ours = pm.decode_fixed(code, llr[0], llr[1], processors, offset, slots=slots, since=since, erase=erase,
                               m_max=m_max, phases=phases)
        theirs = literal_decode(code, llr[0], llr[1], processors, offset, slots, since, erase, phases, m_max)
        same = all(np.array_equal(a, b) for a, b in zip(ours, theirs))
        check(same, f"{name}: decode_fixed against the literal schedule (n {n}, phase {start_phase}, "
                    f"{gaps.sum()} gaps, erase {int(erase[0])}, {processors} processors, offset {offset})")


# NOISELESS CHAINS THROUGH THE DECODER PATH
def beats_of(cfg, frames, value):
    """Halves of a chain encoded with the model's encoder, packed two to a beat."""
    enc = pm.EncoderPath(cfg)
    fresh = True
    sent = {}
    rng = np.random.default_rng(3)
    for frame in frames:
        enc.push(pm.Descriptor(0, frame["length"], frame["slot"], frame["rate"], frame["term"], frame["tag"],
                               frame["code"], fresh, 0))
        fresh = bool(frame["term"])
        start = len(enc.halves)
        for i in range(frame["length"]):
            enc.info(0, int(rng.integers(0, 1 << cfg.lanes)), 0, int(i == frame["length"] - 1))
        frame["halves"] = enc.halves[start:]
        sent[frame["tag"]] = {h.step: h.data for h in frame["halves"] if h.first}
    halves = [h for frame in frames if not frame.get("lost") for h in frame["halves"]]
    beats = []
    for index in range(0, len(halves), 2):
        pair = halves[index:index + 2]
        data = 0
        user = int(len(pair) == 1)
        for h, half in enumerate(pair):
            bits = np.array([(half.data >> lane) & 1 for lane in range(cfg.lanes)])
            for lane, llr in enumerate(value(bits)):
                data |= (int(llr) & 0x3F) << (6 * (h * cfg.lanes + lane))
            user |= half.sof << (1 + h) | half.eof << (3 + h) | half.mrk << (5 + h)
            user |= (half.tag if half.sof else 0) << (7 + 16 * h)
        beats.append((data, user, int(any(half.eof for half in pair))))
    return beats, sent


def run_path(cfg, frames, beats, active=None):
    dec = pm.DecoderPath(cfg)
    fresh = True
    for frame in frames:
        dec.push(pm.Descriptor(1, frame["length"], frame["slot"], frame["rate"], frame["term"], frame["tag"],
                               frame["code"], fresh, 0, active or cfg.num_proc, 1))
        fresh = bool(frame["term"])
    for cycle, (data, user, last) in enumerate(beats):
        dec.llr(2 * cycle + 10, data, user, last)
    dec.advance(float("inf"))
    dec.decide()
    return dec


def test_clean_chains():
    saturated = lambda bits: np.where(bits == 1, -pm.LLR_MAX, pm.LLR_MAX)  # noqa: E731
    for name, m_max in (("m32_default_s1", 32), ("m128_default_s1", 128), ("m64_t3", 64)):
        cfg, code = load(name, m_max)
        cfg = pm.Config.default(lanes=cfg.lanes, m_max=m_max, t_max=cfg.t_max, num_proc=4)
        m = code.m
        frames = [{"length": 2 * m + 3, "rate": 1, "term": 0}, {"length": m // 2, "rate": 3, "term": 0, "before_loss": 1},
                  {"length": m + 1, "rate": 0, "term": 0, "lost": True}, {"length": 3 * m, "rate": 2, "term": 1},
                  {"length": 5, "rate": 0, "term": 1}]
        for i, frame in enumerate(frames):
            frame.update(slot=0, tag=0x40 + i, code=code)
        beats, sent = beats_of(cfg, frames, saturated)
        dec = run_path(cfg, frames, beats)
        bound = {frame.desc.tag: frame for frame in dec.frames}
        check(sorted(bound) == [0x40, 0x41, 0x43, 0x44], f"{name}: frames bound {sorted(map(hex, bound))}")
        phase = 0
        for frame in frames:
            if frame["tag"] in bound:
                got = bound[frame["tag"]]
                check(got.phase == phase, f"{name}: frame {frame['tag']:x} starts at phase {got.phase}, not {phase}")
                for step in got.steps:
                    check(pm.pack_bits(step.hard_u) == sent[frame["tag"]][step.index],
                          f"{name}: frame {frame['tag']:x} step {step.index} decision differs from the information")
                corrected, unsat = dec.statistics(got)
                # Punctured bits just before a break never meet a later check, so only unbroken
                # stretches must satisfy every check.
                broken = got.steps[0].segment.erase or frame.get("before_loss")
                check(corrected == 0, f"{name}: frame {frame['tag']:x} corrected {corrected} on saturated LLRs")
                check(broken or unsat == 0, f"{name}: frame {frame['tag']:x} unsatisfied {unsat} on a clean chain")
            tau = code.tail[(phase + frame["length"]) % code.t] if frame["term"] else 0
            phase = 0 if frame["term"] else (phase + frame["length"] + tau) % code.t
        check(bound[0x43].steps[0].segment.erase and not bound[0x41].steps[0].segment.erase,
              f"{name}: the frame after the lost one must restart with erasures")
        check(dec.records[2].status & pm.ST_LOST, f"{name}: the skipped descriptor must complete as lost")


def test_zero_llrs():
    cfg, code = load("m32_default_s1", 32)
    frames = [{"length": 70, "rate": 0, "term": 1, "slot": 0, "tag": 9, "code": code}]
    beats, _ = beats_of(cfg, frames, lambda bits: np.zeros_like(bits))
    dec = run_path(cfg, frames, beats)
    corrected, unsat = dec.statistics(dec.frames[0])
    check(corrected == 0 and unsat == 0, f"all-zero LLRs: corrected {corrected}, unsatisfied {unsat}")


# COUNTER POINTS
def long_frame_run(reset_after):
    """A continuous frame that runs long at its tenth step, with a decoder soft reset some cycles after that
    step's head entry (None for no reset). Returns the DEC_LONG count and the frame's record status."""
    cfg, code = load("m32_default_s1", 32)
    frames = [{"length": 20, "slot": 0, "rate": 0, "term": 0, "tag": 0x50, "code": code}]
    beats, _ = beats_of(cfg, frames, lambda bits: np.where(bits == 1, -pm.LLR_MAX, pm.LLR_MAX))
    dec = pm.DecoderPath(cfg)
    harness = Harness(cfg, dec)
    dec.push(pm.Descriptor(1, 10, 0, 0, 0, 0x50, code, True, 0, cfg.num_proc, 1))
    for index, (data, user, last) in enumerate(beats):
        dec.llr(10 + index, data, user, last)
    dec.advance(float("inf"))
    frame = dec.frames[0]
    entry = frame.steps[-1].slot + pm.HEAD
    if reset_after is not None:
        dec.soft_reset(entry + reset_after)
    dec.finish(harness)
    count, _ = harness.regs.counters[pm.CNT_DEC_LONG].window(entry + 10 * cfg.dec_latency)
    return count, frame.record.status


def test_counter_points():
    """Frame ends count at head entry, whatever a later soft reset does to the record."""
    count, status = long_frame_run(None)
    check(count == 1 and status & pm.ST_LONG, f"long frame: DEC_LONG {count}, status {status:03x}")
    count, status = long_frame_run(0)
    check(count == 1 and status & pm.ST_ABORTED, f"reset at head entry: DEC_LONG {count}, status {status:03x}")
    count, status = long_frame_run(1)
    check(count == 1 and status & pm.ST_ABORTED, f"reset after head entry: DEC_LONG {count}, status {status:03x}")
    count, status = long_frame_run(-1)
    check(count == 0 and status & pm.ST_ABORTED, f"reset before head entry: DEC_LONG {count}, status {status:03x}")


# PINNED COMPARISON SLOTS
def llr_beat(lanes, halves, partial=False):
    """Zero LLRs with the given halves: (sof, eof, tag) each."""
    user = int(partial)
    for h, (sof, eof, tag) in enumerate(halves):
        user |= sof << (1 + h) | eof << (3 + h) | (tag if sof else 0) << (7 + 16 * h)
    return 0, user, int(any(eof for _, eof, _ in halves))


def decoder(descriptors, beats, cuts=(), known=float("inf"), rate=0):
    """A decoder path fed with (tag, push edge, length) descriptors and (cycle, halves) beats."""
    cfg, code = load("m32_default_s1", 32, lanes=1)
    cfg = pm.Config.default(lanes=1, m_max=32, t_max=16, num_proc=2)
    dec = pm.DecoderPath(cfg)
    dec.planned_cuts = sorted(cuts)
    fresh = True
    for tag, push, length in descriptors:
        dec.push(pm.Descriptor(1, length, 0, rate, 0, tag, code, fresh, push, 2, 1))
        fresh = False
    for cycle, halves in beats:
        dec.llr(cycle, *llr_beat(1, halves, partial=len(halves) == 1))
    dec.advance(known)
    return cfg, dec


def one_step(tag):
    return [(1, 0, tag), (0, 1, 0)]


def test_comparison_slots():
    # A push at edge e takes part in the comparisons of slot e + 3 on. F (tag 21) is taken at 50 behind the lost
    # Y (tag 20), whose comparison runs in slot 49, so D is compared in slot 50.
    for push, binds in ((50 - pm.OPEN_AFTER, True), (51 - pm.OPEN_AFTER, False)):
        _, dec = decoder([(20, 0, 1), (21, push, 1)], [(50, one_step(21))])
        lost = dec.records[0]
        check(lost.status & pm.ST_LOST and lost.done_cycle == 50 + pm.LOST_DONE,
              f"push at {push}: Y is taken as lost in slot 50 and completes {pm.LOST_DONE} cycles later, got status "
              f"{lost.status:03x} at {lost.done_cycle}")
        if binds:
            frame = dec.frames[0] if dec.frames else None
            check(frame is not None and frame.steps[0].slot == 51,
                  f"push at {push}: F binds to D with its first step in slot 51, got "
                  f"{frame.steps[0].slot if frame else 'no bind'}")
        else:
            check(not dec.frames and len(dec.queue) == 1 and len(dec.nodesc) == 1,
                  f"push at {push}: D is not seen in slot 50, so F has no descriptor and D stays queued "
                  f"(frames {len(dec.frames)}, queued {len(dec.queue)}, dropped beats {len(dec.nodesc)})")

    # Two lost descriptors ahead of A, taken at 50: comparisons in slots 49 to 51, A bound in 52. B, taken at 51,
    # is compared in max(50, 52) and binds in 53.
    _, dec = decoder([(10, 0, 1), (11, 0, 1), (12, 0, 1), (13, 0, 1)], [(50, one_step(12)), (51, one_step(13))])
    done = [record.done_cycle - pm.LOST_DONE for record in dec.records[:2]]
    slots = [frame.steps[0].slot for frame in dec.frames]
    check(done == [50, 51] and slots == [52, 53], f"lost takes in {done} (50, 51), first steps in {slots} (52, 53)")
    waits = [frame.steps[0].slot - frame.steps[0].nominal for frame in dec.frames]
    check(waits == [1, 1], f"A and B wait {waits} slots, expected 1 and 1")

    # One-step frames back to back at line rate bind one per slot, with no wait.
    _, dec = decoder([(30, 0, 1), (31, 0, 1), (32, 0, 1)], [(49, one_step(30)), (50, one_step(31)), (51, one_step(32))])
    steps = [(frame.steps[0].nominal, frame.steps[0].slot) for frame in dec.frames]
    check(steps == [(50, 50), (51, 51), (52, 52)], f"one-step frames back to back: nominal and slots {steps}")

    # A first step of one half in half 0 of the first beat after an idle input has no wait.
    _, dec = decoder([(5, 0, 2)], [(50, [(1, 0, 5), (0, 0, 0)]), (51, [(0, 1, 0)])], rate=1)
    step = dec.frames[0].steps[0]
    check((step.nominal, step.slot) == (50, 50), f"one-half first step: nominal and slot {step.nominal}, {step.slot}, "
          "expected 50, 50")

    # Comparisons wait for the pushes their slots can see.
    push = 50 - pm.OPEN_AFTER
    _, dec = decoder([(20, 0, 1), (21, push, 1)], [(50, one_step(21))], known=push - 1)
    check(not dec.frames and dec.inbox, "a comparison of slot 50 is decided before the pushes it can see are known")
    dec.advance(push)
    check(len(dec.frames) == 1 and not dec.inbox, "the comparison of slot 50 is not decided once its pushes are known")


# COUNTS ACROSS A DECODER SOFT RESET
class Harness:
    """What DecoderPath.finish needs of the trace checker."""

    def __init__(self, cfg, dec):
        self.regs = pm.Registers(cfg, [pm.EncoderPath(cfg), dec])
        self.dstall = set()
        self.totals = [0] * pm.NUM_CNT


def nodesc_counts(descriptors, beats, reset):
    """NO_DESC window (low, high) at a late read, with a decoder soft reset in `reset`, and the path."""
    cfg, dec = decoder(descriptors, beats, cuts=[reset], known=reset - 1)
    dec.soft_reset(reset)
    harness = Harness(cfg, dec)
    dec.finish(harness)
    return harness.regs.counters[pm.CNT_NO_DESC].window(reset + 1000), dec


def test_reset_counts():
    width = pm.COUNT_WINDOW

    # Ten beats of a frame with no descriptor, each discarded on arrival in 100 to 109
    beats = [(100, [(1, 0, 7), (0, 0, 0)])] + [(100 + k, [(0, 0, 0), (0, int(k == 9), 0)]) for k in range(1, 10)]
    for reset, expected in ((110 + width + 1, (10, 10)), (105 + width, (5, 10)), (110, (0, 10)),
                            (105, (0, 5)), (103 + width, (3, 10))):
        window, _ = nodesc_counts([], [b for b in beats if b[0] < reset], reset)
        check(window == expected, f"NO_DESC with a reset at {reset}: {window}, expected {expected}")

    # F (tag 10) behind three lost descriptors, taken at 100: comparisons in 99 to 102, the last acting in 103,
    # so its two beats are held through 103 and discarded in 104.
    lost = [(1, 0, 1), (2, 0, 1), (3, 0, 1)]
    beats = [(100, [(1, 0, 10), (0, 0, 0)]), (101, [(0, 0, 0), (0, 1, 0)])]
    # A reset cancels the takes whose slots are TAKE_CANCEL cycles or less before it, and they end aborted.
    for reset, expected in ((104, (0, 0)), (105, (0, 2)), (104 + width, (0, 2)), (105 + width, (2, 2))):
        window, dec = nodesc_counts(lost, beats, reset)
        check(window == expected, f"NO_DESC behind lost takes with a reset at {reset}: {window}, expected {expected}")
        kept = [bool(record.status & pm.ST_LOST) for record in dec.records]
        check(kept == [take + pm.TAKE_CANCEL < reset for take in (100, 101, 102)],
              f"reset at {reset}: lost takes in 100 to 102 kept {kept}")

    # P binds in slot 50, so F, taken at 50 with no descriptor, is compared in 50. Its frame start is held
    # through 51, where the comparison acts, and discarded in 52.
    for reset, expected in ((51, (0, 0)), (52, (0, 0)), (53, (0, 1)), (52 + width, (0, 1)), (53 + width, (1, 1))):
        window, _ = nodesc_counts([(5, 0, 1)], [(49, one_step(5)), (50, one_step(9))], reset)
        check(window == expected, f"NO_DESC of a frame start compared in 50, reset at {reset}: {window}, "
              f"expected {expected}")

    # Half 0 of the beat at 101 ends F, which has no descriptor, and half 1 starts G, which binds with its first
    # step in slot 102. The dropped half is placed as a beat of its own, so it is discarded on arrival.
    beats = [(100, [(1, 0, 3), (0, 0, 0)]), (101, [(0, 1, 0), (1, 0, 5)])]
    window, _ = nodesc_counts([(5, 0, 2)], beats, 102)
    check(window == (0, 2), f"NO_DESC of a beat shared with a kept frame, reset at 102: {window}, expected (0, 2)")

    # A reset in 102 stops the comparisons at the one of 100 and cancels the takes of 100 and 101.
    _, dec = nodesc_counts(lost, beats, 102)
    status = [record.status & (pm.ST_LOST | pm.ST_ABORTED) for record in dec.records]
    check(status == [pm.ST_ABORTED] * 3, f"reset at 102: three aborted, got {status}")


# ENCODER RECORDS AT A SOFT RESET
def test_encoder_reset():
    """Beat b ends P in half 0 and Q in half 1. P completes at b + 1 and Q at b + 2."""
    cfg, code = load("m32_default_s1", 32, lanes=1)
    for reset, kept in ((100, []), (101, ["P"]), (102, ["P", "Q"])):
        enc = pm.EncoderPath(cfg)
        records = {name: enc.push(pm.Descriptor(0, 1, 0, 0, 1, tag, code, True, 0))
                   for name, tag in (("P", 1), ("Q", 2))}
        enc.half_taken(100, pm.Half(0, eof=1, record=records["P"]))
        enc.half_taken(100, pm.Half(0, eof=1, record=records["Q"]), second=True)
        enc.release(reset - 1)
        enc.soft_reset(reset)
        got = [name for name, record in records.items() if not record.status & pm.ST_ABORTED]
        frames = sum(1 for event in enc.events if event[1] == pm.CNT_ENC_FRAMES)
        check(got == kept and frames == 2, f"encoder reset at {reset}: kept {got}, expected {kept}, "
              f"{frames} ENC_FRAMES events")


# DECODER TAG ORDER
def test_tag_order():
    cfg = pm.Config.default(lanes=1, m_max=32, t_max=16)
    regs = pm.Registers(cfg, [pm.EncoderPath(cfg), pm.DecoderPath(cfg)])
    regs.slot_valid[0] = 1
    cycle = 10

    def push(tag):
        nonlocal cycle
        cycle += 10
        regs.write(cycle, pm.DEC_DESC_LEN, 5)
        return regs.write(cycle, pm.DEC_DESC_PUSH, tag << 16)

    def soft_reset():
        nonlocal cycle
        cycle += 10
        regs.write(cycle, pm.CTRL, 2)
        regs.write(cycle + 1, pm.CTRL, 0)

    steps = [(100, pm.OKAY), (50, pm.SLVERR), (100, pm.SLVERR), (101, pm.OKAY), (101 + 0x7FFF, pm.OKAY),
             (101 + 0x7FFF + 0x8000, pm.SLVERR), (101 + 0x7FFF, pm.SLVERR), (101 + 0x7FFF + 0x7FFF, pm.OKAY)]
    for tag, expected in steps:
        tag &= 0xFFFF
        got = push(tag)
        check(got == expected, f"decoder push of tag {tag:04x}: response {got}, expected {expected}")
    soft_reset()
    check(push(3) == pm.OKAY, "the first push after a decoder soft reset takes any tag")
    check(push(2) == pm.SLVERR, "a push behind the first after a soft reset is refused")
    refused, _ = regs.counters[pm.CNT_DESC_REFUSED].window(cycle + 100)
    check(refused == 5, f"DESC_REFUSED {refused}, expected 5")
    regs.reset(cycle + 5)
    regs.slot_valid[0] = 1
    check(push(1) == pm.OKAY, "the first push after rst_n takes any tag")
    enc_tags = [0x10, 0x05]
    regs.write(cycle + 1, pm.ENC_DESC_LEN, 5)
    got = [regs.write(cycle + 2 + k, pm.ENC_DESC_PUSH, tag << 16) for k, tag in enumerate(enc_tags)]
    check(got == [pm.OKAY, pm.OKAY], f"encoder pushes take any tag order, got {got}")


# READ POINTS
def test_read_points():
    """An event or completion of cycle c shows from c + 1, and a read in cycle r returns what r - 1 shows."""
    log = pm.EventLog()
    log.add(10)
    check(log.window(9) == (0, 0) and log.window(10) == (1, 1),
          f"event shown from 10: {log.window(9)} in 9, {log.window(10)} in 10")
    log.clear(20)
    log.add(20)
    check(log.window(20) == (1, 1), f"clear and event shown from 20: {log.window(20)} in 20, expected 1")
    log.add(30, last=32)
    check(log.window(31) == (1, 2) and log.window(32) == (2, 2), f"event shown from 30 to 32: {log.window(31)}")

    # A write acts at the edge that ends the cycle before its B cycle, so an event of that cycle counts after
    # a clear, and a read in the B cycle still returns the old value.
    cfg = pm.Config.default(lanes=1, m_max=16, t_max=8, num_proc=1)
    regs = pm.Registers(cfg, [pm.EncoderPath(cfg), pm.DecoderPath(cfg)])
    regs.event(50, pm.CNT_UNDERRUN)
    regs.write(55, pm.COUNTERS + 4 * pm.CNT_UNDERRUN, 0)
    regs.event(54, pm.CNT_UNDERRUN)
    for read, expected in ((51, 0), (52, 1), (55, 1), (56, 1)):
        ok, want, got = ct.Checker.window_check(regs.counters[pm.CNT_UNDERRUN], read, expected)
        check(ok, f"UNDERRUN read in {read}: expected {want}")

    # Records of one path count one per cycle in completion order.
    for done in (60, 60, 61, 70):
        regs.event(done, pm.CNT_ENC_FRAMES)
    regs.count_frames()
    counts = [regs.counters[pm.CNT_ENC_FRAMES].window(cycle)[0] for cycle in range(61, 74)]
    check(counts == [0, 1, 2] + [3] * 8 + [4, 4], f"ENC_FRAMES from cycle 61: {counts}")

    # A record that completes in 100 is ready for a read or pop in 102.
    record = pm.Record(pm.Descriptor(0, 1, 0, 0, 1, 7, None, True, 0))
    record.done_cycle = 100
    states = [ct.Checker.ready_state(record, cycle) for cycle in (100, 101, 102)]
    check(states == [0, 0, 1], f"head ready of a record completing in 100: {states}")
    regs.paths[0].records.append(record)
    check(regs.pop(101, 0) == pm.SLVERR and regs.pop(102, 0) == pm.OKAY, "encoder pop of a record completing in 100")


# TIMING CONSTANTS
def test_timing_constants():
    """The package must carry the specification's timing constants."""
    for name, value in pm.SPEC_TIMING.items():
        if name in ("P", "OPEN_AFTER", "W", "TAKE_QUEUE", "LOST_DONE", "TAKE_CANCEL"):
            continue
        check(pm.CONSTS.get(name) == value, f"pfc_pkg {name} = {pm.CONSTS.get(name)}, specification {value}")

    # A sentence the model reads or follows that goes missing stops the model
    import tempfile
    text = Path(pm.SPEC_PATH).read_text()
    for sentence in ("The window W is", "F's first comparison runs in slot", "is open for the comparisons of slot",
                     "or the frame start of a frame whose last comparison acts"):
        with tempfile.NamedTemporaryFile("w", suffix=".rst") as spec:
            spec.write(re.sub(r"\s+".join(map(re.escape, sentence.split())), "The rule is", text))
            spec.flush()
            try:
                pm.read_spec_timing(spec.name)
                check(False, f"a specification without \"{sentence}\" is read without an error")
            except SystemExit:
                pass


# TERMINATION AGAINST GALOIS
def scenario_codes(groups):
    """Codes loaded by the scenarios of the given groups, with the m_max of their build."""
    used = set()
    for line in (ROOT / "dv" / "tests" / "scenarios.txt").read_text().splitlines():
        parts = line.split("#", 1)[0].split()
        if len(parts) < 4 or parts[3] not in groups:
            continue
        m_max = int(parts[1].split(",")[2])
        host = (ROOT / "dv" / "tests" / "cases" / parts[0] / "host.txt").read_text()
        used |= {(name, m_max) for name in re.findall(r"^# slot \d <- (\S+)$", host, re.M)}
    return sorted(used)


def termination_errors(item):
    """Tails and masks derived by galois against the model's code, cached by slot contents."""
    import check_galois
    name, m_max = item
    text = (CODES / name / "slot.hex").read_text()
    cache = ROOT / "build" / "galois" / (hashlib.sha1(text.encode()).hexdigest() + ".txt")
    if cache.exists():
        return name, cache.read_text().splitlines()
    cfg, code = load(name, m_max)
    errors, _ = check_galois.tail_errors(code)
    rng = np.random.default_rng(3)
    for steps in (1, code.m + 1, 3 * code.m + code.t - 1):
        for start_phase in (0, code.t - 1):
            u, v, term_fail = pm.encode(code, rng.integers(0, 2, (steps, cfg.lanes)), cfg=cfg, start_phase=start_phase)
            if term_fail:
                errors.append(f"model tail of a {steps}-step frame from phase {start_phase} leaves state")
    cache.parent.mkdir(parents=True, exist_ok=True)
    cache.write_text("".join(error + "\n" for error in errors))
    return name, errors


def test_termination(groups, jobs):
    items = scenario_codes(groups)
    with Pool(jobs) as pool:
        for name, errors in pool.map(termination_errors, items):
            for error in errors:
                check(False, f"{name}: {error}")
    print(f"termination of {len(items)} codes checked against galois: " + " ".join(name for name, _ in items))


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--groups", default="enc,dec", help="scenario groups whose codes are checked")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    test_literal()
    test_clean_chains()
    test_zero_llrs()
    test_counter_points()
    test_comparison_slots()
    test_reset_counts()
    test_encoder_reset()
    test_tag_order()
    test_read_points()
    test_timing_constants()
    test_termination(set(args.groups.split(",")), args.jobs)
    print("FAIL test_model (%d)" % len(failures) if failures else "PASS test_model")
    sys.exit(1 if failures else 0)
