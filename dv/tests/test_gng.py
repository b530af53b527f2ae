#!/usr/bin/env python3
import argparse
import filecmp
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np
from scipy import stats

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import gng_model  # noqa: E402

SUB_W = 2
OFFSET_W = 11
OUT_FRAC = 11
LANES = 32
SAMPLES = 2 * LANES
BEATS = 15_625  # 10^6 samples per capture
CAPTURE_SEED = 0x1F2E3D4C
SCALES = (0x00C0, 0x0200, 0x0880, 0x2800)  # K*sigma 0.75, 2, 8.5 and 40 LLR units
KS_SCALE = 0x0200
KS_P_MIN = 0.01
VARIANCE_TOLERANCE = 0.01
TAIL_SIGMA = 6.0
STREAM_CORRELATION_MAX = 0.05

# taus88 components as (k, q, s) of L'Ecuyer's recurrence
COMPONENTS = ((31, 13, 12), (29, 2, 4), (28, 3, 17))
FORCED = (0x8000_0000, 0x4000_0000, 0x2000_0000)

# GNU Scientific Library, rng/test.c: gsl_rng_taus seeded with 1 returns this on its 10,000th call
GSL_TAUS_SEED = 1
GSL_TAUS_CALLS = 10_000
GSL_TAUS_VALUE = 2_733_957_125

failures = []


def check(condition, message):
    print(("PASS " if condition else "FAIL ") + message)
    if not condition:
        failures.append(message)


def run_sim(sim, work, *plusargs):
    result = subprocess.run([str(sim), *plusargs], cwd=work, capture_output=True, text=True, timeout=300)
    if result.returncode != 0 or "PASS tb_pfc_gng" not in result.stdout:
        sys.exit(f"test_gng: simulation {' '.join(plusargs)} failed\n{result.stdout[-2000:]}{result.stderr[-2000:]}")


def hex_columns(path, widths, gap=1):
    """Parse fixed-width hex columns, each followed by gap characters (the last by a newline)."""
    raw = np.frombuffer(Path(path).read_bytes(), dtype=np.uint8)
    line = sum(widths) + gap * (len(widths) - 1) + 1
    if raw.size == 0 or raw.size % line:
        sys.exit(f"test_gng: {path} is empty or has a malformed line")
    raw = raw.reshape(-1, line)
    digits = np.where(raw >= ord("a"), raw - ord("a") + 10, raw - ord("0")).astype(np.int64)
    columns = []
    start = 0
    for width in widths:
        value = np.zeros(raw.shape[0], dtype=np.int64)
        for i in range(width):
            value = (value << 4) | digits[:, start + i]
        columns.append(value)
        start += width + gap
    return columns


def exact(address):
    return stats.norm.ppf(1.0 - (address.astype(np.float64) + 0.5) / 2.0**32)


def segment_of(address):
    octave = np.full(address.shape, 31, dtype=np.int64)
    for bit in range(31):
        octave = np.where((address >> bit) & 1 == 1, 30 - bit, octave)
    normalized = (address << octave) & 0x7FFF_FFFF
    sub = (normalized >> (30 - SUB_W)) & ((1 << SUB_W) - 1)
    return (octave << SUB_W) | sub


def group_ends():
    """Both ends of every run of addresses that share a segment and offset."""
    ends = [0]
    key_w = SUB_W + OFFSET_W
    for octave in range(31):
        mant_w = 30 - octave
        drop = mant_w - key_w
        if drop >= 0:
            first = (1 << mant_w) + (np.arange(1 << key_w, dtype=np.int64) << drop)
            ends += [first, first + (1 << drop) - 1]
        else:
            ends.append((1 << mant_w) + np.arange(1 << mant_w, dtype=np.int64))
    return np.unique(np.concatenate([np.atleast_1d(e) for e in ends]))


def tausworthe(words):
    """One step of every component, from the recurrence with each component's own k, q and s."""
    result = []
    for word, (k, q, s) in zip(words, COMPONENTS):
        keep = np.uint32((0xFFFF_FFFF << (32 - k)) & 0xFFFF_FFFF)
        feedback = ((word << np.uint32(q)) ^ word) >> np.uint32(k - s)
        result.append(((word & keep) << np.uint32(s)) ^ feedback)
    return result


def reference_uniforms(masks, seed, count):
    """Uniforms 1 to count of the given streams, with the seed load written out from its definition."""
    rotated = ((seed << 1) | (seed >> 31)) & 0xFFFF_FFFF
    words = [np.array([(value ^ mask[component]) | FORCED[component] for mask in masks], dtype=np.uint32)
             for component, value in enumerate((rotated, seed, seed))]
    rows = []
    for _ in range(count):
        words = tausworthe(words)
        rows.append(words[0] ^ words[1] ^ words[2])
    return np.array(rows)


def test_model():
    state = []
    value = GSL_TAUS_SEED
    for _ in range(3):
        value = (69069 * value) & 0xFFFF_FFFF
        state.append(np.array([value], dtype=np.uint32))
    for _ in range(6):
        state = tausworthe(state)
    for _ in range(GSL_TAUS_CALLS):
        state = tausworthe(state)
    got = int((state[0] ^ state[1] ^ state[2])[0])
    check(got == GSL_TAUS_VALUE, f"reference taus88 gives {got} on call {GSL_TAUS_CALLS} from GSL seed "
          f"{GSL_TAUS_SEED} (expected {GSL_TAUS_VALUE})")

    table = gng_model.Table()
    rng = np.random.default_rng(11)
    seeds = [0, 1, 0xFFFF_FFFF, 0x8000_0000, CAPTURE_SEED] + [int(x) for x in rng.integers(0, 1 << 32, 3)]
    streams = [0, 1, 37, SAMPLES - 1]
    count = 200
    for seed in seeds:
        expected = reference_uniforms([table.masks[stream] for stream in streams], seed, count)
        model = gng_model.Gng(LANES, table)
        model.load(seed)
        got = np.array([[model.uniform(stream, k) for stream in streams] for k in range(1, count + 1)])
        check(np.array_equal(got, expected.astype(np.int64)),
              f"model uniforms 1 to {count} of streams {streams} at seed {seed:#010x} match the reference")

    first = 3
    collisions = []
    for seed in seeds:
        for bit in range(32):
            base = gng_model.Streams(table, SAMPLES, seed)
            flipped = gng_model.Streams(table, SAMPLES, seed ^ (1 << bit))
            same = np.ones(SAMPLES, dtype=bool)
            for k in range(1, first + 1):
                same &= np.array(base.uniforms(k)) == np.array(flipped.uniforms(k))
            collisions += [(seed, bit, int(stream)) for stream in np.flatnonzero(same)]
    check(not collisions, f"seeds one bit apart give different uniforms 1 to {first} in each of the {SAMPLES} "
          f"streams ({len(seeds)} seeds, 32 bits), collisions {collisions[:4]}")


def test_regenerate():
    with tempfile.TemporaryDirectory() as out:
        out = Path(out)
        subprocess.run([sys.executable, str(ROOT / "dv/scripts/gen_gng_table.py"), "--out", str(out / "table.sv")],
                       check=True, capture_output=True)
        check(filecmp.cmp(out / "table.sv", ROOT / "rtl/pfc_gng_table.sv", shallow=False),
              "rtl/pfc_gng_table.sv matches its generator")
        subprocess.run([sys.executable, str(ROOT / "dv/model/gng_model.py"), "--cases", str(out)],
                       check=True, capture_output=True)
        for lanes in (1, 4, 32):
            name = f"lanes{lanes}.txt"
            check(filecmp.cmp(out / name, ROOT / "dv/tests/cases/gng" / name, shallow=False),
                  f"dv/tests/cases/gng/{name} matches the model")


def test_table(sim, work):
    path = work / "sweep.txt"
    run_sim(sim, work, f"+SWEEP={path}")
    address, code = hex_columns(path, (8, 4))
    expected = group_ends()
    check(np.array_equal(np.unique(address), expected),
          f"sweep covers both ends of every offset group ({expected.size} addresses, {address.size} driven)")

    error = np.abs(code * 2.0**-OUT_FRAC - exact(address)) * 2.0**OUT_FRAC
    segment = segment_of(address)
    worst = np.zeros(32 << SUB_W)
    np.maximum.at(worst, segment, error)
    segments = np.unique(segment)
    for index in segments:
        members = address[segment == index]
        if not np.isin(members.min(), expected) or not np.isin(members.max(), expected):
            check(False, f"segment {index} ends driven")
    bad = [int(index) for index in segments if worst[index] > 1.0]
    check(not bad, f"every segment within 1 LSB of norm.ppf: {segments.size} segments, worst "
          f"{worst.max():.3f} LSB (segment {int(worst.argmax())}), failing {bad}")

    tail = code[address == 0]
    check(tail.size == 1 and tail[0] * 2.0**-OUT_FRAC >= TAIL_SIGMA,
          f"smallest uniform gives {tail[0] * 2.0**-OUT_FRAC:.4f} sigma (at least {TAIL_SIGMA})")


def capture(sim, work, scale):
    path = work / f"capture_{scale:04x}.txt"
    run_sim(sim, work, f"+CAPTURE={path}", f"+SCALE={scale:x}", f"+SEED={CAPTURE_SEED:x}", f"+BEATS={BEATS}")
    words = hex_columns(path, (4,) * SAMPLES, gap=0)
    # The first column is the highest sample index.
    codes = np.stack(words[::-1], axis=1).astype(np.uint16).view(np.int16).astype(np.float64)
    if codes.shape != (BEATS, SAMPLES):
        sys.exit(f"test_gng: capture at scale {scale:#06x} has shape {codes.shape}")
    return codes


def quantized_cdf(sigma):
    # Normal CDF convolved with the uniform dither over one output LSB.
    def integral(z):
        return z * stats.norm.cdf(z) + stats.norm.pdf(z)

    def cdf(x):
        return sigma * (integral((x + 0.5) / sigma) - integral((x - 0.5) / sigma))

    return cdf


def test_statistics(sim, work):
    for scale in SCALES:
        codes = capture(sim, work, scale)
        llr = codes / 16.0
        sigma = scale / 256.0
        variance = llr.var(ddof=1)
        error = variance / sigma**2 - 1.0
        check(abs(error) < VARIANCE_TOLERANCE,
              f"scale {sigma:g}: variance {variance:.5f} against {sigma**2:.5f}, error {100 * error:+.3f}% "
              f"(mean {llr.mean():+.5f}, largest {np.abs(llr).max() / sigma:.3f} sigma, {llr.size} samples)")

        if scale == KS_SCALE:
            rng = np.random.default_rng(7)
            dithered = codes.ravel() + rng.uniform(-0.5, 0.5, codes.size)
            result = stats.kstest(dithered, quantized_cdf(sigma * 16.0))
            check(result.pvalue > KS_P_MIN,
                  f"scale {sigma:g}: KS statistic {result.statistic:.6f}, p-value {result.pvalue:.4f} "
                  f"(above {KS_P_MIN}, {codes.size} samples)")

            correlation = np.corrcoef(codes, rowvar=False)
            np.fill_diagonal(correlation, 0.0)
            lag = max(abs(np.corrcoef(codes[1:, i], codes[:-1, i])[0, 1]) for i in range(SAMPLES))
            worst = max(np.abs(correlation).max(), lag)
            check(worst < STREAM_CORRELATION_MAX,
                  f"scale {sigma:g}: largest correlation between streams or successive samples {worst:.4f} "
                  f"(below {STREAM_CORRELATION_MAX})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="tb_pfc_gng binary")
    parser.add_argument("--work", required=True)
    args = parser.parse_args()
    sim = Path(args.sim).resolve()
    if not sim.is_file():
        sys.exit(f"test_gng: no simulator at {sim}")
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    test_model()
    test_regenerate()
    test_table(sim, work)
    test_statistics(sim, work)
    if failures:
        sys.exit(f"test_gng: {len(failures)} checks failed")
    print("test_gng: all checks passed")


if __name__ == "__main__":
    main()
