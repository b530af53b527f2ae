#!/usr/bin/env python3
import argparse
import sys
import time
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
import codes  # noqa: E402
import float_decoder  # noqa: E402

TARGET_BER = 1e-4
GAP_LIMIT_DB = 0.3
DEFAULT_CODE = ROOT / "dv" / "tests" / "cases" / "codes" / "m128_default_s1"

try:
    import pfc_model
except ImportError:
    pfc_model = None


class FixedPoint:
    """Fixed-point decoder of the reference model, or our own copy of the same rules."""

    def __init__(self, code, code_dir, lanes):
        self.code = code
        self.source = "float_decoder.decode(fixed=True)"
        self.model_code = None
        if pfc_model is not None and hasattr(pfc_model, "decode_fixed"):
            cfg = pfc_model.Config.default(m_max=code.m_max, t_max=code.t_max, lanes=lanes)
            self.model_code = pfc_model.Code.from_words(pfc_model.read_slot_hex(Path(code_dir) / "slot.hex"), cfg)
            self.source = "pfc_model.decode_fixed"

    def decode(self, llr_u, llr_v, iterations, offset, schedule):
        if self.model_code is not None:
            return pfc_model.decode_fixed(self.model_code, llr_u, llr_v, iterations, offset, m_max=self.code.m_max)
        return float_decoder.decode(self.code, llr_u, llr_v, iterations, offset, fixed=True, schedule=schedule)


class Channel:
    """Random terminated frames, BPSK over AWGN. Eb/N0 is counted at rate 1/2 without the tail."""

    def __init__(self, code, steps, lanes, seed, iterations):
        self.code = code
        self.iterations = iterations
        self.steps = steps
        self.lanes = lanes
        self.seed = seed
        self.schedule = None

    def batch(self, index, ebn0_db):
        rng = np.random.default_rng([self.seed, index])
        u_data = rng.integers(0, 2, (self.steps, self.lanes), dtype=np.uint8)
        u, v, _ = codes.encode_frame(self.code, u_data)
        if self.schedule is None:
            self.schedule = float_decoder.Schedule(self.code, u.shape[0])
        noise_u = rng.standard_normal(u.shape)
        noise_v = rng.standard_normal(v.shape)
        sigma = np.sqrt(1.0 / 10 ** (ebn0_db / 10))
        x_u = 1.0 - 2.0 * u + sigma * noise_u
        x_v = 1.0 - 2.0 * v + sigma * noise_v
        return u_data, x_u, x_v, sigma


def run_point(channel, fixed, ebn0_db, configs, batches, min_errors=None):
    """Bit errors per configuration over common noise. configs: list of (kind, scale, offset)."""
    errors = [0] * len(configs)
    bits = 0
    for index in range(batches):
        u_data, x_u, x_v, sigma = channel.batch(index, ebn0_db)
        for slot, (kind, scale, offset) in enumerate(configs):
            if kind == "float":
                llr_u, llr_v = 2.0 * x_u / sigma**2, 2.0 * x_v / sigma**2
                hard_u, _ = float_decoder.decode(channel.code, llr_u, llr_v, channel.iterations, offset, schedule=channel.schedule)
            else:
                llr_u = float_decoder.quantize(x_u, sigma, scale)
                llr_v = float_decoder.quantize(x_v, sigma, scale)
                hard_u, _ = fixed.decode(llr_u, llr_v, channel.iterations, offset, channel.schedule)
            errors[slot] += int(np.count_nonzero(hard_u[: channel.steps] != u_data))
        bits += u_data.size
        if min_errors is not None and min(errors) >= min_errors:
            break
    return [e / bits for e in errors], bits


def crossing(points):
    """Eb/N0 where BER crosses the target, by linear interpolation of log10(BER)."""
    points = sorted(points)
    for (e0, b0), (e1, b1) in zip(points, points[1:]):
        if b0 >= TARGET_BER > b1:
            if b1 == 0:
                return e1
            l0, l1, lt = np.log10(b0), np.log10(b1), np.log10(TARGET_BER)
            return e0 + (e1 - e0) * (l0 - lt) / (l0 - l1)
    return None


def main():
    parser = argparse.ArgumentParser(description="Fixed-point against floating-point offset min-sum at BER 1e-4.")
    parser.add_argument("--quick", action="store_true", help="short run for CI")
    parser.add_argument("--code", default=str(DEFAULT_CODE))
    parser.add_argument("--iterations", type=int, default=12, help="active processors")
    parser.add_argument("--steps", type=int, default=2048, help="information steps per frame")
    parser.add_argument("--lanes", type=int, default=128, help="frames decoded side by side")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    sys.stdout.reconfigure(line_buffering=True)

    code = codes.load_code(args.code)
    channel = Channel(code, args.steps, args.lanes, args.seed, args.iterations)
    fixed = FixedPoint(code, args.code, args.lanes)

    if args.quick:
        tune_db, tune_batches = 2.5, 2
        float_offsets = [0.25, 0.5, 0.75]
        fixed_settings = [(2.0, 1), (2.0, 2), (3.0, 1), (3.0, 2)]
        grid = [2.5, 2.75, 3.0, 3.25]
        batches, min_errors = 4, 100
    else:
        tune_db, tune_batches = 2.5, 6
        float_offsets = [0.0, 0.25, 0.375, 0.5, 0.625, 0.75, 1.0]
        fixed_settings = [(scale, offset) for scale in (1.0, 1.5, 2.0, 3.0, 4.0) for offset in range(0, 5)]
        grid = [2.25, 2.5, 2.75, 3.0, 3.25, 3.5]
        batches, min_errors = 40, 300

    print("code %s (M=%d, T=%d), %d steps x %d frames per batch, %d iterations" % (code.name, code.m, code.t, args.steps, args.lanes, args.iterations))
    print("fixed point from %s, Eb/N0 at rate 1/2 with the tail not charged" % fixed.source)

    # Offset and LLR scale
    configs = [("float", None, o) for o in float_offsets] + [("fixed", s, o) for s, o in fixed_settings]
    ber, bits = run_point(channel, fixed, tune_db, configs, tune_batches)
    print()
    print("Tuning at Eb/N0 = %.2f dB, %d bits" % (tune_db, bits))
    print("%-8s %-6s %-7s %-10s" % ("decoder", "scale", "offset", "BER"))
    for (kind, scale, offset), value in zip(configs, ber):
        print("%-8s %-6s %-7s %.3e" % (kind, "" if scale is None else "%g" % scale, "%g" % offset, value))
    best_float = min((c for c in zip(configs, ber) if c[0][0] == "float"), key=lambda c: c[1])[0]
    best_fixed = min((c for c in zip(configs, ber) if c[0][0] == "fixed"), key=lambda c: c[1])[0]

    # Sweep
    print()
    print("%-8s %-12s %-12s %-10s" % ("Eb/N0", "BER float", "BER fixed", "bits"))
    curve_float, curve_fixed = [], []
    for ebn0 in grid:
        (ber_float, ber_fixed), bits = run_point(channel, fixed, ebn0, [best_float, best_fixed], batches, min_errors)
        curve_float.append((ebn0, ber_float))
        curve_fixed.append((ebn0, ber_fixed))
        print("%-8.2f %-12.3e %-12.3e %-10d" % (ebn0, ber_float, ber_fixed, bits))

    at_float = crossing(curve_float)
    at_fixed = crossing(curve_fixed)
    print()
    print("%-8s %-22s %s" % ("decoder", "setting", "Eb/N0 at BER 1e-4"))
    print("%-8s %-22s %s" % ("float", "offset %g" % best_float[2], "%.2f dB" % at_float if at_float else "outside grid"))
    print(
        "%-8s %-22s %s"
        % ("fixed", "scale %g, offset %d" % (best_fixed[1], best_fixed[2]), "%.2f dB" % at_fixed if at_fixed else "outside grid")
    )
    if at_float is None or at_fixed is None:
        print("FAIL crossing outside the Eb/N0 grid")
        sys.exit(1)
    gap = at_fixed - at_float
    verdict = "PASS" if gap <= GAP_LIMIT_DB else "FAIL"
    print("gap %.2f dB, limit %.1f dB: %s (%.0f s)" % (gap, GAP_LIMIT_DB, verdict, time.time() - started))
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
