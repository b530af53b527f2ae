import zlib

import numpy as np

# REGISTER MAP
BIST_CTRL = 0x400
BIST_PRBS_SEED = 0x404
BIST_MARKER = 0x408
BIST_GNG_SEED = 0x40C
BIST_LB_K = 0x410
BIST_LB_KSIGMA = 0x414
BIST_CLEAR = 0x418
BIST_STATUS = 0x41C
BIST_CHK_BITS_LO = 0x420
BIST_CHK_BITS_HI = 0x424
BIST_CHK_ERRS_LO = 0x428
BIST_CHK_ERRS_HI = 0x42C
BIST_CHK_FRAMES_LO = 0x430
BIST_CHK_FRAMES_HI = 0x434
BIST_LB_IGNORED = 0x438
BIST_CRC_INFO = 0x440
BIST_CRC_CODED = 0x444
BIST_CRC_LLR = 0x448
BIST_CRC_DEC = 0x44C

PRBS_EN = 1 << 0
CHK_EN = 1 << 1
CRC_EN = 1 << 2
LB_EN = 1 << 3
NOISE_EN = 1 << 4

CONFIG_RESET = {
    BIST_CTRL: 0x300,
    BIST_PRBS_SEED: 0x1,
    BIST_MARKER: 0x0,
    BIST_GNG_SEED: 0x1,
    BIST_LB_K: 0x40,
    BIST_LB_KSIGMA: 0x0,
}
CONFIG_MASK = {
    BIST_CTRL: 0x31F,
    BIST_PRBS_SEED: 0x7FFFFFFF,
    BIST_MARKER: 0xFFFF,
    BIST_GNG_SEED: 0xFFFFFFFF,
    BIST_LB_K: 0xFF,
    BIST_LB_KSIGMA: 0xFFFF,
}
SNAPSHOT = (BIST_CHK_BITS_LO, BIST_CHK_BITS_HI, BIST_CHK_ERRS_LO, BIST_CHK_ERRS_HI, BIST_CHK_FRAMES_LO,
            BIST_CHK_FRAMES_HI, BIST_LB_IGNORED, BIST_CRC_INFO, BIST_CRC_CODED, BIST_CRC_LLR, BIST_CRC_DEC)
STREAMS = ("info", "coded", "llr", "dec")

# Beats count in the statistics three edges after their transfer
TAKE_DELAY = 3
D_LB = 2
COUNT_MAX = (1 << 48) - 1
LLR_MAX = 31
WAIT_CLOSE = 0xFFF  # decoded wait field of a closing beat

# x^n + x^m + 1 by PRBS_SEL
PRBS = {0: (7, 6), 1: (15, 14), 2: (23, 18), 3: (31, 28)}


# PRBS
def start_state(select, seed, tag):
    n, _ = PRBS[select]
    x = (seed ^ ((tag & 0x7FFF) << 16) ^ tag) & 0x7FFFFFFF
    return (x & ((1 << n) - 1)) or 1


def sequence(select, seed, tag, count):
    """Bits b(0) .. b(count-1) of the frame's sequence."""
    n, m = PRBS[select]
    state = start_state(select, seed, tag)
    bits = np.zeros(max(count, n), np.uint8)
    bits[:n] = [(state >> k) & 1 for k in range(n)]

    # Blocks of m bits only reach back to bits already made
    k = n
    while k < count:
        end = min(count, k + m)
        bits[k:end] = bits[k - n:end - n] ^ bits[k - m:end - m]
        k = end
    return bits[:count]


def step_words(select, seed, tag, lanes, steps):
    """Information step words of a frame, lane l in bit l."""
    bits = sequence(select, seed, tag, steps * lanes).reshape(steps, lanes).astype(np.uint64)
    weights = np.left_shift(np.uint64(1), np.arange(lanes, dtype=np.uint64))
    return [int(word) for word in (bits * weights).sum(axis=1)]


class Source:
    """Information steps the source offers for one encoder frame."""

    def __init__(self, select, seed, period, lanes, length, tag):
        self.words = step_words(select, seed, tag, lanes, length)
        self.period = period
        self.length = length

    def beat(self, index):
        marker = int(self.period != 0 and index % self.period == 0)
        return self.words[index], marker, int(index == self.length - 1)


class Checker:
    """PRBS checker on decoded out. Each decoded beat returns its (bits, errors, frames) increments."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.open = False
        self.words = []
        self.index = 0
        self.errored = False
        self.closing_beats = 0  # skipped in open frames
        self.err_steps = 0      # last steps of frames closed early, compared

    def close(self):
        self.open = False

    def expected(self, index):
        if index >= len(self.words):
            self.words = step_words(self.select, self.seed, self.tag, self.lanes, 2 * index + 64)
        return self.words[index]

    def beat(self, select, seed, tdata, tag, sof, err, tlast, wait):
        bits = errors = frames = 0
        if sof:
            self.open = True
            self.select, self.seed, self.tag = select, seed, tag
            self.words = []
            self.index = 0
            self.errored = False
        if not self.open:
            return 0, 0, 0
        if err:
            self.errored = True
        if err and wait == WAIT_CLOSE:
            self.closing_beats += 1
        else:
            self.err_steps += int(err)
            difference = bin((tdata ^ self.expected(self.index)) & ((1 << self.lanes) - 1)).count("1")
            bits, errors = self.lanes, difference
            if difference:
                self.errored = True
        self.index += 1
        if tlast:
            frames = int(self.errored)
            self.open = False
        return bits, errors, frames


# CRC SIGNATURES
def beat_bytes(tdata, width):
    return (tdata & ((1 << width) - 1)).to_bytes((width + 7) // 8, "little")


def crc(beats, width):
    """Signature of a list of TDATA values, as the hardware should report it."""
    return zlib.crc32(b"".join(beat_bytes(tdata, width) for tdata in beats))


# LOOPBACK
def loopback_llrs(coded, k, noise, lanes):
    """LLR TDATA of a looped-back coded beat; noise is a list of 2L signed samples (or None for zero)."""
    data = 0
    for j in range(2 * lanes):
        sample = noise[j] if noise is not None else 0
        s = (-k if (coded >> j) & 1 else k) + sample
        llr = min(LLR_MAX, max(-LLR_MAX, (s + 8) // 16))
        data |= (llr & 0x3F) << (6 * j)
    return data


def noise_samples(word, lanes):
    samples = []
    for j in range(2 * lanes):
        value = (word >> (16 * j)) & 0xFFFF
        samples.append(value - 0x10000 if value & 0x8000 else value)
    return samples


# STATISTICS
class Statistics:
    """Live counts and signatures as a log of increments by the edge at which they are taken."""

    def __init__(self, lanes):
        self.widths = {"info": lanes, "coded": 2 * lanes, "llr": 12 * lanes, "dec": lanes}
        self.log = []  # (edge, kind, value)
        self.clears = []

    def take(self, edge, kind, value):
        self.log.append((edge + TAKE_DELAY, kind, value))

    def clear(self, edge):
        self.clears.append(edge)

    def at(self, edge):
        """Register values of a snapshot taken at this edge."""
        start = max([c for c in self.clears if c <= edge], default=None)
        counts = {"bits": 0, "errs": 0, "frames": 0, "ignored": 0}
        data = {name: bytearray() for name in STREAMS}
        for when, kind, value in self.log:
            if when >= edge or (start is not None and when < start):
                continue
            if kind in counts:
                counts[kind] += value
            else:
                data[kind] += beat_bytes(value, self.widths[kind])
        values = {}
        for name, lo in (("bits", BIST_CHK_BITS_LO), ("errs", BIST_CHK_ERRS_LO), ("frames", BIST_CHK_FRAMES_LO)):
            count = min(counts[name], COUNT_MAX)
            values[lo] = count & 0xFFFFFFFF
            values[lo + 4] = count >> 32
        values[BIST_LB_IGNORED] = counts["ignored"] & 0xFFFFFFFF
        for name, address in zip(STREAMS, (BIST_CRC_INFO, BIST_CRC_CODED, BIST_CRC_LLR, BIST_CRC_DEC)):
            values[address] = zlib.crc32(bytes(data[name]))
        return values
