#!/usr/bin/env python3
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import bist_model as bm  # noqa: E402

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL " + message)


def serial_prbs(n, m, state, count):
    """Bit-serial Fibonacci register: out is the oldest bit, the new bit enters at the top."""
    out = []
    for _ in range(count):
        oldest = state & 1
        newest = ((state >> 0) ^ (state >> (n - m))) & 1
        out.append(oldest)
        state = (state >> 1) | (newest << (n - 1))
    return out


def bitwise_crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


# PRBS
for select, (n, m) in bm.PRBS.items():
    for seed, tag in ((1, 0), (0x5A5A1234, 0x8001), (0x7FFF0000, 0x7FFF)):
        state = bm.start_state(select, seed, tag)
        check(0 < state < (1 << n), f"PRBS-{n} seed {seed:x} tag {tag:x}: start state {state:x}")
        got = [int(b) for b in bm.sequence(select, seed, tag, 300)]
        check(got == serial_prbs(n, m, state, 300), f"PRBS-{n} seed {seed:x} tag {tag:x}: sequence")
    if n <= 15:
        period = (1 << n) - 1
        bits = bm.sequence(select, 1, 0, 2 * period)
        check((bits[:period] == bits[period:]).all() and int(bits[:period].sum()) == 1 << (n - 1),
              f"PRBS-{n}: not of maximal length")

check(bm.start_state(0, 0x80, 0) == 1, "a zero start state becomes 1")
check(bm.start_state(3, 0x12345678, 0x8765) == (0x12345678 ^ (0x0765 << 16) ^ 0x8765) & 0x7FFFFFFF,
      "PRBS-31 start state from seed and tag")
words = bm.step_words(3, 7, 9, 4, 3)
bits = bm.sequence(3, 7, 9, 12)
check(words == [sum(int(bits[4 * i + lane]) << lane for lane in range(4)) for i in range(3)],
      "step words take the next L bits, lane 0 first")

# Checker
lanes = 8
expected = bm.step_words(1, 3, 0x22, lanes, 6)
checker = bm.Checker(lanes)
close = bm.WAIT_CLOSE
check(checker.beat(1, 3, 0xFF, 0x22, 0, 0, 0, 0) == (0, 0, 0), "beat outside a frame counts nowhere")
results = [checker.beat(1, 3, expected[0], 0x22, 1, 0, 0, 0), checker.beat(1, 3, expected[1] ^ 0x81, 0x22, 0, 0, 0, 5),
           checker.beat(1, 3, expected[2], 0x22, 0, 0, 1, 0)]
check(results == [(8, 0, 0), (8, 2, 0), (8, 0, 1)], f"frame with two bit errors: {results}")
results = [checker.beat(1, 3, expected[0], 0x22, 1, 0, 0, 0), checker.beat(1, 3, 0, 0x22, 0, 1, 1, close)]
check(results == [(8, 0, 0), (0, 0, 1)], f"frame ended by a closing beat: {results}")
results = [checker.beat(1, 3, expected[0], 0x22, 1, 0, 0, 0), checker.beat(1, 3, expected[1], 0x22, 0, 1, 1, 3)]
check(results == [(8, 0, 0), (8, 0, 1)], f"last data step of a frame closed early, compared: {results}")
results = [checker.beat(1, 3, expected[0], 0x22, 1, 0, 0, 0), checker.beat(1, 3, 0, 0x22, 0, 1, 1, close - 1)]
check(results == [(8, 0, 0), (8, bin(expected[1]).count("1"), 1)],
      f"zero last data step at the saturated wait, compared: {results}")
results = [checker.beat(1, 3, expected[0], 0x22, 1, 0, 0, close), checker.beat(1, 3, expected[1], 0x22, 0, 0, 1, close)]
check(results == [(8, 0, 0), (8, 0, 0)], f"wait of all ones without err, compared: {results}")
check((checker.err_steps, checker.closing_beats) == (2, 1), f"err steps and closing beats: "
      f"{checker.err_steps}, {checker.closing_beats}")
checker.beat(1, 3, expected[0], 0x22, 1, 0, 0, 0)
results = [checker.beat(1, 3, expected[0] ^ 1, 0x22, 1, 0, 1, 0)]
check(results == [(8, 1, 1)], f"sof inside an open frame restarts it: {results}")

# CRC signatures
for width, beats in ((1, [0, 1, 1]), (12, [0xABC, 0xFFF]), (64, [0x0123456789ABCDEF]), (384, [(1 << 383) | 5])):
    data = b"".join(bm.beat_bytes(beat, width) for beat in beats)
    check(len(data) == len(beats) * ((width + 7) // 8), f"CRC width {width}: byte count")
    check(bm.crc(beats, width) == bitwise_crc32(data), f"CRC width {width}: zlib against bitwise")
check(bm.crc([], 32) == 0, "empty signature reads zero")
check(bm.beat_bytes(0x0102, 12) == b"\x02\x01", "little-endian bytes")

# Loopback
check(bm.loopback_llrs(0b10, 0x40, None, 1) == (4 | (-4 & 0x3F) << 6), "K = 4.0 with no noise gives +4 and -4")
check(bm.loopback_llrs(0, 0x40, [-72, 0], 1) & 0x3F == 0, "ties round up: 64 - 72 + 8 = 0")
check(bm.loopback_llrs(0, 0x40, [-73, 0], 1) & 0x3F == (-1 & 0x3F), "floor below zero")
check(bm.loopback_llrs(0b11, 0xFF, [-0x7FFF, 0x7FFF], 1) == ((-31 & 0x3F) | (31 << 6)), "saturation to 31")
check(bm.noise_samples(0x8000_7FFF, 1) == [0x7FFF, -0x8000], "signed noise samples")

if failures:
    print(f"test_bist_model: {len(failures)} failed")
    sys.exit(1)
print("PASS test_bist_model")
