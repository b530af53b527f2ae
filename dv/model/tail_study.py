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
import gen_tables  # noqa: E402
import pfc_model  # noqa: E402

DEFAULT_CODE = ROOT / "dv" / "tests" / "cases" / "codes" / "m128_default_s1"
BIN = 16


class Study:
    def __init__(self, args):
        self.code = codes.load_code(args.code)
        self.model_code = pfc_model.Code.from_words(codes.read_slot_hex(Path(args.code) / "slot.hex"), pfc_model.Config.default(
            lanes=args.frames, m_max=self.code.m_max, t_max=self.code.t_max))
        self.steps = args.steps
        self.frames = args.frames
        self.iterations = args.iterations
        self.scale = args.scale
        self.offset = args.offset
        self.seed = args.seed
        m = self.code.m
        self.extensions = args.extensions if args.extensions else [0, m // 2, m]
        self.variants = [gen_tables.extend_tail(self.code, extra) for extra in self.extensions]
        self.end_phase = self.steps % self.code.t
        self.tau = self.code.tail[self.end_phase]

    def total_steps(self, extra):
        return self.steps + self.tau + extra

    def batch(self, index, ebn0_db):
        """Frames of one batch, one per extension, over common data and noise."""
        rng = np.random.default_rng([self.seed, int(round(ebn0_db * 100)), index])
        u_data = rng.integers(0, 2, (self.steps, self.frames), dtype=np.uint8)
        longest = self.total_steps(max(self.extensions))
        noise_u = rng.standard_normal((longest, self.frames))
        noise_v = rng.standard_normal((longest, self.frames))
        sigma = np.sqrt(1.0 / 10 ** (ebn0_db / 10))
        frames = []
        for extra, code in zip(self.extensions, self.variants):
            u, v, state = codes.encode_frame(code, u_data)
            n = self.total_steps(extra)
            if u.shape[0] != n or state.any() or u[n - extra :].any() or v[n - extra :].any():
                raise codes.CodeError("extension of %d steps is not all-zero steps" % extra)
            x_u = 1.0 - 2.0 * u + sigma * noise_u[:n]
            x_v = 1.0 - 2.0 * v + sigma * noise_v[:n]
            llr_u = float_decoder.quantize(x_u, sigma, self.scale)
            llr_v = float_decoder.quantize(x_v, sigma, self.scale)
            frames.append((u, v, llr_u, llr_v))
        return u_data, frames

    def decode(self, llr_u, llr_v):
        return pfc_model.decode_fixed(self.model_code, llr_u, llr_v, self.iterations, self.offset, m_max=self.code.m_max)


class Tally:
    def __init__(self, study, extra):
        n = study.total_steps(extra)
        self.extra = extra
        self.steps = study.steps
        self.bits = 0
        self.frames = 0
        self.info_errors = 0
        self.frame_errors = 0
        self.u_by_step = np.zeros(n, np.int64)
        self.v_by_step = np.zeros(n, np.int64)

    def add(self, u, v, hard_u, hard_v):
        wrong_u = hard_u != u
        wrong_v = hard_v != v
        self.u_by_step += wrong_u.sum(axis=1)
        self.v_by_step += wrong_v.sum(axis=1)
        data = wrong_u[: self.steps]
        self.info_errors += int(data.sum())
        self.frame_errors += int(data.any(axis=0).sum())
        self.bits += data.size
        self.frames += data.shape[1]

    @property
    def ber(self):
        return self.info_errors / self.bits if self.bits else float("nan")


def run_point(study, ebn0_db, max_batches, min_errors):
    tallies = [Tally(study, extra) for extra in study.extensions]
    for index in range(max_batches):
        busy = [tally.info_errors < min_errors for tally in tallies]
        if not any(busy):
            break
        _, frames = study.batch(index, ebn0_db)
        for tally, (u, v, llr_u, llr_v), active in zip(tallies, frames, busy):
            if active:
                hard_u, hard_v = study.decode(llr_u, llr_v)
                tally.add(u, v, hard_u, hard_v)
    return tallies


# REPORTS


def print_positions(study, tally, ebn0_db):
    steps = study.steps
    tail_end = study.total_steps(tally.extra)
    print()
    print("Error positions, E = %d, Eb/N0 = %.2f dB, %d frames" % (tally.extra, ebn0_db, tally.frames))
    print("%-22s %10s %10s %10s" % ("steps before info end", "u errors", "share", "v errors"))
    info = tally.u_by_step[:steps][::-1]
    info_v = tally.v_by_step[:steps][::-1]
    total = max(1, tally.info_errors)
    edges = list(range(0, 2 * study.code.m, BIN)) + [2 * study.code.m, steps]
    for low, high in zip(edges, edges[1:]):
        label = "%d..%d" % (low, high - 1)
        count = int(info[low:high].sum())
        print("%-22s %10d %9.1f%% %10d" % (label, count, 100.0 * count / total, int(info_v[low:high].sum())))
    print("%-22s %10s %10s %10s" % ("tail steps from end", "u errors", "", "v errors"))
    tail_u = tally.u_by_step[steps:tail_end][::-1]
    tail_v = tally.v_by_step[steps:tail_end][::-1]
    edges = list(range(0, tail_end - steps, 2 * BIN)) + [tail_end - steps]
    for low, high in zip(edges, edges[1:]):
        print("%-22s %10d %10s %10d" % ("%d..%d" % (low, high - 1), int(tail_u[low:high].sum()), "", int(tail_v[low:high].sum())))


def crossing(points, target):
    points = sorted(points)
    for (e0, b0), (e1, b1) in zip(points, points[1:]):
        if b0 >= target > b1 > 0:
            l0, l1, lt = np.log10(b0), np.log10(b1), np.log10(target)
            return e0 + (e1 - e0) * (l0 - lt) / (l0 - l1)
    return None


def main():
    parser = argparse.ArgumentParser(description="Error floor of terminated frames against tail extension.")
    parser.add_argument("--code", default=str(DEFAULT_CODE))
    parser.add_argument("--steps", type=int, default=2048, help="information steps per frame")
    parser.add_argument("--frames", type=int, default=128, help="frames decoded side by side")
    parser.add_argument("--iterations", type=int, default=12, help="active processors")
    parser.add_argument("--scale", type=float, default=2.0, help="LLR scale of the modem")
    parser.add_argument("--offset", type=int, default=1)
    parser.add_argument("--extensions", type=int, nargs="*", help="extra tail steps (default 0, M/2, M)")
    parser.add_argument("--ebn0", type=float, nargs="*", default=[2.75, 3.0, 3.25, 3.5, 3.75, 4.0])
    parser.add_argument("--positions", type=float, default=3.5, help="Eb/N0 of the error-position table")
    parser.add_argument("--max-batches", type=int, default=120)
    parser.add_argument("--min-errors", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    sys.stdout.reconfigure(line_buffering=True)

    study = Study(args)
    code = study.code
    print("code %s (M=%d, T=%d), %d information steps, tail %d at end phase %d" % (
        code.name, code.m, code.t, study.steps, study.tau, study.end_phase))
    print("%d frames per batch, %d iterations, LLR scale %g, offset %d, seed %d" % (
        study.frames, study.iterations, study.scale, study.offset, study.seed))
    print("Eb/N0 at rate 1/2 with the tail not charged; the rate cost is listed per extension")
    print()
    print("%-5s %-7s %-11s %-10s" % ("E", "steps", "info/total", "cost dB"))
    for extra in study.extensions:
        total = study.total_steps(extra)
        print("%-5d %-7d %-11.4f %-10.3f" % (extra, total, study.steps / total, 10 * np.log10(total / study.steps)))

    curves = {extra: [] for extra in study.extensions}
    print()
    print("%-7s %-5s %-11s %-9s %-11s %-11s %-8s" % ("Eb/N0", "E", "BER", "errors", "bits", "FER", "charged"))
    for ebn0 in args.ebn0:
        tallies = run_point(study, ebn0, args.max_batches, args.min_errors)
        for tally in tallies:
            curves[tally.extra].append((ebn0, tally.ber))
            charged = ebn0 + 10 * np.log10(study.total_steps(tally.extra) / study.steps)
            print("%-7.2f %-5d %-11.3e %-9d %-11d %-11.3e %-8.2f" % (
                ebn0, tally.extra, tally.ber, tally.info_errors, tally.bits, tally.frame_errors / tally.frames, charged))
        if abs(ebn0 - args.positions) < 1e-9:
            for tally in tallies:
                print_positions(study, tally, ebn0)
            print()

    # Crossings, then the same with the rate cost of the whole tail charged
    print()
    print("%-5s %-14s %-14s %-14s %-14s" % ("E", "1e-4", "1e-5", "1e-4 charged", "1e-5 charged"))
    for extra in study.extensions:
        cost = 10 * np.log10(study.total_steps(extra) / study.steps)
        found = [crossing(curves[extra], target) for target in (1e-4, 1e-5)]
        cells = ["%.2f dB" % (at + shift) if at is not None else "not crossed" for shift in (0, cost) for at in found]
        print("%-5d %-14s %-14s %-14s %-14s" % (extra, *cells))
    print("(%.0f s)" % (time.time() - started))


if __name__ == "__main__":
    main()
