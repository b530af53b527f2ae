import os
import re
from dataclasses import dataclass, field, replace

import numpy as np

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PKG_PATH = os.path.join(REPO, "rtl", "pfc_pkg.sv")
SPEC_PATH = os.path.join(REPO, "doc", "interface.rst")

# REGISTER MAP
ID = 0x000
VERSION = 0x004
BUILD0 = 0x008
BUILD1 = 0x00C
CTRL = 0x010
DEC_CFG = 0x014
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
LAT_DEC = 0x030
LAT_DEC_PORT_REG = 0x034
LAT_ENC_REG = 0x038
COUNTERS = 0x100
ENC_DESC_LEN = 0x200
ENC_DESC_PUSH = 0x204
ENC_Q_STATUS = 0x208
ENC_CMPL_W0 = 0x210
ENC_CMPL_W1 = 0x214
ENC_CMPL_POP = 0x21C
DEC_DESC_LEN = 0x220
DEC_DESC_PUSH = 0x224
DEC_Q_STATUS = 0x228
DEC_CMPL_W0 = 0x230
DEC_CMPL_W1 = 0x234
DEC_CMPL_W2 = 0x238
DEC_CMPL_W3 = 0x23C
DEC_CMPL_POP = 0x240
TBL_ADDR = 0x300
TBL_DATA = 0x304
TBL_COMMIT = 0x308
TBL_STATUS = 0x30C

ID_VALUE = 0x50464543
VERSION_VALUE = 0x00010000

OKAY = 0
SLVERR = 2

# COUNTERS AND STATUS
(CNT_ENC_FRAMES, CNT_DEC_FRAMES, CNT_DESC_REFUSED, CNT_SLOT_LOCKED, CNT_OVERRUN, CNT_NO_DESC,
 CNT_UNDERRUN, CNT_BANK_CONFLICT, CNT_TERM_FAIL, CNT_OFIFO_OVF, CNT_ENC_SHORT, CNT_ENC_LONG,
 CNT_DEC_SHORT, CNT_DEC_LONG, CNT_DEC_LOST, CNT_CORRECTED, CNT_UNSAT) = range(17)

# The specification gives no cycle for these counters. Their events may show from UNPINNED_BEFORE cycles before
# the model's cycle to UNPINNED_AFTER cycles after it, the window that reads have always had.
UNPINNED_COUNTERS = {CNT_TERM_FAIL, CNT_ENC_SHORT, CNT_ENC_LONG}
UNPINNED_BEFORE = 1
UNPINNED_AFTER = 7
NUM_CNT = 17
IRQ_W = 15

ST_VALID = 1 << 0
ST_TERMINATED = 1 << 1
ST_FRAME_ERR = 1 << 2
ST_SHORT = 1 << 3
ST_LONG = 1 << 4
ST_TERM_FAIL = 1 << 5
ST_ABORTED = 1 << 6
ST_OFIFO = 1 << 7
ST_LOST = 1 << 8
ST_OVERRUN = 1 << 9
ST_UNDERRUN = 1 << 10
ST_BANK = 1 << 11
ST_ERRORS = 0xFF8

RATE_PERIOD = (1, 2, 3, 4)
LLR_MAX = 31
MSG_MAX = 127


def status_word(bits):
    if bits & ST_ERRORS:
        bits |= ST_FRAME_ERR
    return bits | ST_VALID


# PACKAGE CONSTANTS
def read_package(path=PKG_PATH):
    text = open(path).read()
    consts = {}
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", text):
        consts[name] = int(value)
    cfgs = {}
    for name, body in re.findall(r"localparam\s+pfc_cfg_t\s+(\w+)\s*=\s*'\{(.*?)\};", text, re.S):
        cfgs[name] = {k: int(v) for k, v in re.findall(r"(\w+)\s*:\s*(\d+)", body)}
    return consts, cfgs


def read_spec_timing(path=SPEC_PATH):
    """Timing constants from the Latency table of the specification."""
    text = open(path).read()
    names = ("D_RX", "L_HEAD", "P_PROC", "L_TAIL", "D_OUT", "LAT_ENC")
    found = dict(re.findall(r"^(%s)\s+(\d+)\s" % "|".join(names), text, re.M))
    missing = [name for name in names if name not in found]
    if missing:
        raise SystemExit(f"{path}: no value for {', '.join(missing)} in the latency table")
    timing = {name: int(value) for name, value in found.items()}

    # Constants stated in sentences
    flat = " ".join(text.split())
    for name, pattern in (("P", r"P = (\d+) is the packing allowance"),
                          ("OPEN_AFTER", r"is open for the comparisons of slot e \+ (\d+) and later"),
                          ("OPEN_TABLE", r"takes part in the comparisons of slot e \+ (\d+) and later"),
                          ("W", r"The window W is (\d+) cycles at every build"),
                          ("TAKE_QUEUE", r"A take in slot s reaches the descriptor queue in cycle s \+ (\d+)"),
                          ("LOST_DONE", r"a lost record completes in cycle s \+ (\d+)"),
                          ("TAKE_CANCEL", r"A decoder soft reset whose first cycle is s \+ (\d+) or earlier cancels "
                                          r"the take, and the descriptor is aborted")):
        found = re.search(pattern, flat)
        if not found:
            raise SystemExit(f"{path}: no sentence gives {name} (pattern \"{pattern}\")")
        timing[name] = int(found.group(1))
    if timing.pop("OPEN_TABLE") != timing["OPEN_AFTER"]:
        raise SystemExit(f"{path}: \"Requests that meet\" and \"Binding LLR frames\" differ on the first slot "
                         "whose comparisons see a pushed descriptor")

    # Rules the model implements as written; a change of wording must be looked at
    for rule in ("F's first comparison runs in slot max(c - 1, t)",
                 "A comparison that runs in slot i acts in slot i + 1",
                 "A comparison that finds the head lost completes that descriptor in the next slot, and F's next "
                 "comparison runs in that slot",
                 "The comparison that finds a match or no descriptor is F's last",
                 "A frame is bound in the slot of its first step, which comes after its last comparison",
                 "or the frame start of a frame whose last comparison acts in slot c or later",
                 "for a frame with no descriptor, no earlier than the slot after its frame start's last comparison",
                 "A beat that also holds LLRs of a kept frame is placed, for NO_DESC, where the rule would discard "
                 "its dropped half if that half were a beat of its own",
                 "a beat whose discard the rule places in cycles r - W to r - 1 therefore counts once or not at all, "
                 "and every beat whose discard it places before r - W counts exactly once",
                 "An encoder soft reset keeps a record that completes in the cycle in which ENC_SRST first reads 1 "
                 "or earlier",
                 "the tag is not 1 to 32767 ahead, modulo 2^16, of the tag of the previous accepted decoder "
                 "descriptor",
                 "An aborted record keeps the tag of its descriptor"):
        if rule not in flat:
            raise SystemExit(f"{path}: the rule \"{rule}\" is missing")
    return timing


CONSTS, CFGS = read_package()
SPEC_TIMING = read_spec_timing()
D_RX = SPEC_TIMING["D_RX"]
L_HEAD = SPEC_TIMING["L_HEAD"]
P_PROC = SPEC_TIMING["P_PROC"]
L_TAIL = SPEC_TIMING["L_TAIL"]
D_OUT = SPEC_TIMING["D_OUT"]
LAT_ENC = SPEC_TIMING["LAT_ENC"]
ALLOW = SPEC_TIMING["P"]
HEAD = D_RX - ALLOW         # slot to head entry
READY_AHEAD = 1  # cycles before an info handshake that a coded stall still affects
OPEN_AFTER = SPEC_TIMING["OPEN_AFTER"]  # a pushed descriptor takes part in comparisons this many slots on
COUNT_WINDOW = SPEC_TIMING["W"]  # NO_DESC and OVERRUN may count this many cycles after the rule's discard
TAKE_QUEUE = SPEC_TIMING["TAKE_QUEUE"]  # a take reaches the descriptor queue this many cycles after its slot
LOST_DONE = SPEC_TIMING["LOST_DONE"]  # a lost record completes this many cycles after the slot of its take
TAKE_CANCEL = SPEC_TIMING["TAKE_CANCEL"]  # a soft reset starting up to this many cycles after a take cancels it
TAIL_W = CONSTS["TAIL_W"]
WAIT_CLOSE = (1 << CONSTS["WAIT_W"]) - 1  # marks a closing beat
WAIT_MAX = WAIT_CLOSE - 1  # a data beat's wait saturates here


@dataclass(frozen=True)
class Config:
    lanes: int = 32
    num_proc: int = 12
    m_max: int = 128
    t_max: int = 64
    n_pre_banks: int = 12
    enc_desc_depth: int = 8
    dec_desc_depth: int = 8
    cmpl_depth: int = 16
    llr_buf_depth: int = 16
    out_fifo_depth: int = 64

    @classmethod
    def default(cls, **changes):
        base = cls(**CFGS["PFC_CFG_DEFAULT"])
        return replace(base, **changes)

    @classmethod
    def parse(cls, text):
        lanes, num_proc, m_max, t_max = (int(x) for x in text.split(","))
        return cls.default(lanes=lanes, num_proc=num_proc, m_max=m_max, t_max=t_max)

    @property
    def lane_mask(self):
        return (1 << self.lanes) - 1

    @property
    def dec_latency(self):
        return L_HEAD + self.num_proc * (self.m_max + P_PROC) + L_TAIL

    @property
    def lat_dec_port(self):
        return D_RX + self.dec_latency + D_OUT

    @property
    def build0(self):
        return self.lanes | self.num_proc << 8 | self.m_max << 16 | self.t_max << 24

    @property
    def build1(self):
        return self.n_pre_banks | self.enc_desc_depth << 8 | self.dec_desc_depth << 16 | self.cmpl_depth << 24

    @property
    def delay_w(self):
        return max(1, (self.m_max - 1).bit_length())

    @property
    def m_w(self):
        return self.m_max.bit_length()

    @property
    def t_w(self):
        return self.t_max.bit_length()


# CODE SLOT IMAGE
def slot_word_mask(cfg, index):
    """Stored bits of a table word, or None for a reserved index."""
    delay = (1 << cfg.delay_w) - 1
    if index == 0x000:
        return ((1 << cfg.m_w) - 1) | (((1 << cfg.t_w) - 1) << 8)
    if index == 0x001:
        return 0xFFFF
    if 0x100 <= index < 0x100 + 4 * cfg.t_max:
        sub = (index - 0x100) & 3
        if sub in (0, 1):
            return delay | delay << 8 | delay << 16 | delay << 24
        if sub == 2:
            return (1 << TAIL_W) - 1
        return None
    if 0x400 <= index < 0x400 + 4 * cfg.t_max:
        w = (index - 0x400) & 3
        if w < max(1, cfg.m_max // 32):
            return (1 << min(32, cfg.m_max)) - 1
        return None
    if 0x800 <= index < 0x800 + 8 * cfg.t_max:
        return 0x7F7FFF
    return None


def read_slot_hex(path):
    words = {}
    for line in open(path):
        line = line.split("#")[0].split()
        if len(line) >= 2:
            words[int(line[0], 16)] = int(line[1], 16)
    return words


@dataclass
class Code:
    m: int
    t: int
    delays: list   # [phase][a, b1, b2, b3]
    fwd: list      # [phase of bit][fa, fb1, fb2, fb3]
    tail: list
    tmask: list    # [phase] int of m_max bits
    punct: list    # [rate] 4-bit pattern
    bankmap: list  # [phase][k] (bank, base, log2w, q)

    @classmethod
    def from_words(cls, words, cfg):
        def word(index):
            mask = slot_word_mask(cfg, index) or 0
            return words.get(index, 0) & mask

        m = word(0) & 0xFF
        t = (word(0) >> 8) & 0x7F
        punct = [(word(1) >> (4 * r)) & 0xF for r in range(4)]
        delays, fwd, tail, tmask, bankmap = [], [], [], [], []
        for phi in range(max(t, 1)):
            d = word(0x100 + 4 * phi)
            f = word(0x101 + 4 * phi)
            delays.append([(d >> (8 * i)) & 0xFF for i in range(4)])
            fwd.append([(f >> (8 * i)) & 0xFF for i in range(4)])
            tail.append(word(0x102 + 4 * phi))
            mask = 0
            for w in range(max(1, cfg.m_max // 32)):
                mask |= word(0x400 + 4 * phi + w) << (32 * w)
            tmask.append(mask & ((1 << cfg.m_max) - 1))
            row = []
            for k in range(8):
                e = word(0x800 + 8 * phi + k)
                row.append((e & 0xF, (e >> 4) & 0xFF, (e >> 12) & 0x7, (e >> 16) & 0x7F))
            bankmap.append(row)
        return cls(m, t, delays, fwd, tail, tmask, punct, bankmap)

    def v_sent(self, rate, index_in_frame):
        return (self.punct[rate] >> (index_in_frame % RATE_PERIOD[rate])) & 1

    def bank_conflict(self, phase):
        banks = [entry[0] for entry in self.bankmap[phase]]
        return len(set(banks)) != len(banks)


# ENCODER CORE
class EncoderState:
    """Transposed encoder of all lanes; f is one int holding m_max words of `lanes` bits."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.width = cfg.lanes
        self.f = 0

    def clear(self):
        self.f = 0

    def _fold(self, x):
        words = self.cfg.m_max
        while words > 1:
            words //= 2
            shift = words * self.width
            x = (x >> shift) ^ (x & ((1 << shift) - 1))
        return x

    def expand(self, mask):
        lane_ones = self.cfg.lane_mask
        out = 0
        k = 0
        while mask:
            if mask & 1:
                out |= lane_ones << (k * self.width)
            mask >>= 1
            k += 1
        return out

    def tail_bit(self, expanded_mask):
        return self._fold(self.f & expanded_mask)

    def step(self, code, phase, u):
        width = self.width
        v = self.f & self.cfg.lane_mask
        f = self.f >> width
        fwd = code.fwd[phase]
        for i in (1, 2, 3):
            f ^= u << ((fwd[i] - 1) * width)
        f ^= v << ((fwd[0] - 1) * width)
        f ^= v << ((code.m - 1) * width)
        self.f = f
        return v


def lanes_to_words(bits):
    """(n, lanes) 0/1 array to a list of lane words."""
    bits = np.asarray(bits, dtype=np.uint64)
    weights = np.left_shift(np.uint64(1), np.arange(bits.shape[1], dtype=np.uint64))
    return [int(x) for x in (bits * weights).sum(axis=1)]


def words_to_lanes(words, lanes):
    words = np.asarray(words, dtype=np.uint64)
    return ((words[:, None] >> np.arange(lanes, dtype=np.uint64)[None, :]) & np.uint64(1)).astype(np.uint8)


def encode(code, u_bits, terminated=True, cfg=None, start_phase=0, state=None):
    """Encode one chain of information steps.

    u_bits is (n, lanes) of 0/1. Returns (u, v, term_fail), u and v (n + tau, lanes),
    tail steps included when terminated.
    """
    u_bits = np.asarray(u_bits)
    lanes = u_bits.shape[1]
    if cfg is None:
        m_max = 1 << max(4, (code.m - 1).bit_length())
        cfg = Config.default(lanes=lanes, m_max=m_max, t_max=min(64, m_max // 2))
    enc = state or EncoderState(cfg)
    u_words = lanes_to_words(u_bits)
    out_u, out_v = [], []
    phase = start_phase
    for u in u_words:
        out_u.append(u)
        out_v.append(enc.step(code, phase, u))
        phase = (phase + 1) % code.t
    term_fail = False
    if terminated:
        for _ in range(code.tail[phase]):
            u = enc.tail_bit(enc.expand(code.tmask[phase]))
            out_u.append(u)
            out_v.append(enc.step(code, phase, u))
            phase = (phase + 1) % code.t
        term_fail = enc.f != 0
    return words_to_lanes(out_u, lanes), words_to_lanes(out_v, lanes), term_fail


# DECODER CORE
def _min_sum(inputs, offset, fixed):
    """Offset min-sum over six edges; inputs (6, n, lanes)."""
    mag = np.abs(inputs)
    neg = inputs < 0
    parity = np.logical_xor.reduce(neg, axis=0)
    first = np.argmin(mag, axis=0)
    min1 = np.take_along_axis(mag, first[None], axis=0)[0]
    rest = mag.copy()
    np.put_along_axis(rest, first[None], np.inf if not fixed else MSG_MAX + 1, axis=0)
    min2 = rest.min(axis=0)
    edges = np.arange(6).reshape(6, 1, 1)
    out = np.where(edges == first[None], min2[None], min1[None]) - offset
    out = np.maximum(out, 0)
    return np.where(parity[None] ^ neg, -out, out)


def decode_fixed(code, llr_u, llr_v, num_proc, offset, slots=None, since=None, erase=None, m_max=None,
                 fixed=True, posterior=False, phases=None):
    """Decode one chain, positions t = 0..n-1 counted from the chain start.

    llr_u and llr_v are (n, lanes) channel LLRs (0 at punctured v). slots gives the step slots
    (consecutive by default), since, erase and phases the per-step context. Returns the hard decisions
    (hard_u, hard_v) of the last processor, and the posteriors when asked. With fixed=False the
    same schedule runs in floating point, with no saturation, for the accuracy study.
    """
    llr_u = np.asarray(llr_u)
    llr_v = np.asarray(llr_v)
    n, lanes = llr_u.shape
    if m_max is None:
        m_max = max(16, 1 << (code.m - 1).bit_length())
    positions = np.arange(n)
    slots = positions if slots is None else np.asarray(slots)
    since = np.minimum(positions, m_max) if since is None else np.asarray(since)
    erase = np.zeros(n, bool) if erase is None else np.asarray(erase, bool)
    dtype = np.int32 if fixed else np.float64
    lam_u = llr_u.astype(dtype)
    lam_v = llr_v.astype(dtype)
    limit = MSG_MAX if fixed else np.inf
    masked_value = np.where(erase, 0, MSG_MAX if fixed else 1e9).astype(dtype)[:, None]

    # edge geometry of every check: D0, DM, DA, U1, U2, U3
    phase = positions % code.t if phases is None else np.asarray(phases)
    table = np.array(code.delays[:code.t])
    delay = np.stack([np.zeros(n, int), np.full(n, code.m), table[phase, 0], table[phase, 1],
                      table[phase, 2], table[phase, 3]])
    target = positions[None] - delay
    masked = delay > since[None]
    safe = np.clip(target, 0, n - 1)
    deliver = ~masked & (target >= 0)
    deliver &= (slots[None] - slots[safe]) <= m_max

    v2c_v = [lam_v.copy() for _ in range(3)]
    v2c_u = [lam_u.copy() for _ in range(3)]
    hard_u = (lam_u < 0).astype(np.uint8)
    hard_v = (lam_v < 0).astype(np.uint8)
    post_u, post_v = lam_u, lam_v
    for _ in range(num_proc):
        sources = [v2c_v[0], v2c_v[1], v2c_v[2], v2c_u[0], v2c_u[1], v2c_u[2]]
        inputs = np.stack([sources[e][safe[e]] for e in range(6)]).astype(np.float64 if not fixed else np.int32)
        inputs = np.where(masked[:, :, None], masked_value[None], inputs)
        c2v = _min_sum(inputs, offset, fixed).astype(dtype)
        c_v = [np.zeros((n, lanes), dtype) for _ in range(3)]
        c_u = [np.zeros((n, lanes), dtype) for _ in range(3)]
        for e, slot in enumerate([c_v[0], c_v[1], c_v[2], c_u[0], c_u[1], c_u[2]]):
            ok = deliver[e]
            slot[target[e][ok]] = c2v[e][ok]
        post_v = lam_v + c_v[0] + c_v[1] + c_v[2]
        post_u = lam_u + c_u[0] + c_u[1] + c_u[2]
        v2c_v = [np.clip(post_v - c_v[i], -limit, limit) for i in range(3)]
        v2c_u = [np.clip(post_u - c_u[i], -limit, limit) for i in range(3)]
        hard_u = (post_u < 0).astype(np.uint8)
        hard_v = (post_v < 0).astype(np.uint8)
    if posterior:
        return hard_u, hard_v, post_u, post_v
    return hard_u, hard_v


# FRAMES AND RECORDS
@dataclass
class Descriptor:
    path: int
    length: int
    slot: int
    rate: int
    term: int
    tag: int
    code: Code
    fresh: bool
    push_cycle: int  # edge at which the push executes
    active: int = 0
    offset: int = 0
    index: int = 0


@dataclass
class Record:
    desc: Descriptor
    status: int = 0
    steps: int = 0
    corrected: int = 0
    unsat: int = 0
    done_cycle: int = None
    popped: bool = False
    found: tuple = None        # (cycle, counter) of a short or long input not yet logged
    excess_done: bool = False  # the excess beats of a long input have all been taken

    def words(self):
        word0 = (status_word(self.status) & 0xFFF) | self.desc.tag << 16
        return [word0, self.steps & 0xFFFFFFFF, self.corrected & 0xFFFFFFFF, self.unsat & 0xFFFFFFFF]


def decode_push(data):
    return {"slot": data & 1, "rate": (data >> 1) & 3, "term": (data >> 3) & 1, "tag": (data >> 16) & 0xFFFF}


class ModelError(Exception):
    pass


# ENCODER PATH
@dataclass
class Half:
    data: int
    sof: int = 0
    eof: int = 0
    mrk: int = 0
    tag: int = 0
    record: Record = None
    info_cycle: int = None
    step: int = 0
    first: bool = False  # information half of its step


@dataclass(eq=False)
class CodeStep:
    record: Record
    index: int
    u: int
    v: int
    tail: int
    marker: int
    last: int = 0

    @property
    def flags(self):
        """Probe flags: fresh, first, last, tail, term, marker (fresh highest)."""
        desc = self.record.desc
        first = int(self.index == 0)
        return (int(desc.fresh) & first) << 5 | first << 4 | self.last << 3 | self.tail << 2 | desc.term << 1 | self.marker


class EncoderPath:
    def __init__(self, cfg):
        self.cfg = cfg
        self.state = EncoderState(cfg)
        self.records = []
        self.hard_reset(0)

    def hard_reset(self, cycle):
        self.records = []
        self.queue = []
        self.current = None
        self.halves = []
        self.dropping = False
        self.mid_frame = False
        self.in_reset = False
        self.phase = 0
        self.events = []
        self.info_log = []
        self.nondata = 0
        self.irregular = True
        self.steps = []  # unpunctured steps not yet seen at the probe
        self.completing = []  # records whose completion cycle a soft reset can still overtake
        self.cut_cycle = cycle
        self.soft_cuts = []  # cycle of every soft reset since the hard reset

    def push(self, desc):
        record = Record(desc, status=ST_TERMINATED if desc.term else 0)
        self.records.append(record)
        self.queue.append(record)
        return record

    def pending(self):
        return [r for r in self.records if r.done_cycle is None]

    def head_record(self):
        return next((r for r in self.records if not r.popped), None)

    def open_chain(self, cycle):
        """(slot, close cycle) of the chain last opened by `cycle`, close None while it is still open. A push
        counts when it executed at an edge before `cycle`."""
        accepted = [r for r in self.records if r.desc.push_cycle < cycle]
        start = max((i for i, r in enumerate(accepted) if r.desc.fresh), default=None)
        if start is None:
            return None
        for record in accepted[start:]:
            if record.desc.term or record.status & ST_ABORTED:
                return (record.desc.slot, record.done_cycle)
        # A soft reset ends the chain even when every frame of it completed before the reset, because the
        # next frame on the path starts fresh.
        cut = next((c for c in self.soft_cuts if c > accepted[start].desc.push_cycle), None)
        return (accepted[start].desc.slot, cut)

    def maybe_full(self, cycle, depth):
        if len(self.pending()) < depth:
            return False
        return True if len(self.queue) >= depth else None

    def _log_found(self, record, latest):
        """ENC_SHORT or ENC_LONG, counted between the beat that reveals it and the end of the frame's data
        and excess beats, or not at all when a soft reset cuts the frame first."""
        found, counter = record.found
        record.found = None
        self.events.append((found, counter, 1, latest))

    def settle(self):
        """At the end of a run, a short or long input whose frame never ended may or may not have counted."""
        self.release(float("inf"))
        for record in self.records:
            if record.found:
                self._log_found(record, float("inf"))

    def release(self, limit):
        """Count the completions up to cycle `limit`, which no later soft reset can abort."""
        for record in [r for r in self.completing if r.done_cycle <= limit]:
            self.completing.remove(record)
            self.events.append((record.done_cycle, CNT_ENC_FRAMES, 1))

    def soft_reset(self, cycle):
        # A record that completes in the reset's first cycle is kept, a later one aborted.
        self.release(cycle)
        for record in self.completing:
            record.done_cycle = None
        self.completing = []
        for record in self.records:
            if record.found:
                self._log_found(record, float("inf"))
            if record.done_cycle is None:
                record.status = ST_ABORTED | (record.status & ST_TERMINATED)
                record.steps = 0
                record.done_cycle = cycle
                self.events.append((cycle, CNT_ENC_FRAMES, 1))
        self.dropping = self.mid_frame
        self.mid_frame = False
        self.queue = []
        self.current = None
        self.halves = []
        self.steps = []
        self.cut_cycle = cycle
        self.soft_cuts.append(cycle)
        self.irregular = True

    # steps
    def _emit(self, frame, u, marker, info_cycle, tail=False):
        record = frame["record"]
        desc = record.desc
        index = frame["steps"]
        first = index == 0
        v = self.state.step(desc.code, self.phase, u)
        if info_cycle is None:
            self.nondata += 1
        halves = [Half(u, sof=int(first), mrk=int(marker), tag=desc.tag if first else 0,
                       record=record, info_cycle=info_cycle, step=index, first=True)]
        if desc.code.v_sent(desc.rate, index):
            halves.append(Half(v, record=record, info_cycle=info_cycle, step=index))
        self.halves.extend(halves)
        self.steps.append(CodeStep(record, index, u, v, int(tail), int(marker)))
        self.phase = (self.phase + 1) % desc.code.t
        frame["steps"] += 1
        return halves

    def _start(self, cycle):
        if not self.queue:
            raise ModelError("information beat taken with no open encoder descriptor")
        record = self.queue.pop(0)
        if record.desc.fresh:
            self.state.clear()
            self.phase = 0
        self.current = {"record": record, "steps": 0, "data": 0, "excess": False}

    def _finish_data(self, cycle):
        frame = self.current
        record = frame["record"]
        desc = record.desc
        while frame["data"] < desc.length:
            frame["data"] += 1
            self._emit(frame, 0, 0, None)
        last = []
        if desc.term:
            tau = desc.code.tail[self.phase]
            expanded = {}
            for _ in range(tau):
                mask = desc.code.tmask[self.phase]
                if mask not in expanded:
                    expanded[mask] = self.state.expand(mask)
                u = self.state.tail_bit(expanded[mask])
                last = self._emit(frame, u, 0, None, tail=True)
            if self.state.f != 0:
                record.status |= ST_TERM_FAIL
        if frame["steps"] == 0:
            raise ModelError("frame with no steps")
        self.halves[-1].eof = 1
        self.steps[-1].last = 1
        record.steps = frame["steps"]

    def info(self, cycle, data, user, last):
        entry = {"cycle": cycle, "nondata": self.nondata, "irregular": self.irregular, "push": None}
        self.info_log.append(entry)
        self.nondata = 0
        self.irregular = False
        if self.dropping:
            self.dropping = not last
            entry["irregular"] = self.irregular = True
            return
        if self.current is None:
            self._start(cycle)
        frame = self.current
        record = frame["record"]
        entry["push"] = record.desc.push_cycle
        if frame["excess"]:
            entry["irregular"] = self.irregular = True
            if last:
                self.current = None
                self.mid_frame = False
                record.excess_done = True
                if record.done_cycle is not None:
                    self._log_found(record, cycle)
            return
        frame["data"] += 1
        self._emit(frame, data & self.cfg.lane_mask, user & 1, cycle)
        self.mid_frame = not last
        if last or frame["data"] == record.desc.length:
            if last and frame["data"] < record.desc.length:
                record.status |= ST_SHORT
                record.found = (cycle, CNT_ENC_SHORT)
            if not last:
                record.status |= ST_LONG
                record.found = (cycle, CNT_ENC_LONG)
                frame["excess"] = True
                self.irregular = True
            self._finish_data(cycle)
            if last:
                self.current = None

    def half_taken(self, cycle, half, second=False):
        """A coded half taken at edge `cycle`; `second` for the second frame that the beat ends."""
        if half.eof:
            record = half.record
            record.done_cycle = cycle + 1 + int(second)
            self.completing.append(record)
            if record.found and (record.found[1] == CNT_ENC_SHORT or record.excess_done):
                self._log_found(record, cycle)
            if record.status & ST_TERM_FAIL:
                self.events.append((cycle, CNT_TERM_FAIL, 1))


# REGISTERS
class EventLog:
    """Counter or flag history, by the cycle from which each event or clear shows."""

    def __init__(self):
        self.events = []
        self.clears = []

    def add(self, first, amount=1, last=None):
        """An event that shows from cycle `first`, or from some cycle up to `last` where its cycle is open."""
        self.events.append((first, amount, first if last is None else last))

    def clear(self, cycle):
        self.clears.append(cycle)

    def window(self, shown):
        """Possible values in cycle `shown`: (low, high). An event in the cycle of a clear counts after it."""
        base = max((c for c in self.clears if c <= shown), default=None)
        low = sum(a for first, a, final in self.events if (base is None or first >= base) and final <= shown)
        high = sum(a for first, a, final in self.events if (base is None or final >= base) and first <= shown)
        return low, high


class Registers:
    def __init__(self, cfg, paths):
        self.cfg = cfg
        self.paths = paths  # [encoder, decoder]
        self.epochs = []    # (first cycle, counters, irq) per hard reset
        self.completions = {}  # ENC_FRAMES and DEC_FRAMES events per epoch, counted by count_frames
        self.held = []         # [first, last + 1] cycles of every rst_n pulse
        self.full_pushes = []  # (cycle, queued, taken, accepted) of decoder pushes that met a queue near full
        self.reset(0)

    def reset(self, cycle):
        cfg = self.cfg
        self.slot_words = [{}, {}]
        self.slot_valid = [0, 0]
        self.slot_gen = [0, 0]
        self.slot_code = [None, None]
        self.counters = [EventLog() for _ in range(NUM_CNT)]
        self.irq = [EventLog() for _ in range(IRQ_W)]
        self.epochs.append((cycle, self.counters, self.irq))
        self.irq_enable = 0
        self.ctrl = 0
        self.active = cfg.num_proc
        self.offset = 1
        self.desc_len = [0, 0]
        self.tbl_addr = 0
        self.last_term = [1, 1]  # previous accepted descriptor per path was terminated
        self.last_slot = [0, 0]
        self.last_desc = [None, None]
        self.last_tag = None     # tag of the last accepted decoder descriptor since a reset of the path
        self.reserved = [0, 0]   # completion entries reserved and not popped

    def event(self, cycle, counter, amount=1, latest=None):
        """An event of `cycle`, or of some cycle up to `latest`."""
        self.event_in(self.counters, self.irq, cycle, counter, amount, latest)

    def event_at(self, cycle, counter, amount=1, latest=None):
        """Event found after the run, logged in the counters that were live at `cycle`."""
        # The last epoch wins a tie, because the reset at cycle 0 opens a second epoch at the same cycle.
        start, counters, irq = next((e for e in reversed(self.epochs) if e[0] <= cycle), self.epochs[0])
        self.event_in(counters, irq, cycle, counter, amount, latest)

    def hold(self, cycle):
        """rst_n low from `cycle`: a reset of every register, and no event counts until the release."""
        self.reset(cycle)
        self.held.append([cycle, float("inf")])

    def release(self, cycle):
        if self.held:
            self.held[-1][1] = cycle

    def event_in(self, counters, irq, cycle, counter, amount, latest):
        # An event of cycle c is in its counter and IRQ_STATUS bit from cycle c + 1, and rst_n drops it.
        if any(start <= cycle < end for start, end in self.held):
            return
        latest = cycle if latest is None else latest
        if counter in (CNT_ENC_FRAMES, CNT_DEC_FRAMES):
            self.completions.setdefault((id(counters), counter), (counters, irq, counter, []))[3].append(cycle)
            return
        if counter in UNPINNED_COUNTERS:
            first, last = cycle - UNPINNED_BEFORE, latest + UNPINNED_AFTER
        else:
            first, last = cycle + 1, latest + 1
        counters[counter].add(first, amount, last)
        if counter < IRQ_W:
            irq[counter].add(first, 1, last)

    def count_frames(self):
        """ENC_FRAMES and DEC_FRAMES count one record per cycle in completion order, each record in the first
        cycle after its completion that no earlier record of its path has taken."""
        for counters, irq, counter, completions in self.completions.values():
            taken = -1
            for done in sorted(completions):
                taken = max(done + 1, taken + 1)
                counters[counter].add(taken + 1)
                irq[counter].add(taken + 1)
        self.completions = {}

    # slot lock
    @staticmethod
    def holds_slot(record, shown):
        """Whether an accepted record still holds its slot in cycle `shown`. A record that completes in cycle c
        frees its slot from c + 1."""
        return record.done_cycle is None or record.done_cycle >= shown

    def slot_busy(self, slot, cycle):
        """The lock that a write or TBL_STATUS read in `cycle` finds, as it is in the cycle before.

        A chain that is still open holds its slot between frames. Once its terminated frame is accepted, that
        frame's record holds it.
        """
        shown = cycle - 1
        for path in self.paths:
            if any(self.holds_slot(record, shown) for record in path.records
                   if record.desc.slot == slot and record.desc.push_cycle < shown):
                return True
            chain = path.open_chain(shown)
            if chain is not None and chain[0] == slot and chain[1] is None:
                return True
        return False

    def write(self, cycle, addr, data):
        """Apply a write that executes at edge cycle - 1, so that `cycle` is the first cycle that sees it; returns
        the expected response or None when either is possible."""
        cfg = self.cfg
        if addr == CTRL:
            old = self.ctrl
            self.ctrl = data & 3
            for bit, path in ((0, self.paths[0]), (1, self.paths[1])):
                if (self.ctrl >> bit) & 1 and not (old >> bit) & 1:
                    path.soft_reset(cycle)
                    path.in_reset = True
                    self.last_term[bit] = 1
                    if bit:
                        self.last_tag = None
                if not (self.ctrl >> bit) & 1:
                    path.in_reset = False
            return OKAY
        if addr == DEC_CFG:
            active = data & 0xFF
            if active == 0 or active > cfg.num_proc:
                return SLVERR
            self.active = active
            self.offset = (data >> 8) & 0x1F
            return OKAY
        if addr == IRQ_STATUS:
            for bit in range(IRQ_W):
                if (data >> bit) & 1:
                    self.irq[bit].clear(cycle)
            return OKAY
        if addr == IRQ_ENABLE:
            self.irq_enable = data & ((1 << IRQ_W) - 1)
            return OKAY
        if COUNTERS <= addr < COUNTERS + 4 * NUM_CNT:
            self.counters[(addr - COUNTERS) // 4].clear(cycle)
            return OKAY
        if addr in (ENC_DESC_LEN, DEC_DESC_LEN):
            self.desc_len[addr == DEC_DESC_LEN] = data & 0xFFFFFF
            return OKAY
        if addr in (ENC_DESC_PUSH, DEC_DESC_PUSH):
            return self.push(cycle, int(addr == DEC_DESC_PUSH), data)
        if addr in (ENC_CMPL_POP, DEC_CMPL_POP):
            return self.pop(cycle, int(addr == DEC_CMPL_POP))
        if addr == TBL_ADDR:
            self.tbl_addr = data & 0x1FFFF
            return OKAY
        if addr == TBL_DATA:
            slot = (self.tbl_addr >> 16) & 1
            index = self.tbl_addr & 0xFFFF
            self.tbl_addr = (self.tbl_addr & 0x10000) | ((index + 1) & 0xFFFF)
            if slot_word_mask(cfg, index) is None:
                self.event(cycle - 1, CNT_SLOT_LOCKED)
                return SLVERR
            return self.table_change(cycle, slot, lambda: self.table_store(slot, index, data))
        if addr == TBL_COMMIT:
            slot = data & 1
            return self.table_change(cycle, slot, lambda: self.table_commit(slot))
        return SLVERR

    def table_store(self, slot, index, data):
        self.slot_words[slot][index] = data & slot_word_mask(self.cfg, index)
        self.slot_valid[slot] = 0

    def table_commit(self, slot):
        self.slot_valid[slot] = 1
        self.slot_gen[slot] = (self.slot_gen[slot] + 1) & 0xFF
        self.slot_code[slot] = Code.from_words(self.slot_words[slot], self.cfg)

    def table_change(self, cycle, slot, action):
        if self.slot_busy(slot, cycle):
            self.event(cycle - 1, CNT_SLOT_LOCKED)
            return SLVERR
        action()
        return OKAY

    def push(self, cycle, path_index, data):
        cfg = self.cfg
        fields = decode_push(data)
        path = self.paths[path_index]
        length = self.desc_len[path_index]
        depth = cfg.dec_desc_depth if path_index else cfg.enc_desc_depth
        refuse = (path.in_reset or length == 0 or not self.slot_valid[fields["slot"]]
                  or (not self.last_term[path_index] and self.last_slot[path_index] != fields["slot"])
                  or self.reserved[path_index] >= cfg.cmpl_depth
                  or (path_index == 1 and self.last_tag is not None
                      and not 1 <= (fields["tag"] - self.last_tag) & 0xFFFF <= 0x7FFF))
        maybe_full = path.maybe_full(cycle, depth)

        def accept():
            fresh = bool(self.last_term[path_index])
            active, offset = self.active, self.offset
            if not fresh and self.last_desc[path_index] is not None:
                active, offset = self.last_desc[path_index].active, self.last_desc[path_index].offset
            desc = Descriptor(path_index, length, fields["slot"], fields["rate"], fields["term"], fields["tag"],
                              self.slot_code[fields["slot"]], fresh, cycle - 1, active, offset)
            path.push(desc)
            self.last_desc[path_index] = desc
            self.last_term[path_index] = fields["term"]
            self.last_slot[path_index] = fields["slot"]
            self.reserved[path_index] += 1
            if path_index:
                self.last_tag = fields["tag"]

        def refuse_action():
            self.event(cycle - 1, CNT_DESC_REFUSED)

        if refuse or maybe_full is True:
            refuse_action()
            return SLVERR
        if maybe_full is None and path_index:
            # The count the push finds is known once the slots of the takes before it are, so the run's end
            # checks the response.
            def outcome(accepted, action, queued=len(path.queue), taken=list(path.taken)):
                self.full_pushes.append((cycle, queued, taken, accepted))
                action()
            return ("either", lambda: outcome(True, accept), lambda: outcome(False, refuse_action))
        if maybe_full is None:
            return ("either", accept, refuse_action)
        accept()
        return OKAY

    def pop(self, cycle, path_index):
        # A pop finds the queue as it is in the cycle that ends at the edge at which it executes, and a record
        # that completes in cycle c is there from c + 1.
        head = self.paths[path_index].head_record()
        if head is None or head.done_cycle is None or head.done_cycle > cycle - 2:
            return SLVERR
        head.popped = True
        self.reserved[path_index] -= 1
        return OKAY

    def tbl_read(self):
        slot = (self.tbl_addr >> 16) & 1
        index = self.tbl_addr & 0xFFFF
        self.tbl_addr = (self.tbl_addr & 0x10000) | ((index + 1) & 0xFFFF)
        mask = slot_word_mask(self.cfg, index)
        if mask is None:
            return 0, None
        return self.slot_words[slot].get(index, 0) & mask, OKAY


# DECODER PATH
def unpack_llrs(tdata, count):
    """The first `count` 6-bit LLRs of a beat, sign-extended, -32 saturated to -31."""
    tdata = int(tdata) & ((1 << (6 * count)) - 1)  # half 1 of a partial beat is not valid
    raw = np.frombuffer(tdata.to_bytes(6 * count // 8 + 1, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[:6 * count].reshape(count, 6).astype(np.int32)
    values = bits @ (1 << np.arange(6, dtype=np.int32))
    values = np.where(values >= 32, values - 64, values)
    return np.maximum(values, -LLR_MAX)


def pack_bits(bits):
    return int(np.sum(np.asarray(bits, dtype=object) << np.arange(len(bits), dtype=object))) if len(bits) else 0


def unpack_packed_user(user):
    return {"partial": user & 1, "sof": [(user >> 1) & 1, (user >> 2) & 1], "eof": [(user >> 3) & 1, (user >> 4) & 1],
            "mrk": [(user >> 5) & 1, (user >> 6) & 1], "tag": [(user >> 7) & 0xFFFF, (user >> 23) & 0xFFFF]}


@dataclass(eq=False)
class DecStep:
    frame: object
    index: int        # step within its frame, tail included
    phase: int
    marker: int
    llr_u: np.ndarray
    v_sent: bool
    llr_v: np.ndarray = None
    arrival: int = None
    nominal: int = None
    slot: int = None  # None while incomplete, -1 when discarded
    hold: int = None  # slot of a frame with no complete step, for the buffer rule
    segment: object = None
    hard_u: np.ndarray = None
    hard_v: np.ndarray = None

    @property
    def data(self):
        return self.index < self.frame.desc.length

    @property
    def reference(self):
        """Cycle from which decoded out measures the step's delay."""
        return self.nominal - ALLOW

    def holds(self, cycle):
        """The step keeps its beats in the LLR buffer in `cycle`."""
        if self.slot is None:
            return True
        if self.slot < 0:
            return self.hold is not None and self.hold >= cycle
        return self.slot >= cycle

    @property
    def held_through(self):
        """Last cycle in which the step keeps its beats, None while it is incomplete."""
        if self.slot is None:
            return None
        if self.slot < 0:
            return -1 if self.hold is None else self.hold
        return self.slot


@dataclass(eq=False)
class Hold:
    """A frame start keeps its beat in the buffer through the slot in which its last comparison acts."""
    slot: int = None  # last cycle held, None while the comparisons run

    def holds(self, cycle):
        return self.slot is None or self.slot >= cycle

    @property
    def held_through(self):
        return self.slot


@dataclass(eq=False)
class LlrBeat:
    cycle: int
    user: dict
    values: np.ndarray
    count: int
    half: int = 0           # next half to decide
    started: bool = False   # the overrun decision is made
    discarded: bool = False
    dropped: bool = False
    carried: list = field(default_factory=list)  # steps and comparison holds of the beat
    ahead: list = None      # what the beat holds up to its last dropped half


@dataclass(eq=False)
class DecSegment:
    """Steps received back to back inside one chain; a break starts a new segment."""
    code: Code
    active: int
    offset: int
    erase: bool
    steps: list = field(default_factory=list)


@dataclass(eq=False)
class DecFrame:
    record: Record
    desc: Descriptor
    phase: int        # phase of the first step
    expected: int     # information and tail steps
    epoch: int
    floor: int = None        # earliest slot of the first step, after lost comparisons
    steps: list = field(default_factory=list)
    pending: DecStep = None
    end_cycle: int = None
    short: bool = False
    long: bool = False
    overflow: bool = False
    overflow_step: DecStep = None  # first data step the full output FIFO dropped
    err_last: bool = False   # the last data beat carries TLAST and err
    close_slot: int = None   # slot of a late close notice
    close_rides: bool = False     # the notice rides on the next frame's first step
    close_absorbed: bool = False  # the riding notice meets the last data step at the output
    empty_slot: int = None   # slot taken by a frame with no complete step


class DecoderPath:
    def __init__(self, cfg):
        self.cfg = cfg
        self.frames = []   # bound frames of the whole run, every epoch
        self.cuts = []     # (cycle, hard) of every reset
        self.beats = []    # decoded beats seen in the trace
        self.records_seen = []
        self.expected = []
        self.gaps = []     # first steps after every underrun gap
        self.nodesc = []   # (cycle, holders ahead) of every beat dropped for want of a descriptor
        self.overruns = []  # cycle of every beat dropped for a full buffer
        self.planned_cuts = []  # cycles of every reset in the trace
        self.known = -1    # last edge whose descriptor pushes have all been seen
        self._clear()
        self.rst_low = False

    # state
    def hard_reset(self, cycle):
        self._flush_inbox()
        self.cuts.append((cycle, True))
        self._clear()

    def _clear(self):
        self.records = []
        self.queue = []
        self.events = []
        self.in_reset = False
        self.rst_low = True
        self._flush()

    def _flush(self):
        self.frame = None
        self.state = "drop"    # drop: wait for sof, nodesc: count and wait for sof, excess: wait for eof
        self.chain = None
        self.last_slot = None
        self.last_nominal = None
        self.held = []         # (cycle, steps) of every beat that may be held, oldest first
        self.overrun_drop = False  # beats are discarded up to the next frame start after an overrun
        self.close = None      # frame whose late close notice waits for its slot
        self.desc_slot = None  # last slot in which the head interface took a descriptor
        self.compare = None    # comparisons of the frame start that waits for its slots
        self.inbox = []        # beats taken and not yet decided
        self.last_bind = -100
        self.taken = []        # (record, cycle, frame) of every descriptor taken off the queue

    def rst_release(self, cycle):
        self.rst_low = False

    def push(self, desc):
        record = Record(desc, status=ST_TERMINATED if desc.term else 0)
        self.records.append(record)
        self.records_seen.append(record)
        self.queue.append(record)
        return record

    def head_record(self):
        return next((r for r in self.records if not r.popped), None)

    def open_chain(self, cycle):
        return EncoderPath.open_chain(self, cycle)

    @property
    def soft_cuts(self):
        return [cut for cut, hard in self.cuts if not hard]

    def _taken_late(self, cycle, frame):
        """Last cycle in which a read may still count a descriptor taken at `cycle` as queued.

        A take reaches the queue TAKE_QUEUE cycles after its slot, the slot of the frame's first step for a
        bind. The queue shows it from the next cycle, which a read in the cycle after that returns.
        """
        margin = TAKE_QUEUE + 1
        if frame is None:
            return cycle + margin
        if frame.steps:
            return max(cycle, frame.steps[0].slot) + margin
        return float("inf") if frame.empty_slot is None else max(cycle, frame.empty_slot) + margin

    def lagging(self, cycle):
        """Descriptors already taken that the queue count may still show."""
        self.taken = [entry for entry in self.taken if self._taken_late(entry[1], entry[2]) >= cycle - 16]
        return sum(1 for _, taken, frame in self.taken if self._taken_late(taken, frame) >= cycle)

    def maybe_full(self, cycle, depth):
        if len(self.queue) >= depth:
            return None if self.last_bind >= cycle - 4 else True
        return None if len(self.queue) + self.lagging(cycle) >= depth else False

    def queued(self, count, taken, cycle):
        """Queued-descriptor count that a read or push in `cycle` finds, from the queue and takes traced by then
        and the slots known at the end of the run."""
        return count + sum(1 for _, slot, frame in taken if self._taken_late(slot, frame) >= cycle)

    def soft_reset(self, cycle):
        # Lost takes that this reset cancels were never marked lost. A record completes in the cycle after its
        # last FIFO write, and no write takes place in the reset, so one that would complete later is aborted.
        self._flush_inbox()
        for record in self.records:
            if record.status & ST_LOST:
                continue
            if record.done_cycle is None or record.done_cycle > cycle:
                record.status = ST_ABORTED | (record.status & ST_TERMINATED)
                record.steps = record.corrected = record.unsat = 0
                record.done_cycle = cycle
                self.events.append((cycle, CNT_DEC_FRAMES, 1))
        self.queue = []
        self.cuts.append((cycle, False))
        self._flush()

    def event(self, cycle, counter, amount=1):
        self.events.append((cycle, counter, amount))

    # chain context
    def _chain_for(self, desc):
        if desc.fresh or self.chain is None:
            self.chain = {"phase": 0, "segment": None, "broken": False}
        return self.chain

    def _advance(self, desc):
        """Phase of the descriptor's first step and its expected step count, tail included."""
        chain = self._chain_for(desc)
        code = desc.code
        phase = chain["phase"]
        expected = desc.length
        if desc.term:
            expected += code.tail[(phase + desc.length) % code.t]
        chain["phase"] = (phase + expected) % code.t
        return phase, expected

    def _break(self):
        if self.chain is not None:
            self.chain["segment"] = None
            self.chain["broken"] = True

    # slots
    def _next_slot(self, ready, floor=None):
        slot = ready if self.last_slot is None else max(ready, self.last_slot + 1)
        return slot if floor is None else max(slot, floor)

    def _settle_close(self, ready=None):
        """Place a waiting close notice; returns its slot when a first step ready in it carries it."""
        frame = self.close
        if frame is None:
            return None
        self.close = None
        self.last_slot = frame.close_slot
        if ready is not None and ready <= frame.close_slot:
            # A riding notice acts one write cycle ahead of its carrier, which is
            # the write cycle of a last data step in the slot just before.
            frame.close_rides = True
            frame.record.done_cycle = frame.close_slot + HEAD + self.cfg.dec_latency
            last = frame.steps[-1] if frame.steps else None
            if last is not None and last.data and last.slot == frame.close_slot - 1:
                frame.err_last = True
                frame.close_absorbed = True
            return frame.close_slot
        return None

    def _first_slot(self, ready, frame):
        """Slot of a frame's first step (or of a frame with no complete step), where it binds."""
        carried = self._settle_close(max(ready, frame.floor))
        slot = carried if carried is not None else self._next_slot(ready, frame.floor)
        self.desc_slot = slot
        return slot

    # binding
    def advance(self, known):
        """Decide the beats taken so far as far as the descriptor pushes up to edge `known` allow."""
        self.known = max(self.known, known)
        while self.inbox and self._decide(self.inbox[0]):
            self.inbox.pop(0)

    def _can_compare(self, slot, cycle):
        """The comparison of `slot` sees every push it can see, and it acts before the next reset."""
        cut = self._next_cut(cycle)
        return slot - OPEN_AFTER <= self.known and (cut is None or slot + 1 < cut)

    def _next_cut(self, cycle):
        return next((r for r in self.planned_cuts if r > cycle), None)

    def _start_compare(self, cycle, tag, beat):
        hold = Hold()
        beat.carried.append(hold)
        first = self._compare_floor(cycle)
        self.compare = {"cycle": cycle, "tag": tag, "slot": first, "lost": 0, "hold": hold}

    def _compare(self):
        """Run the waiting frame start's comparisons, one per slot; False while a slot cannot be decided yet."""
        compare = self.compare
        while True:
            slot = compare["slot"]
            if not self._can_compare(slot, compare["cycle"]):
                return False
            head = self.queue[0] if self.queue and self.queue[0].desc.push_cycle + OPEN_AFTER <= slot else None
            distance = None if head is None else (compare["tag"] - head.desc.tag) & 0xFFFF
            if distance is None or distance >= 0x8000:
                break
            if distance == 0:
                break

            # Lost: the take completes the descriptor in the next slot, where the next comparison runs. A soft
            # reset that starts before the take reaches the queue cancels it, and the reset aborts the descriptor.
            self.queue.pop(0)
            self._advance(head.desc)
            self._break()
            taken = slot + 1
            self.desc_slot = taken
            self.last_bind = taken
            self.taken.append((head, taken, None))
            cut = self._next_cut(compare["cycle"])
            if cut is None or cut > taken + TAKE_CANCEL:
                head.status = ST_LOST | (head.status & ST_TERMINATED)
                head.done_cycle = taken + LOST_DONE
                self.event(head.done_cycle, CNT_DEC_LOST)
                self.event(head.done_cycle, CNT_DEC_FRAMES)
            compare["lost"] += 1
            compare["slot"] = taken

        # A match binds in the slot of the first step, after this comparison, and no descriptor drops the frame.
        # The frame start stays in the buffer through the slot in which the comparison acts.
        self.compare = None
        compare["hold"].slot = slot + 1
        if distance == 0:
            self.queue.pop(0)
            self.last_bind = slot + 1
            phase, expected = self._advance(head.desc)
            self.frame = DecFrame(head, head.desc, phase, expected, len(self.cuts), slot + 1)
            self.frames.append(self.frame)
            self.taken.append((head, compare["cycle"], self.frame))
            self.state = "frame"
        else:
            self.state = "nodesc"
        return True

    def _end_frame(self, cycle, short):
        """End the bound frame; `cycle` is when the beat that reveals the end (or a dropped beat) came."""
        frame = self.frame
        pending = frame.pending
        if pending is not None:
            pending.slot = -1
            frame.pending = None
        frame.end_cycle = cycle
        record = frame.record
        record.steps = len(frame.steps)
        latency = HEAD + self.cfg.dec_latency
        if short or len(frame.steps) < frame.expected:
            frame.short = True
            record.status |= ST_SHORT
            self._break()
        if not frame.steps:
            # A frame with no complete step takes a slot as if the ending beat completed a step.
            self._settle_close()
            frame.empty_slot = self._next_slot(cycle, frame.floor)
            self.desc_slot = self.last_slot = frame.empty_slot
            if pending is not None:
                pending.hold = frame.empty_slot
            record.done_cycle = frame.empty_slot + latency + 1
        elif frame.short and cycle > frame.steps[-1].slot:
            # The end comes after the last step has passed, so a close notice follows it.
            self._settle_close()
            frame.close_slot = self._next_slot(cycle)
            self.close = frame
            record.done_cycle = frame.close_slot + latency + 1
        else:
            frame.err_last = frame.short and frame.steps[-1].data
            record.done_cycle = frame.steps[-1].slot + latency + 1
        self.frame = None
        self.state = "drop"

    def _complete(self, cycle, step, half):
        frame = self.frame
        chain = self.chain
        step.arrival = cycle
        place = cycle - 1 if half == 0 else cycle
        if chain["segment"] is None or self.last_nominal is None:
            step.nominal = place + ALLOW if self.last_nominal is None else max(place + ALLOW, self.last_nominal + 1)
        else:
            step.nominal = self.last_nominal + 1
        self.last_nominal = step.nominal
        ready = max(cycle, step.nominal)
        step.slot = self._first_slot(ready, frame) if step.index == 0 else self._next_slot(ready)
        self.last_slot = step.slot
        segment = chain["segment"]
        if segment is None:
            desc = frame.desc
            segment = DecSegment(desc.code, desc.active, desc.offset, chain["broken"])
            chain["segment"] = segment
        elif step.slot != segment.steps[-1].slot + 1:
            self.gaps.append(step)
            frame.record.status |= ST_UNDERRUN
        step.segment = segment
        segment.steps.append(step)
        frame.steps.append(step)

    def _half(self, cycle, values, marker, eof, half):
        """One half of a bound frame; returns the step it belongs to."""
        frame = self.frame
        desc = frame.desc
        step = frame.pending
        if step is None:
            index = len(frame.steps)
            step = DecStep(frame, index, (frame.phase + index) % desc.code.t, marker, values,
                           bool(desc.code.v_sent(desc.rate, index)))
            if step.v_sent:
                frame.pending = step
            else:
                step.llr_v = np.zeros_like(values)
                self._complete(cycle, step, half)
        else:
            step.llr_v = values
            frame.pending = None
            self._complete(cycle, step, half)
        if frame.pending is None and len(frame.steps) == frame.expected:
            if eof:
                self._end_frame(cycle, False)
            else:
                frame.long = True
                frame.record.status |= ST_LONG
                self._end_frame(cycle, False)
                self.state = "excess"
        elif eof:
            self._end_frame(cycle, True)
        return step

    # LLR beats
    def _held(self, cycle):
        """Beats held in `cycle`: every beat from the first one that still holds a step."""
        while self.held and not any(step.holds(cycle) for step in self.held[0][1]):
            self.held.pop(0)
        return sum(1 for c, _ in self.held if c < cycle)

    def llr(self, cycle, tdata, tuser, tlast):
        # CTRL changes at the edge before the B handshake of its write, so a beat in the cycle of a release
        # handshake is taken, as an information beat is.
        if self.rst_low or self.in_reset:
            return
        user = unpack_packed_user(tuser)
        count = 1 if user["partial"] else 2
        self.inbox.append(LlrBeat(cycle, user, unpack_llrs(tdata, count * self.cfg.lanes), count))
        self.advance(self.known)

    def _decide(self, beat):
        """Decide one beat, or as much of it as the comparisons allow; True when it is done."""
        cycle, user, lanes = beat.cycle, beat.user, self.cfg.lanes
        if not beat.started:
            beat.started = True
            beat.discarded = self.overrun_drop and not any(user["sof"][:beat.count])
            if self._held(cycle) >= self.cfg.llr_buf_depth and not beat.discarded:
                self.overruns.append(cycle)
                if self.frame is not None:
                    self.frame.record.status |= ST_OVERRUN
                    self._end_frame(cycle, True)
                self.state = "drop"
                self.overrun_drop = True
                return True
        while beat.half < beat.count:
            h = beat.half
            if user["sof"][h]:
                if self.compare is None:
                    self.overrun_drop = False
                    if self.frame is not None:
                        self._end_frame(cycle, True)
                    self._start_compare(cycle, user["tag"][h], beat)
                if not self._compare():
                    return False
            if self.state == "frame":
                step = self._half(cycle, beat.values[h * lanes:(h + 1) * lanes], user["mrk"][h], user["eof"][h], h)
                if step not in beat.carried:
                    beat.carried.append(step)
            elif self.state == "nodesc":
                beat.dropped = True
                beat.ahead = list(beat.carried)
            elif self.state == "excess" and user["eof"][h]:
                self.state = "drop"
            beat.half += 1

        # The discard of a dropped beat waits for every beat ahead of it and for what it holds up to its dropped
        # half, whose slots are known only at the end of the run. A kept frame behind that half does not hold it.
        if beat.dropped:
            self._log_dropped(beat)

        # Beats after an overrun drop are discarded up to a frame start and never held. Any other beat is
        # held while a beat ahead of it holds a step that waits for its slot.
        if not beat.discarded:
            self.held.append((cycle, beat.carried))
        return True

    def _log_dropped(self, beat):
        self.nodesc.append((beat.cycle, [holder for _, held in self.held for holder in held] + beat.ahead))

    def _flush_inbox(self):
        """At a reset, the beats still waiting are flushed, and only their overruns are decided.

        A waiting frame start's last comparison would act in the reset's first cycle or later, so the frame start
        holds its beat, and every beat behind it, into the reset.
        """
        if self.compare is not None:
            self.compare["hold"].slot = None
            self.compare = None
        if self.inbox and self.inbox[0].dropped:
            self._log_dropped(self.inbox[0])
        for beat in self.inbox:
            if not beat.started:
                beat.started = True
                beat.discarded = self.overrun_drop and not any(beat.user["sof"][:beat.count])
                if self._held(beat.cycle) >= self.cfg.llr_buf_depth and not beat.discarded:
                    self.overruns.append(beat.cycle)
                    self.overrun_drop = True
                    continue
                if any(beat.user["sof"][:beat.count]):
                    self.overrun_drop = False
            if not beat.discarded:
                self.held.append((beat.cycle, beat.carried + [Hold()]))
        self.inbox = []

    def _compare_floor(self, cycle):
        """Slot of the first comparison of a frame start taken in `cycle`, from its place and the last take."""
        return cycle - 1 if self.desc_slot is None else max(cycle - 1, self.desc_slot)

    def decoded(self, cycle, tdata, tuser, tlast):
        self.beats.append((cycle, tdata, tuser, tlast))

    # decisions and statistics
    def decide(self):
        cfg = self.cfg
        segments = {}
        for frame in self.frames:
            for step in frame.steps:
                segments.setdefault(id(step.segment), step.segment)
        for segment in segments.values():
            steps = segment.steps
            n = len(steps)
            llr_u = np.stack([step.llr_u for step in steps])
            llr_v = np.stack([step.llr_v for step in steps])
            slots = np.array([step.slot for step in steps])
            phases = np.array([step.phase for step in steps])
            since = np.minimum(np.arange(n), cfg.m_max)
            erase = np.full(n, segment.erase) & (since < cfg.m_max)
            hard_u, hard_v = decode_fixed(segment.code, llr_u, llr_v, segment.active, segment.offset, slots=slots,
                                          since=since, erase=erase, m_max=cfg.m_max, phases=phases)
            unsat = syndrome_count(segment.code, hard_u, hard_v, phases)
            for k, step in enumerate(steps):
                step.hard_u = hard_u[k]
                step.hard_v = hard_v[k]
                step.unsat = int(unsat[k])

    def statistics(self, frame):
        corrected = 0
        unsat = 0
        for step in frame.steps:
            corrected += int(np.sum(step.hard_u != (step.llr_u < 0)))
            if step.v_sent:
                corrected += int(np.sum(step.hard_v != (step.llr_v < 0)))
            unsat += step.unsat
        return corrected, unsat

    # output FIFO
    def expected_beats(self, dstall):
        """Decoded beats in order: (cycle, tdata, tuser, tlast, first offer, step or frame, closing, epoch)."""
        cfg = self.cfg
        depth = cfg.out_fifo_depth
        latency = HEAD + cfg.dec_latency
        port = cfg.lat_dec_port
        beats = []
        state = {"taken": [], "last_take": -10, "last_write": -10}

        def take_cycle(write):
            cycle = max(write + D_OUT, state["last_take"] + 1)
            offered = cycle
            while cycle in dstall:
                cycle += 1
            state["last_take"] = cycle
            state["last_write"] = write
            state["taken"].append(cycle)
            return offered, cycle

        def held(cycle):
            state["taken"] = [b for b in state["taken"] if b >= cycle]
            return len(state["taken"])

        def closing_cycle(first):
            cycle = max(first, state["last_write"] + 1)
            if held(cycle) >= depth:
                cycle = max(cycle, state["taken"][len(state["taken"]) - depth] + 1)
            return cycle

        def close(cycle, frame):
            offered, out = take_cycle(cycle)
            user = 1 << 2 | WAIT_CLOSE << 3 | frame.desc.tag << 15
            beats.append((out, 0, user, 1, offered, frame, True, frame.epoch))
            frame.close_write = cycle
            frame.open = False

        def flush(limit):
            while closes:
                cycle = closing_cycle(closes[0][1])
                if limit is not None and cycle > limit:
                    break
                close(cycle, closes.pop(0)[0])

        for frame in self.frames:
            frame.overflow = False
            frame.overflow_step = None
            frame.close_write = None
            frame.open = False  # data beats written and no TLAST yet

        # data steps and late close notices in write order; a notice goes ahead of a step it rides on
        items = []
        for frame in self.frames:
            items += [(step.slot + latency, 1, step, frame) for step in frame.steps if step.data]
            if frame.close_slot is not None and not frame.close_absorbed:
                items.append((frame.close_slot + latency - int(frame.close_rides), 0, None, frame))
        items.sort(key=lambda item: item[:2])

        closes = []
        epoch = None
        for write, _, step, frame in items:
            if frame.epoch != epoch:
                flush(None)
                state["taken"] = []
                state["last_take"] = -10
                epoch = frame.epoch
            flush(write)

            # a late end closes the frame with a closing beat when its output is still open
            if step is None:
                if frame.open and not frame.overflow:
                    closes.append((frame, write))
                    flush(write)
                continue

            if frame.overflow:
                continue
            if held(write) >= depth - 1:
                frame.overflow = True
                frame.overflow_step = step
                if frame.open:
                    closes.append((frame, write))
                    flush(write)
                continue
            offered, out = take_cycle(write)
            err = int(frame.err_last and step is frame.last_data)
            last = int(step.index == frame.desc.length - 1 or err)
            wait = min(WAIT_MAX, offered - step.reference - port)
            user = step.marker | int(step.index == 0) << 1 | err << 2 | wait << 3 | frame.desc.tag << 15
            beats.append((out, pack_bits(step.hard_u), user, last, offered, step, False, frame.epoch))
            frame.open = not last
        flush(None)

        # resets flush the FIFO and the pipeline
        kept = []
        for beat in beats:
            cut = self.cuts[beat[7]] if beat[7] < len(self.cuts) else None
            if cut is not None and (beat[0] >= cut[0] if cut[1] else beat[0] > cut[0]):
                continue
            kept.append(beat)
        return kept

    @staticmethod
    def discard(cycle, holders):
        """Cycle of the rule's discard of a dropped beat taken in `cycle` behind `holders`."""
        through = [holder.held_through for holder in holders]
        last = float("inf") if None in through else max(through, default=-1)
        return last + 1 if last > cycle else cycle

    def _flushed(self, start, when):
        """A reset between `start` and `when` flushes what was found at `start` before it counts."""
        return any(start <= cut < when for cut, _ in self.cuts)

    @staticmethod
    def _ending(frame):
        """(cycle found, slot) of the step, empty frame or close notice that ends a frame, None while open."""
        if frame.end_cycle is None:
            return None
        if not frame.steps:
            return frame.end_cycle, frame.empty_slot
        if frame.close_slot is not None:
            return frame.end_cycle, frame.close_slot
        last = frame.steps[-1]
        return last.arrival, last.slot

    def finish(self, checker):
        cfg = self.cfg
        for frame in self.frames:
            data = [step for step in frame.steps if step.data]
            frame.last_data = data[-1] if data else None
        self.decide()
        self.expected = self.expected_beats(checker.dstall)

        # Counter events count when their step reaches the head or the FIFO write, unless a reset flushes it first.
        latency = HEAD + cfg.dec_latency
        entered = []
        for step in self.gaps:
            if not self._flushed(step.arrival, step.slot + HEAD):
                entered.append(step)
                checker.regs.event_at(step.slot + HEAD, CNT_UNDERRUN)
        self.gaps = entered

        # Dropped beats count at their discard or up to W cycles later. A reset flushes a beat whose discard
        # it comes before, and one whose discard lies within W cycles before it may have counted or not.
        drops = [(CNT_OVERRUN, cycle, cycle) for cycle in self.overruns]
        drops += [(CNT_NO_DESC, cycle, self.discard(cycle, holders)) for cycle, holders in self.nodesc]
        for counter, cycle, discard in drops:
            cut = next((c for c, _ in self.cuts if c > cycle), None)
            if cut is not None and discard >= cut:
                continue
            latest = float("inf") if cut is not None and discard >= cut - COUNT_WINDOW else discard + COUNT_WINDOW
            checker.regs.event_at(discard, counter, latest=latest)
            checker.totals[counter] += 1

        for frame in self.frames:
            ending = self._ending(frame)
            if ending is not None and (frame.short or frame.long):
                found, slot = ending
                if not self._flushed(found, slot + HEAD):
                    checker.regs.event_at(slot + HEAD, CNT_DEC_SHORT if frame.short else CNT_DEC_LONG)
            step = frame.overflow_step
            # The count follows the FIFO write by one cycle, also when a soft reset starts at the write.
            if step is not None and not self._flushed(step.arrival, step.slot + latency):
                checker.regs.event_at(step.slot + latency + 1, CNT_OFIFO_OVF)

        # records and their counter events
        for frame in self.frames:
            record = frame.record
            if record.status & (ST_ABORTED | ST_LOST) or frame.end_cycle is None:
                continue
            cut = self.cuts[frame.epoch] if frame.epoch < len(self.cuts) else None
            if cut is not None and cut[1] and record.done_cycle is not None and record.done_cycle >= cut[0]:
                continue
            record.corrected, record.unsat = self.statistics(frame)
            if frame.overflow:
                record.status |= ST_OFIFO
            done = record.done_cycle
            checker.regs.event_at(done, CNT_DEC_FRAMES)
            checker.regs.event_at(done, CNT_CORRECTED, record.corrected)
            checker.regs.event_at(done, CNT_UNSAT, record.unsat)


def syndrome_count(code, hard_u, hard_v, phases):
    """Unsatisfied checks per step and lane count, with zeros before the first step."""
    n = hard_u.shape[0]
    positions = np.arange(n)
    table = np.array(code.delays[:code.t])
    terms = [(hard_v, np.zeros(n, int)), (hard_v, np.full(n, code.m)), (hard_v, table[phases, 0]),
             (hard_u, table[phases, 1]), (hard_u, table[phases, 2]), (hard_u, table[phases, 3])]
    parity = np.zeros_like(hard_u)
    for bits, delay in terms:
        target = positions - delay
        inside = target >= 0
        parity[inside] ^= bits[target[inside]]
    return parity.sum(axis=1)
