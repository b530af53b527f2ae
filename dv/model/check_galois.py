#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import galois
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import codes  # noqa: E402

GF2 = galois.GF(2)


def load(path):
    """Code from a code folder, its code.json, or a slot.hex (m_max taken from code.json beside it)."""
    path = Path(path)
    if path.suffix == ".hex":
        m_max = codes.load_code(path.parent).m_max
        return codes.code_from_slot(codes.read_slot_hex(path), m_max, name=path.parent.name)
    return codes.load_code(path)


def as_code(code):
    """Accept a codes.Code or any object with the slot fields (delays or delay, fwd, tail, tmask, m, t)."""
    if isinstance(code, codes.Code):
        return code
    m_max = getattr(code, "m_max", max(16, 1 << (code.m - 1).bit_length()))
    delay = code.delay if hasattr(code, "delay") else code.delays
    return codes.Code(
        name=getattr(code, "name", "code"),
        m_max=m_max,
        m=code.m,
        t=code.t,
        delay=[list(row) for row in delay[: code.t]],
        fwd=[list(row) for row in code.fwd[: code.t]],
        tail=list(code.tail[: code.t]),
        tmask=list(code.tmask[: code.t]),
    )


# PARITY-CHECK MATRIX


def check_terms(code, check):
    """Bits of one check as (time, 0 for u or 1 for v)."""
    a, b1, b2, b3 = code.delay[check % code.t]
    return [(check, 1), (check - code.m, 1), (check - a, 1), (check - b1, 0), (check - b2, 0), (check - b3, 0)]


def parity_check_matrix(code, steps, terminated=True):
    """H over the bits u(0), v(0), u(1), v(1), ... of a chain of steps.

    Rows are checks 0..steps-1. A terminated chain adds the M checks after
    its end, with later bits taken as zero, so a zero syndrome also means
    the encoder state is zero after the tail. Bits before the chain start
    are known zeros and have no column.
    """
    code = as_code(code)
    rows = steps + (code.m if terminated else 0)
    matrix = np.zeros((rows, 2 * steps), dtype=np.uint8)
    for check in range(rows):
        for time, is_v in check_terms(code, check):
            if 0 <= time < steps:
                matrix[check, 2 * time + is_v] ^= 1
    return GF2(matrix)


def interleave(u, v):
    u = np.asarray(u, dtype=np.uint8)
    v = np.asarray(v, dtype=np.uint8)
    if u.ndim == 1:
        u, v = u.reshape(-1, 1), v.reshape(-1, 1)
    bits = np.empty((2 * u.shape[0], u.shape[1]), dtype=np.uint8)
    bits[0::2] = u
    bits[1::2] = v
    return GF2(bits)


def syndrome(code, u, v, terminated=True):
    """Syndrome per check and lane of a chain given as (steps, lanes) arrays, tail included."""
    h = parity_check_matrix(code, np.asarray(u).shape[0], terminated)
    return h @ interleave(u, v)


def check_frame(code, u, v, terminated=True, window=512):
    """Return a list of (check, lane) with a nonzero syndrome.

    Long chains are checked in windows of checks, each against the rows of H
    for those checks and the columns of the bits they reach, so that H never
    grows with the chain.
    """
    code = as_code(code)
    u = np.asarray(u, dtype=np.uint8)
    v = np.asarray(v, dtype=np.uint8)
    if u.ndim == 1:
        u, v = u.reshape(-1, 1), v.reshape(-1, 1)
    steps = u.shape[0]
    rows = steps + (code.m if terminated else 0)
    bad = []
    for first in range(0, rows, window):
        last = min(rows, first + window)
        low = max(0, first - code.m)
        high = min(steps, last)
        if high <= low:
            continue
        matrix = np.zeros((last - first, 2 * (high - low)), dtype=np.uint8)
        for check in range(first, last):
            for time, is_v in check_terms(code, check):
                if low <= time < high:
                    matrix[check - first, 2 * (time - low) + is_v] ^= 1
        result = GF2(matrix) @ interleave(u[low:high], v[low:high])
        bad += [(int(check) + first, int(lane)) for check, lane in np.argwhere(np.asarray(result) != 0)]
    return bad


# TERMINATION FROM THE CONTROLLABILITY MATRIX


def encoder_step(code, phase, states, inputs):
    """Apply one encoder step to state columns (GF2, M rows) with GF2 inputs per column."""
    fa, fb1, fb2, fb3 = code.fwd[phase]
    m = code.m
    v = states[0].copy()
    out = GF2.Zeros(states.shape)
    out[: m - 1] = states[1:m]
    for offset in (fb1, fb2, fb3):
        out[offset - 1] += inputs
    out[fa - 1] += v
    out[m - 1] += v
    return out


def controllability(code, phase, steps):
    """(C, Phi): state after steps = Phi x + C u, inputs u of the tail in order."""
    m = code.m
    states = np.zeros((m, m + steps), dtype=np.uint8)
    states[:, :m] = np.eye(m, dtype=np.uint8)
    for step in range(steps):
        fa, fb1, fb2, fb3 = code.fwd[(phase + step) % code.t]
        v = states[0].copy()
        states[: m - 1] = states[1:m]
        states[m - 1] = 0
        for offset in (fb1, fb2, fb3):
            states[offset - 1, m + step] ^= 1
        states[fa - 1] ^= v
        states[m - 1] ^= v
    states = GF2(states)
    return states[:, m:], states[:, :m]


def minimum_tail(code, phase):
    """Smallest n for which n tail inputs can zero every state from this phase.

    The rank of the first n columns of C is the number of pivot columns below
    n in its reduced row echelon form, so one reduction gives every prefix.
    """
    m = code.m
    steps = 2 * m + 2 * code.t
    reduced = controllability(code, phase, steps)[0].row_reduce()
    pivots = [int(np.flatnonzero(row)[0]) for row in np.asarray(reduced) if row.any()]
    if len(pivots) < m:
        raise ValueError("phase %d: not controllable within %d steps" % (phase, steps))
    return max(pivots) + 1


def solve_tail(c_matrix, phi):
    """One input sequence per state column that drives it to zero (free inputs set to 0)."""
    m, n = c_matrix.shape
    reduced = np.concatenate([c_matrix, phi], axis=1).row_reduce()
    solution = GF2.Zeros((n, phi.shape[1]))
    row = 0
    for column in range(n):
        if row < m and reduced[row, column] == 1:
            solution[column] = reduced[row, n:]
            row += 1
    return solution


def mask_tail(code, phase, states, steps):
    """Run the mask-driven tail on state columns. Returns (inputs per step, states per step)."""
    m = code.m
    masks = np.array([[(code.tmask[p] >> j) & 1 for j in range(m)] for p in range(code.t)], dtype=np.int64)
    states = np.asarray(states, dtype=np.int64)
    inputs = []
    trace = [GF2(states.astype(np.uint8))]
    for step in range(steps):
        p = (phase + step) % code.t
        fa, fb1, fb2, fb3 = code.fwd[p]
        u = (masks[p] @ states) & 1
        v = states[0].copy()
        states = np.concatenate([states[1:m], np.zeros((1, states.shape[1]), dtype=np.int64)])
        for offset in (fb1, fb2, fb3):
            states[offset - 1] ^= u
        states[fa - 1] ^= v
        states[m - 1] ^= v
        inputs.append(u)
        trace.append(GF2(states.astype(np.uint8)))
    return GF2(np.array(inputs, dtype=np.uint8).reshape(steps, -1)), trace


def tail_errors(code):
    """Compare the table tails and masks with a derivation from the controllability matrix."""
    code = as_code(code)
    errors = []
    m = code.m
    unique = 0
    for phase in range(code.t):
        tau = code.tail[phase]
        least = minimum_tail(code, phase)
        if least != tau:
            errors.append("phase %d: table tail %d, minimum tail %d" % (phase, tau, least))
        if code.tmask[phase] >> m:
            errors.append("phase %d: mask bits above M" % phase)

        basis = GF2.Identity(m)
        inputs, trace = mask_tail(code, phase, basis, tau)
        if np.any(trace[tau]):
            errors.append("phase %d: mask tail leaves state after %d steps" % (phase, tau))
        if tau > 0 and not np.any(trace[tau - 1]):
            errors.append("phase %d: mask tail already zero after %d steps" % (phase, tau - 1))

        c_matrix, phi = controllability(code, phase, tau)
        if np.any(c_matrix @ inputs + phi @ basis):
            errors.append("phase %d: mask tail is not a zeroing input" % phase)
        derived = solve_tail(c_matrix, phi)
        if np.any(c_matrix @ derived + phi):
            errors.append("phase %d: derived tail does not zero the state" % phase)
        if tau == m:
            unique += 1
            if not np.array_equal(derived, inputs):
                errors.append("phase %d: unique tail differs from the mask tail" % phase)
    return errors, unique


# CLI


def read_frame(path):
    """Lines of '<u_hex> <v_hex>', one step each, bit l = lane l."""
    u_rows, v_rows = [], []
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            u_word, v_word = (int(word, 16) for word in line.split()[:2])
            u_rows.append(u_word)
            v_rows.append(v_word)
    lanes = max(1, max(u_rows + v_rows).bit_length())
    unpack = lambda words: np.array([[(w >> l) & 1 for l in range(lanes)] for w in words], dtype=np.uint8)
    return unpack(u_rows), unpack(v_rows)


def self_check(code, frames, lanes, rng):
    errors = []
    for frame in range(frames):
        steps = int(rng.integers(1, 3 * code.m + 2 * code.t))
        u_data = rng.integers(0, 2, (steps, lanes), dtype=np.uint8)
        u, v, _ = codes.encode_frame(code, u_data, terminated=True)
        bad = check_frame(code, u, v, terminated=True)
        if bad:
            errors.append("frame %d (%d steps): %d unsatisfied checks, first %s" % (frame, steps, len(bad), bad[0]))
        flip = int(rng.integers(u.shape[0]))
        v[flip, 0] ^= 1
        if not check_frame(code, u, v, terminated=True):
            errors.append("frame %d: flipped v(%d) not seen" % (frame, flip))
    return errors


def main():
    parser = argparse.ArgumentParser(description="GF(2) checks of code tables and encoded frames.")
    parser.add_argument("codes", nargs="+", help="code folders, code.json or slot.hex files")
    parser.add_argument("--frame", help="encoded chain to check, lines of '<u_hex> <v_hex>'")
    parser.add_argument("--continuous", action="store_true", help="the frame has no tail")
    parser.add_argument("--frames", type=int, default=4, help="random frames per code for the self-check")
    parser.add_argument("--lanes", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    failed = 0
    for path in args.codes:
        code = load(path)
        if args.frame:
            u, v = read_frame(args.frame)
            bad = check_frame(code, u, v, terminated=not args.continuous)
            status = "FAIL" if bad else "ok"
            print("%-20s frame %s: %d steps, %d unsatisfied checks %s" % (code.name, args.frame, len(u), len(bad), status))
            failed += bool(bad)
            continue
        if not code.valid:
            print("%-20s skipped, invalid on purpose" % code.name)
            continue
        errors, unique = tail_errors(code)
        errors += self_check(code, args.frames, args.lanes, rng)
        status = "FAIL" if errors else "ok"
        print(
            "%-20s M=%-3d T=%-2d tails %d..%d, %d phases with a unique tail, %d frames: %s"
            % (code.name, code.m, code.t, min(code.tail), max(code.tail), unique, args.frames, status)
        )
        for error in errors[:5]:
            print("    " + error)
        failed += bool(errors)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
