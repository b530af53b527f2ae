#!/usr/bin/env python3
import argparse
import json
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pfc_model as pm  # noqa: E402

CASES = os.path.join(pm.REPO, "dv", "tests", "cases")
CODE_ROOTS = [os.path.join(CASES, "codes"), os.path.join(pm.REPO, "build", "model", "codes")]
DEFAULT = pm.Config.default()
SMALL = pm.Config.default(**{k: v for k, v in pm.CFGS["PFC_CFG_PNR"].items()})


def cfg_text(cfg):
    return f"{cfg.lanes},{cfg.num_proc},{cfg.m_max},{cfg.t_max}"


# CODE TABLES
def find_codes(m_max):
    for root in CODE_ROOTS:
        if not os.path.isdir(root):
            continue
        found = []
        for name in sorted(os.listdir(root)):
            folder = os.path.join(root, name)
            if not os.path.exists(os.path.join(folder, "slot.hex")):
                continue
            meta = {}
            if os.path.exists(os.path.join(folder, "code.json")):
                meta = json.load(open(os.path.join(folder, "code.json")))
            if meta.get("m_max") == m_max and meta.get("valid", True):
                found.append((name, pm.read_slot_hex(os.path.join(folder, "slot.hex"))))
        found.sort(key=lambda item: ("default" not in item[0], item[0]))
        if len(found) >= 2:
            return found
    raise SystemExit(f"no code tables for m_max {m_max}")


# SCENARIO TEXT
class Scenario:
    def __init__(self, name, cfg, seed, loopback=0, path="enc"):
        self.name = name
        self.cfg = cfg
        self.seed = seed
        self.loopback = loopback
        self.path = path
        self.rng = random.Random(seed)
        self.host = []
        self.info = []
        self.llr = []
        self.sink = []  # (beats taken, stall cycles) of planned sink stalls
        self.args = [f"+SEED={seed}", "+MAX_CYCLES=400000"]
        self.codes = find_codes(cfg.m_max)
        self.slot_code = [None, None]
        self.slot_valid = [0, 0]
        self.last_term = [1, 1]
        self.last_slot = [0, 0]
        self.outstanding = [[], []]
        self.tag = 1

    # host commands
    def comment(self, text):
        self.host.append(f"# {text}")

    def w(self, addr, data, resp=0):
        self.host.append(f"W {addr:x} {data:x} {resp:x}")

    def r(self, addr, data, mask=0xFFFFFFFF, resp=0):
        self.host.append(f"R {addr:x} {data:x} {mask:x} {resp:x}")

    def x(self, addr):
        self.host.append(f"X {addr:x}")

    def q(self, addr, data, mask, cycles=200000):
        self.host.append(f"Q {addr:x} {data:x} {mask:x} {cycles}")

    def idle(self, cycles):
        self.host.append(f"D {cycles}")

    def until(self, cycle):
        self.host.append(f"A {cycle}")

    def hard_reset(self, cycles):
        self.host.append(f"RST {cycles}")
        self.slot_valid = [0, 0]
        self.last_term = [1, 1]
        self.outstanding = [[], []]

    def mark(self, word):
        self.host.append(f"E {word:x}")

    # tables
    def load_slot(self, slot, code_index):
        name, words = self.codes[code_index]
        self.comment(f"slot {slot} <- {name}")
        previous = None
        for index in sorted(words):
            if previous is None or index != previous + 1:
                self.w(pm.TBL_ADDR, slot << 16 | index)
            self.w(pm.TBL_DATA, words[index])
            previous = index
        self.w(pm.TBL_COMMIT, slot)
        self.slot_code[slot] = pm.Code.from_words(words, self.cfg)
        self.slot_valid[slot] = 1

    # descriptors
    def push(self, path, length, slot, rate, term, tag=None, expect=None):
        if tag is None:
            tag = self.tag
            self.tag = (self.tag + 1) & 0xFFFF
        refused = (length == 0 or not self.slot_valid[slot] or
                   (not self.last_term[path] and self.last_slot[path] != slot) or
                   len(self.outstanding[path]) >= self.cfg.cmpl_depth)
        resp = pm.SLVERR if refused else pm.OKAY
        if expect is not None:
            resp = expect
        base = pm.DEC_DESC_LEN if path else pm.ENC_DESC_LEN
        self.w(base, length)
        self.w(base + 4, slot | rate << 1 | term << 3 | tag << 16, resp)
        if resp == pm.OKAY:
            self.last_term[path] = term
            self.last_slot[path] = slot
            self.outstanding[path].append(tag)
        return tag

    def pop_record(self, path):
        status = pm.DEC_Q_STATUS if path else pm.ENC_Q_STATUS
        self.q(status, 1 << 16, 1 << 16)
        first = pm.DEC_CMPL_W0 if path else pm.ENC_CMPL_W0
        for word in range(4 if path else 2):
            self.x(first + 4 * word)
        self.w(pm.DEC_CMPL_POP if path else pm.ENC_CMPL_POP, 0)
        self.outstanding[path].pop(0)

    def drain(self, path):
        while self.outstanding[path]:
            self.pop_record(path)

    def read_counters(self):
        for index in range(pm.NUM_CNT):
            self.x(pm.COUNTERS + 4 * index)
        self.x(pm.IRQ_STATUS)

    # information stream
    def frame_beats(self, length, beats=None, marker_rate=0.05, gap_rate=0.0, max_gap=4, markers=None):
        beats = length if beats is None else beats
        mask = self.cfg.lane_mask
        for i in range(beats):
            gap = self.rng.randint(1, max_gap) if self.rng.random() < gap_rate else 0
            marker = markers(i) if markers else int(self.rng.random() < marker_rate)
            self.info.append((gap, self.rng.getrandbits(32) & mask, marker, int(i == beats - 1)))

    def write(self, root):
        folder = os.path.join(root, self.name)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "host.txt"), "w") as fh:
            fh.write("\n".join(self.host + ["END"]) + "\n")
        with open(os.path.join(folder, "info.txt"), "w") as fh:
            fh.writelines(f"{g} {d:x} {u:x} {t}\n" for g, d, u, t in self.info)
        llr_path = os.path.join(folder, "llr.txt")
        if self.llr:
            with open(llr_path, "w") as fh:
                fh.writelines(f"{g} {d:x} {u:x} {t}\n" for g, d, u, t in self.llr)
        elif os.path.exists(llr_path):
            os.remove(llr_path)
        sink_path = os.path.join(folder, "sink.txt")
        if self.sink:
            with open(sink_path, "w") as fh:
                fh.writelines(f"{after} {cycles}\n" for after, cycles in self.sink)
        elif os.path.exists(sink_path):
            os.remove(sink_path)
        with open(os.path.join(folder, "args"), "w") as fh:
            fh.write(" ".join(self.args) + "\n")


# ENCODER TRAFFIC
def chains(rng, count, slots=(0, 1), max_cont=3):
    """Frame plan as (slot, term) pairs, grouped into chains."""
    plan = []
    while len(plan) < count:
        slot = rng.choice(slots)
        for _ in range(rng.randint(0, max_cont)):
            plan.append((slot, 0))
        plan.append((slot, 1))
    return plan


def run_frames(sc, frames, ahead=5):
    """Push descriptors `ahead` frames before their data and pop records as frames finish."""
    for i, frame in enumerate(frames):
        if i >= ahead:
            sc.pop_record(0)
        sc.push(0, frame["length"], frame["slot"], frame["rate"], frame["term"])
        sc.frame_beats(frame["length"], frame.get("beats"), marker_rate=frame.get("marker_rate", 0.05),
                       gap_rate=frame.get("gap_rate", 0.0), markers=frame.get("markers"))
    sc.drain(0)


def run_loopback(sc, frames, ahead=3):
    """Frames through the encoder and, with the same descriptors, the decoder."""
    for i, frame in enumerate(frames):
        if i >= ahead:
            sc.pop_record(0)
            sc.pop_record(1)
        for path in (0, 1):
            tag = sc.push(path, frame["length"], frame["slot"], frame["rate"], frame["term"],
                          tag=frame.setdefault("tag", (0x100 + i) & 0xFFFF))
        sc.frame_beats(frame["length"], frame.get("beats"), marker_rate=0.05)
    sc.drain(0)
    sc.drain(1)


def llr_frames(sc, frames, value, gap=0):
    """Explicit LLR beats for frames encoded offline; value(bit, position) gives each LLR."""
    cfg = sc.cfg
    enc = pm.EncoderPath(cfg)
    fresh = True
    for frame in frames:
        code = sc.slot_code[frame["slot"]]
        enc.push(pm.Descriptor(0, frame["length"], frame["slot"], frame["rate"], frame["term"], frame["tag"],
                               code, fresh, 0))
        fresh = bool(frame["term"])
        for i in range(frame["length"]):
            enc.info(0, sc.rng.getrandbits(32) & cfg.lane_mask, 0, int(i == frame["length"] - 1))
    halves = enc.halves
    position = 0
    for start in range(0, len(halves), 2):
        pair = halves[start:start + 2]
        data = 0
        user = int(len(pair) == 1)
        for h, half in enumerate(pair):
            for lane in range(cfg.lanes):
                llr = value((half.data >> lane) & 1, position) & 0x3F
                data |= llr << (6 * (h * cfg.lanes + lane))
                position += 1
            user |= half.sof << (1 + h) | half.eof << (3 + h) | half.mrk << (5 + h)
            user |= (half.tag if half.sof else 0) << (7 + 16 * h)
        last = int(any(half.eof for half in pair))
        sc.llr.append((gap, data, user, last))


class LlrStream:
    """LLR beats of frames encoded offline, with the channel faults each frame asks for.

    A frame may carry "fate": "lost" (never sent), "short" (only its first "keep" halves), "noeof"
    (the same with no eof, so the next sof ends it), "long"
    ("extra" halves after its end) or "nodesc" (sent, but no descriptor is pushed), "pause":
    idle cycles before its first beat, after a flush of the previous beat, "gap": a function
    giving extra idle cycles before each beat that starts with one of its halves, and "burst": beats
    back to back, and "llr": its own LLR function. Other beats leave no earlier than an encoder running one step per cycle would send
    them.
    """

    def __init__(self, sc):
        self.sc = sc
        self.enc = pm.EncoderPath(sc.cfg)
        self.fresh = True
        self.frames = []

    def add(self, frame, marker_rate=0.05):
        sc = self.sc
        cfg = sc.cfg
        frame.setdefault("tag", sc.tag)
        sc.tag = (frame["tag"] + 1) & 0xFFFF
        start = len(self.enc.halves)
        self.enc.push(pm.Descriptor(1, frame["length"], frame["slot"], frame["rate"], frame["term"], frame["tag"],
                                    sc.slot_code[frame["slot"]], self.fresh, 0))
        self.fresh = bool(frame["term"])
        for i in range(frame["length"]):
            marker = int(sc.rng.random() < marker_rate)
            self.enc.info(0, sc.rng.getrandbits(32) & cfg.lane_mask, marker, int(i == frame["length"] - 1))
        frame["halves"] = [(h.data, h.sof, h.eof, h.mrk, h.tag if h.sof else 0, h.step)
                           for h in self.enc.halves[start:]]
        self.frames.append(frame)
        return frame

    def push_descriptors(self, first=0, count=None):
        frames = [frame for frame in self.frames if frame.get("fate") != "nodesc"][first:]
        for frame in frames[:count]:
            self.sc.push(1, frame["length"], frame["slot"], frame["rate"], frame["term"], tag=frame["tag"])

    def write(self, value, first_gap, gap=lambda index: 0):
        """Pack every frame's halves into beats; value(bits, index) gives the LLRs of one half."""
        sc = self.sc
        lanes = sc.cfg.lanes
        halves = []
        for frame in self.frames:
            fate = frame.get("fate")
            if fate == "lost":
                continue
            own = list(frame["halves"])
            if fate in ("short", "noeof"):
                own = own[:frame["keep"]]
                data, sof, _, mrk, tag, step = own[-1]
                own[-1] = (data, sof, int(fate == "short"), mrk, tag, step)
            elif fate == "long":
                data, sof, _, mrk, tag, step = own[-1]
                own[-1] = (data, sof, 0, mrk, tag, step)
                own += [(sc.rng.getrandbits(lanes), 0, 0, 0, 0, step + 1 + i // 2) for i in range(frame["extra"])]
                data, sof, _, mrk, tag, step = own[-1]
                own[-1] = (data, sof, 1, mrk, tag, step)
            if frame.get("pause") is not None:
                halves.append(("flush", frame["pause"]))
            halves.extend(half + (frame,) for half in own)
        beats = []
        pending = []
        pause = first_gap
        clock = {"step": first_gap - 1, "beat": -1, "last": None}

        def emit(pair):
            nonlocal pause
            frame = pair[0][6]
            for half in pair:
                if (id(half[6]), half[5]) != clock["last"]:
                    clock["last"] = (id(half[6]), half[5])
                    clock["step"] += 0 if half[6].get("burst") else 1
            extra = pause if pause is not None else frame.get("gap", gap)(len(beats))
            pause = None
            when = clock["beat"] + 1 + extra
            if not frame.get("burst"):
                when = max(when, clock["step"])
            clock["step"] = max(clock["step"], when)
            beat_gap = when - clock["beat"] - 1
            clock["beat"] = when
            data = 0
            user = int(len(pair) == 1)
            for h, (bits, sof, eof, mrk, tag, _, owner) in enumerate(pair):
                index = 2 * len(beats) + h
                lane_bits = np.array([(bits >> lane) & 1 for lane in range(lanes)])
                for lane, llr in enumerate(owner.get("llr", value)(lane_bits, index)):
                    data |= (int(llr) & 0x3F) << (6 * (h * lanes + lane))
                user |= sof << (1 + h) | eof << (3 + h) | mrk << (5 + h) | tag << (7 + 16 * h)
            beats.append((beat_gap, data, user, int(any(half[2] for half in pair))))

        for half in halves:
            if half[0] == "flush":
                if pending:
                    emit(pending)
                    pending = []
                pause = half[1]
                clock["step"] += half[1]
                continue
            pending.append(half)
            if len(pending) == 2:
                emit(pending)
                pending = []
        if pending:
            emit(pending)
        sc.llr.extend(beats)
        return beats


def noisy(sc, sigma, scale=1.0):
    channel = np.random.default_rng(sc.seed)

    def value(bits, index):
        if sigma == 0:
            return np.where(bits == 1, -pm.LLR_MAX, pm.LLR_MAX)
        x = 1.0 - 2.0 * bits + sigma * channel.standard_normal(bits.shape)
        return np.clip(np.rint(x * 2.0 / sigma ** 2 * scale), -pm.LLR_MAX, pm.LLR_MAX).astype(int)
    return value


def host_time(sc):
    """Generous cycle count for the host commands so far, so that LLR beats start after them."""
    return 12 * sum(1 for line in sc.host if not line.startswith("#")) + 2000


def preview(sc, stream, beats):
    """Decoder model fed with the stream alone, to confirm that a scenario hits what it aims at."""
    cfg = sc.cfg
    dec = pm.DecoderPath(cfg)
    fresh = True
    for frame in stream.frames:
        if frame.get("fate") == "nodesc":
            continue
        dec.push(pm.Descriptor(1, frame["length"], frame["slot"], frame["rate"], frame["term"], frame["tag"],
                               sc.slot_code[frame["slot"]], fresh, 0, cfg.num_proc, 1))
        fresh = bool(frame["term"])
    cycle = -1
    for gap, data, user, last in beats:
        cycle += 1 + gap
        dec.llr(cycle, data, user, last)
    dec.decide()
    counts = {}
    for when, counter, amount in dec.events:
        counts[counter] = counts.get(counter, 0) + amount
    if dec.nodesc:
        counts[pm.CNT_NO_DESC] = len(dec.nodesc)
    stats = {frame.desc.tag: (frame.record.status, *dec.statistics(frame)) for frame in dec.frames}
    return counts, stats


def random_frames(sc, count, max_len, short_long=0.1, slots=(0, 1)):
    rng = sc.rng
    frames = []
    m_min = min(c.m for c in sc.slot_code if c)
    for slot, term in chains(rng, count, slots):
        kind = rng.random()
        if kind < 0.2:
            length = rng.randint(1, m_min - 1)
        elif kind < 0.3:
            length = rng.randint(1, 8)
        else:
            length = rng.randint(m_min, max_len)
        frame = {"length": length, "slot": slot, "rate": rng.randrange(4), "term": term}
        roll = rng.random()
        if roll < short_long / 2 and length > 1:
            frame["beats"] = rng.randint(1, length - 1)
        elif roll < short_long:
            frame["beats"] = length + rng.randint(1, 20)
        frames.append(frame)
    return frames


def setup(sc, codes=(0, 1)):
    sc.r(pm.ID, pm.ID_VALUE)
    sc.load_slot(0, codes[0])
    sc.load_slot(1, codes[1])
    sc.r(pm.TBL_STATUS, 0x010103, 0xFFFF03)


def finish(sc):
    sc.drain(0)
    sc.drain(1)
    sc.read_counters()


# SCENARIOS
def regs_tables(cfg, seed, name):
    sc = Scenario(name, cfg, seed)
    sc.comment("identity and build")
    sc.r(pm.ID, pm.ID_VALUE)
    sc.r(pm.VERSION, pm.VERSION_VALUE)
    sc.r(pm.BUILD0, cfg.build0)
    sc.r(pm.BUILD1, cfg.build1)
    sc.comment("latency registers, checked on the trace against the specification")
    sc.x(pm.LAT_DEC)
    sc.x(pm.LAT_DEC_PORT_REG)
    sc.x(pm.LAT_ENC_REG)
    sc.r(pm.DEC_CFG, cfg.num_proc | 1 << 8)
    sc.w(pm.ID, 0, pm.SLVERR)
    sc.w(0x040, 0, pm.SLVERR)
    sc.r(0x040, 0, resp=pm.SLVERR)
    sc.w(pm.DEC_CFG, 0, pm.SLVERR)
    sc.w(pm.DEC_CFG, cfg.num_proc + 1, pm.SLVERR)
    sc.w(pm.DEC_CFG, 1 | 3 << 8)
    sc.r(pm.DEC_CFG, 1 | 3 << 8)
    sc.w(pm.DEC_CFG, cfg.num_proc | 1 << 8)
    sc.w(pm.IRQ_ENABLE, 0x7FFF)
    sc.r(pm.IRQ_ENABLE, 0x7FFF)
    sc.w(pm.ENC_CMPL_POP, 0, pm.SLVERR)

    sc.comment("descriptors refused before any commit")
    sc.push(0, 10, 0, 0, 1)
    sc.push(1, 10, 1, 0, 1)

    sc.comment("tables and readback")
    sc.load_slot(0, 0)
    sc.load_slot(1, 1)
    sc.r(pm.TBL_STATUS, 0x010103, 0xFFFFFF)
    _, words = sc.codes[0]
    sc.w(pm.TBL_ADDR, 0)
    for index in (0, 1):
        sc.r(pm.TBL_DATA, words.get(index, 0) & pm.slot_word_mask(cfg, index))
    sc.w(pm.TBL_ADDR, 0x100)
    for index in range(0x100, 0x104):
        if pm.slot_word_mask(cfg, index) is not None:
            sc.r(pm.TBL_DATA, words.get(index, 0) & pm.slot_word_mask(cfg, index))
        else:
            sc.x(pm.TBL_DATA)
    sc.r(pm.TBL_ADDR, 0x104)
    sc.comment("reserved word index")
    sc.w(pm.TBL_ADDR, 1 << 16 | 0x103)
    sc.w(pm.TBL_DATA, 0, pm.SLVERR)
    sc.r(pm.TBL_ADDR, 1 << 16 | 0x104)

    sc.comment("zero length, then a chain that names the other slot")
    sc.push(0, 0, 0, 0, 1)
    cont = sc.slot_code[0].m // 2
    sc.push(0, cont, 0, 1, 0)
    sc.push(0, 20, 1, 0, 1)
    sc.frame_beats(cont)
    sc.pop_record(0)

    sc.comment("slot of an open chain is locked")
    sc.w(pm.TBL_ADDR, 0x000)
    sc.w(pm.TBL_DATA, words[0], pm.SLVERR)
    sc.w(pm.TBL_COMMIT, 0, pm.SLVERR)
    sc.r(pm.TBL_STATUS, 0x010107, 0xFFFF0F)
    sc.push(0, 40, 0, 2, 1)
    sc.frame_beats(40)
    sc.pop_record(0)
    sc.r(pm.TBL_STATUS, 0x010103, 0xFFFF0F)

    sc.comment("unlocked rewrite clears valid until the commit")
    sc.w(pm.TBL_ADDR, 0x001)
    sc.w(pm.TBL_DATA, words.get(1, 0))
    sc.slot_valid[0] = 0
    sc.r(pm.TBL_STATUS, 0x010102, 0xFFFF0F)
    sc.push(0, 10, 0, 0, 1)
    sc.w(pm.TBL_COMMIT, 0)
    sc.slot_valid[0] = 1
    sc.r(pm.TBL_STATUS, 0x010203, 0xFFFF0F)

    sc.comment("completion entries run out")
    for _ in range(cfg.cmpl_depth // 2):
        sc.push(0, 5, 1, 3, 1)
        sc.frame_beats(5)
    sc.q(pm.ENC_Q_STATUS, 0, 0xFF)
    for _ in range(cfg.cmpl_depth // 2):
        sc.push(0, 5, 1, 0, 1)
        sc.frame_beats(5)
    sc.q(pm.ENC_Q_STATUS, 0, 0xFF)
    sc.push(0, 5, 1, 0, 1)
    sc.r(pm.ENC_Q_STATUS, 1 << 16, 0x1FF00)
    sc.drain(0)

    sc.comment("counter clear")
    sc.x(pm.COUNTERS + 4 * pm.CNT_DESC_REFUSED)
    sc.w(pm.COUNTERS + 4 * pm.CNT_DESC_REFUSED, 0)
    sc.r(pm.COUNTERS + 4 * pm.CNT_DESC_REFUSED, 0)
    sc.w(pm.IRQ_STATUS, 1 << pm.CNT_DESC_REFUSED)
    finish(sc)
    return sc


def enc_mix(cfg, seed, name, count, max_len, extra_args=()):
    sc = Scenario(name, cfg, seed)
    setup(sc)
    run_frames(sc, random_frames(sc, count, max_len))
    finish(sc)
    sc.args.extend(extra_args)
    return sc


def enc_markers(cfg, seed, name):
    sc = Scenario(name, cfg, seed)
    setup(sc)
    frames = []
    for rate in range(4):
        for offset in range(8):
            frames.append({"length": 11 + offset, "slot": offset & 1, "rate": rate, "term": 1,
                           "markers": lambda i, offset=offset: int((i + offset) % 3 != 1)})
    frames.append({"length": 64, "slot": 0, "rate": 3, "term": 1, "markers": lambda i: 1})
    run_frames(sc, frames)
    finish(sc)
    sc.args.append("+CODED_READY_PCT=50")
    return sc


def enc_switch(cfg, seed, name):
    sc = Scenario(name, cfg, seed)
    setup(sc)
    m = [c.m for c in sc.slot_code]
    frames = [
        {"length": 3 * m[0] + 5, "slot": 0, "rate": 1, "term": 0},
        {"length": 2 * m[0] + 1, "slot": 0, "rate": 0, "term": 1},
        {"length": m[1] + 7, "slot": 1, "rate": 1, "term": 0, "markers": lambda i: int(i == 0)},
        {"length": m[1] + 3, "slot": 1, "rate": 0, "term": 0, "markers": lambda i: int(i == 0)},
        {"length": 5, "slot": 1, "rate": 3, "term": 1, "markers": lambda i: int(i == 0)},
        {"length": 7, "slot": 0, "rate": 2, "term": 1, "markers": lambda i: int(i == 0)},
        {"length": 300, "slot": 1, "rate": 1, "term": 0},
        {"length": 300, "slot": 1, "rate": 0, "term": 1},
    ]
    run_frames(sc, frames)
    finish(sc)
    return sc


def enc_reset(cfg, seed, name):
    sc = Scenario(name, cfg, seed)
    setup(sc)
    code = sc.slot_code[0]
    tail_guess = code.tail[0] if code.tail[0] else code.m

    sc.comment("soft reset in the middle of a tail")
    sc.mark(1)
    sc.x(pm.TBL_STATUS)
    length = 2 * code.m
    sc.push(0, length, 0, 0, 1)
    sc.frame_beats(length)
    sc.idle(length + tail_guess // 2)
    sc.w(pm.CTRL, 1)
    sc.push(0, 10, 0, 0, 1, expect=pm.SLVERR)
    sc.idle(20)
    sc.w(pm.CTRL, 0)
    sc.r(pm.CTRL, 0)
    sc.comment("record of the aborted frame")
    sc.pop_record(0)
    sc.last_term[0] = 1

    sc.comment("soft reset in mid-data, input drops to TLAST")
    sc.push(0, length, 1, 1, 1)
    sc.frame_beats(length)
    sc.idle(length // 2)
    sc.w(pm.CTRL, 1)
    sc.w(pm.CTRL, 0)
    sc.push(0, 50, 1, 0, 1)
    sc.frame_beats(50)
    sc.pop_record(0)
    sc.pop_record(0)
    sc.last_term[0] = 1

    sc.comment("hard reset in the middle of a tail")
    sc.push(0, length, 0, 3, 1)
    sc.frame_beats(length)
    sc.idle(length + tail_guess // 2)
    sc.hard_reset(5)
    sc.r(pm.ID, pm.ID_VALUE)
    sc.r(pm.TBL_STATUS, 0, 0xFFFFFF)
    sc.load_slot(0, 0)
    sc.load_slot(1, 1)
    sc.push(0, 100, 0, 1, 1)
    sc.frame_beats(100)
    sc.comment("hard reset in mid-data, the rest of the frame starts a frame")
    sc.push(0, length, 1, 2, 1)
    sc.frame_beats(length)
    sc.idle(length // 2 + 100)
    sc.hard_reset(3)
    sc.push(0, length, 0, 0, 1, expect=pm.SLVERR)
    sc.load_slot(0, 0)
    sc.push(0, length, 0, 0, 1)
    sc.frame_beats(30)
    sc.push(0, 30, 0, 1, 1)
    finish(sc)
    sc.args.append("+CODED_READY_PCT=90")
    return sc


def dec_loopback(cfg, seed, name, count, max_len, sigma_milli, extra_args=()):
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    frames = random_frames(sc, count, max_len, short_long=0.0)
    run_loopback(sc, frames)
    finish(sc)
    sc.args.extend(["+LOOPBACK=1", f"+SIGMA_MILLI={sigma_milli}", "+LLR_SCALE_MILLI=1000",
                    "+MODEM_DELAY=7"] + list(extra_args))
    return sc


def dec_active(cfg, seed, name, sigma_milli):
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    half = max(1, cfg.num_proc // 2)

    def push_both(length, slot, rate, term, tag):
        for path in (0, 1):
            sc.push(path, length, slot, rate, term, tag=tag)
        sc.frame_beats(length)

    def wait_started():
        sc.q(pm.ENC_Q_STATUS, 0, 0xFF)
        sc.q(pm.DEC_Q_STATUS, 0, 0xFF)

    sc.comment("DEC_CFG written between continuous descriptors applies from the next fresh chain")
    sc.w(pm.DEC_CFG, half | 1 << 8)
    push_both(3 * m, 0, 0, 0, 0x200)
    sc.w(pm.DEC_CFG, cfg.num_proc | 2 << 8)
    push_both(2 * m, 0, 1, 0, 0x201)
    push_both(m // 4, 0, 0, 1, 0x202)
    wait_started()

    sc.comment("chains of continuous frames shorter than M after a terminated frame")
    for slot, tag in ((1, 0x300), (0, 0x310)):
        for i in range(4):
            push_both(sc.rng.randint(4, max(5, m // 4)), slot, i, int(i == 3), tag + i)
            if i == 0:
                sc.w(pm.DEC_CFG, (1 if slot else half) | 3 << 8)
        wait_started()
    finish(sc)
    loopback_args(sc, sigma_milli, delay=3)
    return sc


def dec_llr_extremes(cfg, seed, name):
    sc = Scenario(name, cfg, seed, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    stream = LlrStream(sc)
    stream.add({"length": 2 * m, "slot": 0, "rate": 0, "term": 1, "tag": 0x400})
    stream.add({"length": m + 3, "slot": 1, "rate": 2, "term": 1, "tag": 0x401, "pause": 0,
                "llr": lambda bits, index: np.zeros_like(bits)})
    stream.add({"length": 2 * m, "slot": 0, "rate": 3, "term": 1, "tag": 0x402, "pause": 1})
    stream.add({"length": m + 1, "slot": 1, "rate": 0, "term": 1, "tag": 0x403,
                "llr": lambda bits, index: np.where(bits == 1, -32, pm.LLR_MAX)})
    stream.push_descriptors()
    beats = stream.write(noisy(sc, 0), host_time(sc))
    _, stats = preview(sc, stream, beats)
    assert all(stats[tag][1:] == (0, 0) for tag in (0x400, 0x402, 0x403)), stats
    finish(sc)
    return sc


def dec_binding(cfg, seed, name):
    """Lost, unknown, short and long frames, inside chains and between them."""
    sc = Scenario(name, cfg, seed, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    stream = LlrStream(sc)
    base = 0x500
    stream.add({"length": 3 * m, "slot": 0, "rate": 0, "term": 1, "tag": base})
    stream.add({"length": m + 9, "slot": 0, "rate": 1, "term": 1, "fate": "lost"})
    stream.add({"length": 2 * m, "slot": 1, "rate": 1, "term": 1})
    stream.add({"length": 40, "slot": 0, "rate": 0, "term": 1, "tag": (base - 0x20) & 0xFFFF, "fate": "nodesc"})
    sc.tag = base + 3
    stream.add({"length": 2 * m + 5, "slot": 0, "rate": 0, "term": 0})
    stream.add({"length": m + 5, "slot": 0, "rate": 2, "term": 0, "fate": "lost"})
    stream.add({"length": 2 * m, "slot": 0, "rate": 3, "term": 1})
    stream.add({"length": 3 * m, "slot": 1, "rate": 3, "term": 0, "fate": "short", "keep": 3 * m})
    stream.add({"length": m + 20, "slot": 1, "rate": 0, "term": 1})
    stream.add({"length": m, "slot": 0, "rate": 1, "term": 1, "fate": "long", "extra": 7})
    stream.add({"length": 30, "slot": 0, "rate": 0, "term": 1, "fate": "short", "keep": 1})
    stream.add({"length": 20, "slot": 1, "rate": 0, "term": 0, "fate": "short", "keep": 9, "pause": 5})
    stream.add({"length": 2 * m, "slot": 1, "rate": 2, "term": 1})
    stream.add({"length": m, "slot": 0, "rate": 0, "term": 1, "fate": "noeof", "keep": m})
    stream.add({"length": m, "slot": 1, "rate": 1, "term": 1, "tag": 0xFFFE})
    stream.add({"length": m // 2, "slot": 1, "rate": 0, "term": 1, "fate": "lost"})
    stream.add({"length": m, "slot": 0, "rate": 3, "term": 1})
    stream.add({"length": 12, "slot": 0, "rate": 0, "term": 1, "tag": 0x0100, "fate": "nodesc", "pause": 10})
    pushed = 0
    total = len([frame for frame in stream.frames if frame.get("fate") != "nodesc"])
    while pushed < total:
        if pushed:
            sc.comment("refill the descriptor queue once three or fewer wait")
            sc.q(pm.DEC_Q_STATUS, 0, 0xC)
        count = cfg.dec_desc_depth if not pushed else cfg.dec_desc_depth - 3
        stream.push_descriptors(pushed, count)
        pushed += count
    beats = stream.write(noisy(sc, 0.55), host_time(sc))
    counts, stats = preview(sc, stream, beats)
    assert counts.get(pm.CNT_DEC_LOST) == 3 and counts.get(pm.CNT_NO_DESC), counts
    finish(sc)
    return sc


def dec_overrun(cfg, seed, name):
    """Rate-4/5 beats back to back outrun the decoder, then later frames decode as usual."""
    sc = Scenario(name, cfg, seed, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    stream = LlrStream(sc)
    stream.add({"length": 6 * m, "slot": 0, "rate": 3, "term": 1, "tag": 0x600, "burst": True})
    stream.add({"length": 2 * m, "slot": 0, "rate": 0, "term": 1, "pause": 60})
    stream.add({"length": 2 * m, "slot": 1, "rate": 3, "term": 0, "pause": 5})
    stream.add({"length": m, "slot": 1, "rate": 2, "term": 1})
    stream.push_descriptors()
    beats = stream.write(noisy(sc, 0.5), host_time(sc))
    counts, stats = preview(sc, stream, beats)
    clean = pm.ST_ERRORS & ~pm.ST_UNDERRUN
    assert counts.get(pm.CNT_OVERRUN) and not any(stats[tag][0] & clean for tag in (0x601, 0x602, 0x603)), \
        (counts, stats)
    finish(sc)
    return sc


def dec_jitter(cfg, seed, name):
    """Beat gaps inside chains at every rate; a gap the backlog cannot hide is an underrun."""
    sc = Scenario(name, cfg, seed, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    stream = LlrStream(sc)
    for i, rate in enumerate((0, 1, 2, 3, 1, 0)):
        stream.add({"length": m + sc.rng.randint(0, 2 * m), "slot": i & 1 if i < 2 else 1, "rate": rate,
                    "term": int(i in (0, 5)), "tag": 0x700 + i})
    stream.push_descriptors()
    rng = sc.rng
    beats = stream.write(noisy(sc, 0.7), host_time(sc), lambda index: rng.choice((0, 0, 0, 0, 1, 1, 2, 3)))
    counts, _ = preview(sc, stream, beats)
    assert counts.get(pm.CNT_UNDERRUN), counts
    finish(sc)
    return sc


def dec_residual(cfg, seed, name):
    """A frame left with residual errors, then a clean fresh frame that must show no unsatisfied check."""
    sc = Scenario(name, cfg, seed, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    stream = LlrStream(sc)
    bad = stream.add({"length": 3 * m, "slot": 0, "rate": 0, "term": 1, "tag": 0x800})
    stream.add({"length": 2 * m, "slot": 0, "rate": 0, "term": 1, "tag": 0x801})
    stream.push_descriptors()
    clean = noisy(sc, 0)
    flips = np.random.default_rng(seed)
    region = range(2 * m, 2 * m + 2 * (m // 2))

    def value(bits, index):
        llr = clean(bits, index)
        if index in region:
            llr = np.where(flips.random(bits.shape) < 0.3, -llr, llr)
        return llr
    beats = stream.write(value, host_time(sc))
    counts, stats = preview(sc, stream, beats)
    assert stats[0x800][2] > 0 and stats[0x801][2] == 0, stats
    finish(sc)
    return sc


def loopback_args(sc, sigma_milli, delay=7, extra=()):
    sc.args.extend(["+LOOPBACK=1", f"+SIGMA_MILLI={sigma_milli}", "+LLR_SCALE_MILLI=1000", f"+MODEM_DELAY={delay}"]
                   + list(extra))


def dec_pause(cfg, seed, name):
    """A 20-cycle source pause inside a rate-1/2 chain; only checks around the pause lose messages."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    frames = [{"length": 4 * m, "slot": 0, "rate": 0, "term": 0, "pause_at": 2 * m + 3},
              {"length": 3 * m, "slot": 0, "rate": 0, "term": 0, "pause_at": 2},
              {"length": 2 * m, "slot": 0, "rate": 0, "term": 1}]
    for i, frame in enumerate(frames):
        for path in (0, 1):
            sc.push(path, frame["length"], frame["slot"], frame["rate"], frame["term"], tag=0x900 + i)
        start = len(sc.info)
        sc.frame_beats(frame["length"])
        if "pause_at" in frame:
            gap, data, user, last = sc.info[start + frame["pause_at"]]
            sc.info[start + frame["pause_at"]] = (20, data, user, last)
    finish(sc)
    loopback_args(sc, 700)
    return sc


def dec_rate23(cfg, seed, name):
    """Fresh terminated frames back to back at rate 2/3, across both slots."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = min(c.m for c in sc.slot_code)
    frames = [{"length": sc.rng.randint(m // 2, 5 * m), "slot": i % 2, "rate": 1, "term": 1} for i in range(8)]
    run_loopback(sc, frames, ahead=4)
    finish(sc)
    loopback_args(sc, 650)
    return sc


def dec_sink_stall(cfg, seed, name):
    """Short sink stalls inside a continuous chain; every later beat of the chain carries the backlog as wait."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = sc.slot_code[1].m
    frames = [{"length": m + 20, "slot": 1, "rate": 0, "term": 0},
              {"length": m // 2, "slot": 1, "rate": 2, "term": 0},
              {"length": m + 11, "slot": 1, "rate": 0, "term": 1},
              {"length": 2 * m, "slot": 0, "rate": 1, "term": 1}]
    run_loopback(sc, frames, ahead=4)
    finish(sc)
    loopback_args(sc, 0, extra=("+SINK_READY_PCT=99", "+SINK_STALL_BURST=10"))
    return sc


def dec_overflow_chain(cfg, seed, name):
    """Continuous frames under a slow sink: each frame finds the FIFO full behind the previous closing beat."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    lengths = [m + 30, m // 2, 40, m, 3, m + 7]
    frames = [{"length": length, "slot": 0, "rate": i % 2, "term": int(i == len(lengths) - 1), "tag": 0xB00 + i}
              for i, length in enumerate(lengths)]
    frames.append({"length": m, "slot": 1, "rate": 0, "term": 1, "tag": 0xB10})
    run_loopback(sc, frames, ahead=len(frames))
    finish(sc)
    loopback_args(sc, 700, extra=("+SINK_READY_PCT=30", "+SINK_STALL_BURST=3"))
    return sc


def dec_reset(cfg, seed, name):
    """Decoder soft reset, then a hard reset, each with every processor holding steps of a frame."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    long_frame = cfg.dec_latency + 3 * m

    def traffic(base, count):
        for i in range(count):
            for path in (0, 1):
                sc.push(path, long_frame if i else 2 * m, 0, i % 2, 1, tag=base + i)
            sc.frame_beats(long_frame if i else 2 * m)

    sc.comment("soft reset once the last frame has been sent, while the pipeline holds it")
    traffic(0xA00, 3)
    for _ in range(3):
        sc.pop_record(0)
    sc.w(pm.CTRL, 2)
    sc.r(pm.DEC_Q_STATUS, 0, 0xFF)
    sc.push(1, 10, 0, 0, 1, expect=pm.SLVERR)
    sc.idle(20)
    sc.w(pm.CTRL, 0)
    sc.last_term[1] = 1
    sc.comment("records of the frames cut by the reset are aborted")
    sc.drain(1)
    sc.read_counters()
    sc.comment("a fresh frame straight after the reset")
    traffic(0xA10, 2)
    sc.drain(0)
    sc.drain(1)

    sc.comment("hard reset with the pipeline full")
    traffic(0xA20, 2)
    sc.pop_record(0)
    sc.pop_record(0)
    sc.hard_reset(5)
    sc.r(pm.ID, pm.ID_VALUE)
    sc.r(pm.DEC_Q_STATUS, cfg.cmpl_depth << 8, 0x1FFFF)
    sc.load_slot(0, 0)
    sc.load_slot(1, 1)
    traffic(0xA30, 2)
    finish(sc)
    loopback_args(sc, 600)
    return sc


# REWORKED UNITS
def segmented(sc, stream, groups, pause):
    """Frames in groups of at most one descriptor queue, each group pushed before its beats arrive.

    Group k starts after `pause` idle cycles, which leave the host time to see the queue empty,
    pop the records of group k-2 and push group k.
    """
    for index, group in enumerate(groups):
        if index:
            group[0]["pause"] = pause
        for frame in group:
            stream.add(frame)
    counts = [sum(1 for frame in group if frame.get("fate") != "nodesc") for group in groups]
    pushed = 0
    start = None
    for index, count in enumerate(counts):
        if index:
            sc.q(pm.DEC_Q_STATUS, 0, 0xFF)
        if index >= 2:
            for _ in range(counts[index - 2]):
                sc.pop_record(1)
        stream.push_descriptors(pushed, count)
        pushed += count
        if index == 0:
            start = host_time(sc)
    return start


def dec_rate_cycle(cfg, seed, name):
    """Lost frames followed by frames of another rate, and short frames back to back through every rate."""
    sc = Scenario(name, cfg, seed, path="dec")
    setup(sc)
    m = min(code.m for code in sc.slot_code)
    rng = sc.rng
    groups = [
        [{"length": 2 * m, "slot": 0, "rate": 0, "term": 1, "tag": 0xC00},
         {"length": m, "slot": 0, "rate": 0, "term": 1, "fate": "lost"},
         {"length": 2 * m, "slot": 0, "rate": 3, "term": 1},
         {"length": m // 2, "slot": 1, "rate": 3, "term": 1, "fate": "lost"},
         {"length": 9, "slot": 1, "rate": 1, "term": 1},
         {"length": 5, "slot": 0, "rate": 2, "term": 1, "fate": "lost"},
         {"length": 3, "slot": 0, "rate": 0, "term": 1}],
        [{"length": rng.randint(1, 9), "slot": 0, "rate": i % 4, "term": int(i == 7)} for i in range(8)],
        [{"length": rng.randint(1, 6), "slot": i % 2, "rate": (3 - i) % 4, "term": 1} for i in range(8)],
        [{"length": rng.randint(2, 7), "slot": 1, "rate": (i + 1) % 4, "term": int(i == 7)} for i in range(8)],
        [{"length": 5, "slot": 1, "rate": 0, "term": 0},
         {"length": 7, "slot": 1, "rate": 1, "term": 0, "fate": "lost"},
         {"length": 6, "slot": 1, "rate": 3, "term": 0},
         {"length": 4, "slot": 1, "rate": 2, "term": 1, "fate": "lost"},
         {"length": m + 3, "slot": 0, "rate": 1, "term": 1},
         {"length": 2, "slot": 0, "rate": 2, "term": 1}],
    ]
    stream = LlrStream(sc)
    start = segmented(sc, stream, groups, cfg.dec_latency + 600)
    beats = stream.write(noisy(sc, 0.6), start)
    counts, _ = preview(sc, stream, beats)
    assert counts.get(pm.CNT_DEC_LOST) == 5, counts
    finish(sc)
    return sc


def dec_sink_stalls(cfg, seed, name):
    """Sink stalls of 1, 10 and 100 cycles at many beat phases, some of them long enough to overflow."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = min(code.m for code in sc.slot_code)
    frames = [{"length": 4 * m + 7 * i, "slot": i % 2, "rate": i % 4, "term": int(i % 3 != 1)} for i in range(8)]
    for i, frame in enumerate(frames):
        if frames[i - 1]["term"] == 0 and i:
            frame["slot"] = frames[i - 1]["slot"]
    run_loopback(sc, frames, ahead=4)
    finish(sc)

    # stalls by beats taken: single cycles at every phase of a frame start, a few tens, then long ones
    plan = []
    beat = 0
    for offset in range(6):
        beat += 1 + offset
        plan.append((beat, 1))
    for offset in (3, 17, 40, 41):
        beat += 2 * m + offset
        plan.append((beat, 10))
    for offset in (m, 5, 3 * m):
        beat += offset
        plan.append((beat, 100))
    for offset in range(4):
        beat += m // 2 + offset
        plan.append((beat, (1, 10, 100)[offset % 3]))
    sc.sink = plan
    loopback_args(sc, 650)
    return sc


def enc_nodesc_reset(cfg, seed, name):
    """Information offered with no descriptor, and through a soft reset in a tail: no beat may be taken."""
    sc = Scenario(name, cfg, seed)
    setup(sc)
    code = sc.slot_code[0]
    length = 2 * code.m
    sc.comment("beats wait from the start with no descriptor")
    sc.idle(300)
    sc.push(0, length, 0, 1, 1)
    sc.frame_beats(length)
    sc.frame_beats(length)
    sc.comment("soft reset in the tail while the next frame waits")
    sc.idle(length + max(1, min(code.tail) // 2))
    sc.w(pm.CTRL, 1)
    sc.idle(30)
    sc.w(pm.CTRL, 0)
    sc.pop_record(0)
    sc.last_term[0] = 1
    sc.idle(200)
    sc.push(0, length, 0, 2, 1)
    sc.frame_beats(40)
    sc.idle(length + 200)
    sc.push(0, 40, 1, 3, 1)
    finish(sc)
    return sc


def read_slot_words(sc, slot, words):
    """Read back every table index of a slot with TBL_DATA stepping, reserved ones as zero."""
    cfg = sc.cfg
    ranges = [(0x000, 2), (0x100, 4 * cfg.t_max), (0x400, 4 * cfg.t_max), (0x800, 8 * cfg.t_max)]
    for first, count in ranges:
        sc.w(pm.TBL_ADDR, slot << 16 | first)
        for index in range(first, first + count):
            mask = pm.slot_word_mask(cfg, index)
            sc.r(pm.TBL_DATA, 0 if mask is None else words.get(index, 0) & mask)


def tables_traffic(cfg, seed, name):
    """Every word of both slots read back while both paths run, before and after a commit to the idle slot."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    m = sc.slot_code[0].m
    long_frame = 160 * cfg.t_max + 4 * m

    def both(length, slot, rate, term, tag):
        for path in (0, 1):
            sc.push(path, length, slot, rate, term, tag=tag)
        sc.frame_beats(length)

    sc.comment("slot 0 in use, slot 1 idle")
    both(long_frame, 0, 1, 0, 0xD00)
    both(long_frame, 0, 2, 1, 0xD01)
    sc.q(pm.ENC_Q_STATUS, 0, 0xFF)
    read_slot_words(sc, 0, sc.codes[0][1])
    read_slot_words(sc, 1, sc.codes[1][1])
    sc.r(pm.TBL_STATUS, 0x010107, 0xFFFF0F)

    sc.comment("rewrite and commit the idle slot during traffic")
    sc.load_slot(1, 0)
    read_slot_words(sc, 1, sc.codes[0][1])
    read_slot_words(sc, 0, sc.codes[0][1])
    sc.comment("slot 1 in use with its new code, slot 0 idle")
    both(long_frame, 1, 3, 1, 0xD02)
    sc.q(pm.ENC_Q_STATUS, 0, 0xFF)
    read_slot_words(sc, 1, sc.codes[0][1])
    read_slot_words(sc, 0, sc.codes[0][1])
    finish(sc)
    loopback_args(sc, 600)
    return sc


# THROUGHPUT
def full_rate(cfg, seed, name):
    """Back-to-back frames mixing codes, rates, lengths and chain kinds at full line rate, with a commit to the
    idle slot in mid-traffic."""
    sc = Scenario(name, cfg, seed, loopback=1, path="dec")
    setup(sc)
    rng = sc.rng
    m = min(code.m for code in sc.slot_code)
    tag = 0xE00

    def frames(count, slots, long_min):
        plan = []
        for slot, term in chains(rng, count, slots, max_cont=2):
            kind = rng.random()
            length = rng.randint(1, m - 1) if kind < 0.25 else rng.randint(long_min, long_min + 4 * m)
            plan.append({"length": length, "slot": slot, "rate": rng.randrange(4), "term": term})
        return plan

    def send(plan):
        nonlocal tag
        for frame in plan:
            if len(sc.outstanding[0]) >= cfg.cmpl_depth - 2:
                sc.pop_record(0)
            if len(sc.outstanding[1]) >= cfg.cmpl_depth - 2:
                sc.pop_record(1)
            sc.q(pm.ENC_Q_STATUS, 0, 0xFC)
            for path in (0, 1):
                sc.push(path, frame["length"], frame["slot"], frame["rate"], frame["term"], tag=tag)
            tag += 1
            sc.frame_beats(frame["length"], marker_rate=0.1)

    send(frames(14, (0, 1), m))
    sc.comment("slot 1 drains, then takes a new code while slot 0 runs")
    quiet = frames(4, (0,), 3 * m)
    quiet[-1]["length"] += 12 * 8 * cfg.t_max
    send(quiet)
    sc.q(pm.TBL_STATUS, 0, 0x8)
    sc.load_slot(1, 0)
    send(frames(14, (0, 1), m))
    finish(sc)
    loopback_args(sc, 550, delay=3, extra=("+THROUGHPUT=1",))
    return sc


def dec_one_step(cfg, seed, name):
    """One-step frames back to back at line rate through every rate, with lost descriptors before frames of
    another rate."""
    sc = Scenario(name, cfg, seed, path="dec")
    setup(sc)
    depth = cfg.dec_desc_depth
    groups = []
    rate = 0
    for index in range(6):
        group = []
        for i in range(depth):
            group.append({"length": 1, "slot": index % 2, "rate": rate % 4, "term": int(i == depth - 1)})
            rate += 1
        groups.append(group)
        rate += 1
    groups[2][3]["fate"] = "lost"
    groups[4][1]["fate"] = "lost"
    groups[5][6]["fate"] = "lost"
    stream = LlrStream(sc)
    start = segmented(sc, stream, groups, cfg.dec_latency + 600)
    beats = stream.write(noisy(sc, 0.6), start)
    counts, _ = preview(sc, stream, beats)
    assert counts.get(pm.CNT_DEC_LOST) == 3 and not counts.get(pm.CNT_NO_DESC), counts
    finish(sc)
    sc.args.extend(["+THROUGHPUT=1", "+BURSTS=1", "+LOST=3"])
    return sc


# RANDOM REGRESSION
REGRESS_BUILDS = [(4, 2, 32), (1, 1, 16), (1, 3, 16), (4, 4, 64)]


def regress_stream(sc):
    """Frames of random length, rate and fate on LLR in, with jitter, bursts, sink stalls and soft resets."""
    cfg = sc.cfg
    rng = sc.rng
    m = min(code.m for code in sc.slot_code)
    groups = []
    slot = 0
    term = 1
    for _ in range(rng.randint(3, 6)):
        group = []
        for _ in range(rng.randint(2, cfg.dec_desc_depth)):
            if term:
                slot = rng.randrange(2)
            term = int(rng.random() < 0.6)
            kind = rng.random()
            length = rng.randint(1, 9) if kind < 0.3 else rng.randint(m // 2, 4 * m)
            frame = {"length": length, "slot": slot, "rate": rng.randrange(4), "term": term}
            roll = rng.random()
            if roll < 0.08:
                frame["fate"] = "lost"
            elif roll < 0.14:
                frame["fate"] = "short"
            elif roll < 0.18:
                frame["fate"] = "noeof"
            elif roll < 0.24:
                frame["fate"] = "long"
                frame["extra"] = rng.randint(1, 9)
            elif roll < 0.28:
                frame["fate"] = "nodesc"
            elif roll < 0.34:
                frame["burst"] = True
            if rng.random() < 0.2:
                frame["gap"] = lambda index: rng.choice((0, 0, 0, 1, 2, 5))
            group.append(frame)
        groups.append(group)

    # a plain frame last, so that every open frame and lost descriptor before it resolves
    last = groups[-1][-1]
    groups[-1].append({"length": rng.randint(1, m), "slot": last["slot"] if not last["term"] else rng.randrange(2),
                       "rate": rng.randrange(4), "term": 1})
    if len(groups[-1]) > cfg.dec_desc_depth:
        groups.append([groups[-1].pop()])
    stream = LlrStream(sc)
    for index, group in enumerate(groups):
        if index:
            group[0]["pause"] = cfg.dec_latency + 600
        for frame in group:
            stream.add(frame)
            if frame.get("fate") in ("short", "noeof"):
                frame["keep"] = rng.randint(1, max(1, len(frame["halves"]) - 1))
    counts = [sum(1 for frame in group if frame.get("fate") != "nodesc") for group in groups]
    pushed = 0
    start = None
    for index, count in enumerate(counts):
        if index:
            sc.q(pm.DEC_Q_STATUS, 0, 0xFF)
            if rng.random() < 0.25:
                sc.comment("decoder soft reset between groups")
                sc.w(pm.CTRL, 2)
                sc.idle(rng.randint(1, 20))
                sc.w(pm.CTRL, 0)
                sc.last_term[1] = 1
                sc.drain(1)
        while len(sc.outstanding[1]) + count > cfg.cmpl_depth:
            sc.pop_record(1)
        stream.push_descriptors(pushed, count)
        pushed += count
        if index == 0:
            start = host_time(sc)
    stream.write(noisy(sc, rng.choice((0.0, 0.5, 0.7))), start)
    finish(sc)
    plan = []
    beat = 0
    for _ in range(rng.randint(0, 12)):
        beat += rng.randint(1, 300)
        plan.append((beat, rng.choice((1, 3, 10, 40, 100))))
    sc.sink = plan


def regress_loopback(sc):
    """Random frames through both paths, with backpressure, a slow sink and soft resets."""
    cfg = sc.cfg
    rng = sc.rng
    frames = random_frames(sc, rng.randint(6, 16), 5 * cfg.m_max, short_long=0.0)
    cut = rng.randrange(len(frames)) if rng.random() < 0.5 else None
    for i, frame in enumerate(frames):
        for path in (0, 1):
            if i >= 3 and sc.outstanding[path]:
                sc.pop_record(path)
        if i == cut:
            path = rng.randrange(2)
            sc.comment(f"soft reset of path {path} under traffic")
            if path == 0:
                # Only the frame in flight may be cut, because beats of a flushed queued frame
                # would wait at info in with no descriptor to the end of the run.
                sc.q(pm.ENC_Q_STATUS, 0, 0xFF)
            sc.idle(rng.randint(0, 3 * cfg.m_max))
            sc.w(pm.CTRL, 1 << path)
            sc.idle(rng.randint(1, 40))
            sc.w(pm.CTRL, 0)
            sc.last_term[path] = 1
            sc.drain(path)
            sc.idle(cfg.dec_latency + 400)
        for path in (0, 1):
            sc.push(path, frame["length"], frame["slot"], frame["rate"], frame["term"],
                    tag=frame.setdefault("tag", (0x100 + i) & 0xFFFF))
        sc.frame_beats(frame["length"], marker_rate=0.05)
    finish(sc)
    extra = [f"+SINK_READY_PCT={rng.choice((100, 95, 60, 30))}", f"+SINK_STALL_BURST={rng.choice((1, 3, 20))}",
             f"+CODED_READY_PCT={rng.choice((100, 100, 80))}"]
    loopback_args(sc, rng.choice((300, 600, 750)), delay=rng.randint(1, 9), extra=extra)


def regress(seed, out):
    """One random scenario; returns its name and build text."""
    rng = random.Random(seed)
    lanes, num_proc, m_max = REGRESS_BUILDS[0 if seed % 4 == 0 else rng.randrange(len(REGRESS_BUILDS))]
    cfg = build_config(lanes, num_proc, m_max)
    name = f"regress_{seed}"
    kind = "stream" if rng.random() < 0.5 else "loopback"
    sc = Scenario(name, cfg, seed, loopback=int(kind == "loopback"), path="dec")
    setup(sc)
    if kind == "stream":
        regress_stream(sc)
    else:
        regress_loopback(sc)
    sc.args[1] = "+MAX_CYCLES=2000000"
    sc.write(out)
    return name, cfg_text(cfg)


# BUILD SWEEP
# Builds beyond those of make test, run by make sweep. With the CI builds they cover
# every processor count, lanes 1, 4 and 32, and m_max 16 to 128.
SWEEP_BUILDS = [(1, 3, 16), (4, 4, 64), (1, 5, 32), (4, 6, 16), (1, 7, 64), (4, 8, 32), (1, 9, 128), (4, 10, 16),
                (1, 11, 32), (4, 12, 128), (32, 2, 16)]


def build_config(lanes, num_proc, m_max):
    return pm.Config.default(lanes=lanes, num_proc=num_proc, m_max=m_max, t_max=min(64, m_max // 2))


def sweep_list():
    rows = []
    for lanes, num_proc, m_max in SWEEP_BUILDS:
        cfg = build_config(lanes, num_proc, m_max)
        stem = f"sweep_{lanes}_{num_proc}_{m_max}"
        seed = 1000 + 16 * num_proc + lanes
        rows += [
            (f"{stem}_loopback", cfg, "sweep",
             lambda n, cfg=cfg, seed=seed: dec_loopback(cfg, seed, n, 14, 5 * cfg.m_max, 700)),
            (f"{stem}_binding", cfg, "sweep", lambda n, cfg=cfg, seed=seed: dec_binding(cfg, seed + 1, n)),
            (f"{stem}_rates", cfg, "sweep", lambda n, cfg=cfg, seed=seed: dec_rate_cycle(cfg, seed + 2, n)),
        ]
    return rows


def build_list():
    small_max = 4 * SMALL.m_max
    lanes1 = build_config(1, 1, 16)
    m64 = build_config(4, 3, 64)
    return [
        ("regs_tables", DEFAULT, "enc", lambda n: regs_tables(DEFAULT, 11, n)),
        ("enc_mix", DEFAULT, "enc", lambda n: enc_mix(DEFAULT, 12, n, 40, 3000)),
        ("enc_backpressure", DEFAULT, "enc", lambda n: enc_mix(
            DEFAULT, 13, n, 30, 1500, ("+CODED_READY_PCT=60", "+INFO_GAP_PCT=20"))),
        ("enc_markers", DEFAULT, "enc", lambda n: enc_markers(DEFAULT, 14, n)),
        ("enc_switch", DEFAULT, "enc", lambda n: enc_switch(DEFAULT, 15, n)),
        ("enc_reset", DEFAULT, "enc", lambda n: enc_reset(DEFAULT, 16, n)),
        ("small_regs_tables", SMALL, "enc", lambda n: regs_tables(SMALL, 21, n)),
        ("small_enc_mix", SMALL, "enc", lambda n: enc_mix(SMALL, 22, n, 60, small_max)),
        ("small_enc_backpressure", SMALL, "enc", lambda n: enc_mix(
            SMALL, 23, n, 40, small_max, ("+CODED_READY_PCT=50", "+INFO_GAP_PCT=30"))),
        ("small_enc_markers", SMALL, "enc", lambda n: enc_markers(SMALL, 24, n)),
        ("small_enc_reset", SMALL, "enc", lambda n: enc_reset(SMALL, 26, n)),
        ("dec_loopback_clean", DEFAULT, "dec", lambda n: dec_loopback(DEFAULT, 31, n, 12, 1500, 0)),
        ("dec_loopback_snr", DEFAULT, "dec", lambda n: dec_loopback(DEFAULT, 32, n, 12, 1500, 750)),
        ("dec_loopback_low_snr", DEFAULT, "dec", lambda n: dec_loopback(DEFAULT, 33, n, 8, 1500, 900)),
        ("dec_sink_throttle", DEFAULT, "dec", lambda n: dec_loopback(
            DEFAULT, 34, n, 8, 1500, 700, ("+SINK_READY_PCT=40",))),
        ("dec_active", DEFAULT, "dec", lambda n: dec_active(DEFAULT, 35, n, 750)),
        ("dec_llr_extremes", DEFAULT, "dec", lambda n: dec_llr_extremes(DEFAULT, 36, n)),
        ("dec_binding", DEFAULT, "dec", lambda n: dec_binding(DEFAULT, 37, n)),
        ("dec_overrun", DEFAULT, "dec", lambda n: dec_overrun(DEFAULT, 38, n)),
        ("dec_jitter", DEFAULT, "dec", lambda n: dec_jitter(DEFAULT, 39, n)),
        ("dec_residual", DEFAULT, "dec", lambda n: dec_residual(DEFAULT, 40, n)),
        ("dec_pause", DEFAULT, "dec", lambda n: dec_pause(DEFAULT, 43, n)),
        ("dec_rate23", DEFAULT, "dec", lambda n: dec_rate23(DEFAULT, 44, n)),
        ("dec_sink_stall", DEFAULT, "dec", lambda n: dec_sink_stall(DEFAULT, 45, n)),
        ("dec_reset", DEFAULT, "dec", lambda n: dec_reset(DEFAULT, 46, n)),
        ("dec_overflow_chain", DEFAULT, "dec", lambda n: dec_overflow_chain(DEFAULT, 50, n)),
        ("small_dec_loopback", SMALL, "dec", lambda n: dec_loopback(SMALL, 41, n, 20, small_max, 750)),
        ("small_dec_active", SMALL, "dec", lambda n: dec_active(SMALL, 42, n, 750)),
        ("small_dec_binding", SMALL, "dec", lambda n: dec_binding(SMALL, 47, n)),
        ("small_dec_overrun", SMALL, "dec", lambda n: dec_overrun(SMALL, 48, n)),
        ("small_dec_reset", SMALL, "dec", lambda n: dec_reset(SMALL, 49, n)),
        ("small_dec_overflow_chain", SMALL, "dec", lambda n: dec_overflow_chain(SMALL, 51, n)),
        ("dec_rate_cycle", DEFAULT, "dec", lambda n: dec_rate_cycle(DEFAULT, 52, n)),
        ("dec_sink_stalls", DEFAULT, "dec", lambda n: dec_sink_stalls(DEFAULT, 53, n)),
        ("enc_nodesc_reset", DEFAULT, "enc", lambda n: enc_nodesc_reset(DEFAULT, 54, n)),
        ("tables_traffic", DEFAULT, "dec", lambda n: tables_traffic(DEFAULT, 55, n)),
        ("full_rate", DEFAULT, "dec", lambda n: full_rate(DEFAULT, 56, n)),
        ("small_dec_rate_cycle", SMALL, "dec", lambda n: dec_rate_cycle(SMALL, 57, n)),
        ("small_dec_sink_stalls", SMALL, "dec", lambda n: dec_sink_stalls(SMALL, 58, n)),
        ("small_enc_nodesc_reset", SMALL, "enc", lambda n: enc_nodesc_reset(SMALL, 59, n)),
        ("small_tables_traffic", SMALL, "dec", lambda n: tables_traffic(SMALL, 60, n)),
        ("small_full_rate", SMALL, "dec", lambda n: full_rate(SMALL, 61, n)),
        ("small_dec_one_step", SMALL, "dec", lambda n: dec_one_step(SMALL, 65, n)),
        ("dec_one_step", DEFAULT, "dec", lambda n: dec_one_step(DEFAULT, 66, n)),
        ("lanes1_dec_loopback", lanes1, "dec", lambda n: dec_loopback(lanes1, 62, n, 14, 80, 700)),
        ("lanes1_dec_binding", lanes1, "dec", lambda n: dec_binding(lanes1, 63, n)),
        ("m64_dec_loopback", m64, "dec", lambda n: dec_loopback(m64, 64, n, 10, 320, 700)),
    ] + sweep_list()


def extra_scenarios():
    """Scenarios generated by other modules, listed after the built-in ones."""
    import gen_bist
    return gen_bist.build_list()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--out", default=CASES)
    parser.add_argument("--regress", type=int, nargs=2, metavar=("FIRST", "LAST"),
                        help="write random scenarios for these seeds into --out and list them")
    args = parser.parse_args()
    if args.regress:
        for seed in range(args.regress[0], args.regress[1] + 1):
            print(*regress(seed, args.out))
        return
    listing = []
    for name, cfg, needs, make in build_list() + extra_scenarios():
        folder = os.path.join(args.out, name)
        if not args.names or name in args.names:
            make(name).write(args.out)
        if args.out != CASES:
            continue
        loopback = int("+LOOPBACK=1" in open(os.path.join(folder, "args")).read().split())
        listing.append(f"{name} {cfg_text(cfg)} {loopback} {needs}")
    if args.out == CASES:
        with open(os.path.join(pm.REPO, "dv", "tests", "scenarios.txt"), "w") as fh:
            fh.write("# name build(lanes,num_proc,m_max,t_max) loopback needs(enc|dec)\n")
            fh.write("\n".join(listing) + "\n")


if __name__ == "__main__":
    main()
