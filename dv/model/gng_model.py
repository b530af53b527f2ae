#!/usr/bin/env python3
import argparse
import random
import re
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
TABLE_SV = ROOT / "rtl" / "pfc_gng_table.sv"

WORD = 0xFFFF_FFFF
FORCED = (1 << 31, 1 << 30, 1 << 29)
FILL = 5          # clock edges from a seed load to the first valid sample
MANTISSA_W = 10   # significant bits of the scale
SCALE_CUT = 11    # scale-product columns left out of the sum
BASE_SHIFT = 9    # 2^-11 times the mantissa LSB, down to 2^-4


class Table:
    """Coefficients and seed masks read from the generated package."""

    def __init__(self, path=TABLE_SV):
        text = Path(path).read_text()
        self.params = {name: int(value) for name, value in
                       re.findall(r"localparam int unsigned (\w+) = (\d+);", text)}
        base = {int(index): int(c0) for index, c0 in re.findall(r"\d+'d(\d+): result = \d+'d(\d+);", text)}
        self.coeff = {}
        for index, c1, c2 in re.findall(r"\d+'d(\d+): result = '\{\d+'d(\d+), \d+'d(\d+)\};", text):
            self.coeff[int(index)] = (base[int(index)], int(c1), int(c2))
        self.masks = {}
        for stream, mask3, mask2, mask1 in re.findall(
                r"(\d+): result = '\{32'h([0-9a-f]{8}), 32'h([0-9a-f]{8}), 32'h([0-9a-f]{8})\};", text):
            self.masks[int(stream)] = (int(mask1, 16), int(mask2, 16), int(mask3, 16))
        if not self.coeff or not self.masks:
            raise RuntimeError(f"gng_model: no table found in {path}")


def rotl(value, count):
    count %= 32
    return ((value << count) | (value >> (32 - count))) & WORD


def seeded(table, stream, seed):
    # Word 1 takes the seed rotated left by one, so that seed bit 0 lands in a bit that a step keeps
    loaded = (rotl(seed, 1), seed, seed)
    return tuple((value ^ mask) | forced for value, mask, forced in zip(loaded, table.masks[stream], FORCED))


def taus88(state):
    s1, s2, s3 = state
    s1 = (((s1 & 0xFFFF_FFFE) << 12) & WORD) ^ ((((s1 << 13) & WORD) ^ s1) >> 19)
    s2 = (((s2 & 0xFFFF_FFF8) << 4) & WORD) ^ ((((s2 << 2) & WORD) ^ s2) >> 25)
    s3 = (((s3 & 0xFFFF_FFF0) << 17) & WORD) ^ ((((s3 << 3) & WORD) ^ s3) >> 11)
    return s1, s2, s3


class Streams:
    """Uniforms of every stream after one seed load, stepped forward only."""

    def __init__(self, table, samples, seed):
        words = [seeded(table, stream, seed) for stream in range(samples)]
        self.state = tuple(np.array(column, dtype=np.uint64) for column in zip(*words))
        self.steps = 0

    def uniforms(self, index):
        if index < self.steps:
            raise ValueError(f"gng_model: uniform {index} asked after uniform {self.steps}")
        while self.steps < index:
            self.state = taus88(self.state)
            self.steps += 1
        s1, s2, s3 = self.state
        return [int(value) for value in s1 ^ s2 ^ s3]


def magnitude(table, address):
    """Unit-normal magnitude code (LSB 2^-11) of a 31-bit table address."""
    p = table.params
    octave = 31 - address.bit_length()
    normalized = (address << octave) & 0x7FFF_FFFF
    key = (normalized >> (30 - p["SUB_W"] - p["OFFSET_W"])) & ((1 << (p["SUB_W"] + p["OFFSET_W"])) - 1)
    offset = key & ((1 << p["OFFSET_W"]) - 1)
    sub = key >> p["OFFSET_W"]
    c0, c1, c2 = table.coeff.get((octave << p["SUB_W"]) | sub, (0, 0, 0))
    high = offset >> (p["OFFSET_W"] - p["HIGH_W"])
    slope = (c1 - ((c2 * high) >> p["HIGH_W"])) & ((1 << p["C1_W"]) - 1)
    product = truncated_product(slope, offset, p["OFFSET_W"], p["PRODUCT_CUT"])
    y = (c0 - (product >> p["OFFSET_W"])) & ((1 << p["C0_W"]) - 1)
    return y >> p["GUARD_W"]


def truncated_product(a, b, b_width, cut):
    """a times b without the partial products below column cut."""
    total = 0
    for bit in range(b_width):
        if (b >> bit) & 1:
            total += (a << bit) & ~((1 << cut) - 1)
    return total


def normalize(scale):
    """Mantissa, exponent and bias of a Q8.8 scale, as the shared scale register holds them."""
    exponent = 15 if scale < 2 else 16 - scale.bit_length()
    normalized = (scale << exponent) & 0xFFFF
    mantissa = (normalized >> (16 - MANTISSA_W)) + ((normalized >> (15 - MANTISSA_W)) & 1)
    mantissa = min(mantissa, (1 << MANTISSA_W) - 1)
    weight = bin(mantissa).count("1")
    bias = (((weight << SCALE_CUT) - mantissa) >> 1) + (1 << (BASE_SHIFT - 1 + exponent))
    return mantissa, exponent, bias


def sample(table, uniform, scale):
    """Output code (LSB 1/16 LLR unit) of one uniform at a Q8.8 scale."""
    mantissa, exponent, bias = normalize(scale)
    code = magnitude(table, uniform & 0x7FFF_FFFF)
    product = bias + truncated_product(code, mantissa, MANTISSA_W, SCALE_CUT)
    rounded = (product >> (BASE_SHIFT + exponent)) & 0xFFFF
    return -rounded if uniform >> 31 else rounded


class Gng:
    def __init__(self, lanes, table):
        self.table = table
        self.samples = 2 * lanes
        self.reset()

    def reset(self):
        # The generator states have no reset, and the first edge after it loads seed 0.
        self.load(0)
        self.boot = True
        self.scale = 0

    def load(self, seed):
        self.state = [seeded(self.table, stream, seed) for stream in range(self.samples)]
        self.uniforms = [[] for _ in range(self.samples)]
        self.edges = 0
        self.noise = None

    def uniform(self, stream, index):
        # Index 0 is the seeded state itself, which never reaches the output.
        values = self.uniforms[stream]
        while len(values) <= index:
            s1, s2, s3 = self.state[stream]
            values.append(s1 ^ s2 ^ s3)
            self.state[stream] = taus88(self.state[stream])
        return values[index]

    def cycle(self, rst, enable, seed_load, seed, scale):
        """Outputs seen in this cycle, then the clock edge that ends it."""
        if rst:
            self.reset()
            return False, None
        valid = bool(enable) and self.edges >= FILL
        noise = self.noise
        if seed_load or self.boot:
            self.load(seed if seed_load else 0)
            self.boot = False
        else:
            self.edges += 1
            if self.edges >= FILL - 1:
                index = self.edges - (FILL - 1)
                # The scale stage uses the scale register, loaded in the cycle before.
                self.noise = [sample(self.table, self.uniform(stream, index), self.scale)
                              for stream in range(self.samples)]
        self.scale = scale
        return valid, noise


def stimulus(rng, cycles):
    rst, enable, seed_load, seed, scale = 0, 1, 0, 0, 0x0200
    rows = []
    for cycle in range(cycles):
        roll = rng.random()
        rst = 1 if cycle in (cycles // 2, cycles // 2 + 1) else 0
        enable = 0 if roll < 0.2 else 1
        seed_load = 1 if rng.random() < 0.03 or cycle in (2, 40, 41, 150, cycles // 2 + 12) else 0
        if seed_load:
            seed = rng.choice([0, 0xFFFF_FFFF, 0x8000_0000, rng.getrandbits(32)])
        if rng.random() < 0.05:
            scale = rng.choice([0, 1, 0x0100, 0xFFFF] + [rng.getrandbits(16)] * 4)
        if cycle < 60:
            enable = 1
        rows.append((rst, enable, seed_load, seed, scale))
    return rows


def write_cases(out, table, cycles, seed):
    out.mkdir(parents=True, exist_ok=True)
    for lanes in (1, 4, 32):
        rng = random.Random(seed + lanes)
        model = Gng(lanes, table)
        lines = [f"# Generated by dv/model/gng_model.py --cases, {2 * lanes} samples per cycle"]
        for rst, enable, seed_load, seed_value, scale in stimulus(rng, cycles):
            valid, noise = model.cycle(rst, enable, seed_load, seed_value, scale)
            word = "".join(f"{value & 0xFFFF:04x}" for value in reversed(noise)) if valid else "0"
            lines.append(f"{rst} {enable} {seed_load} {seed_value:08x} {scale:04x} {int(valid)} {word}")
        (out / f"lanes{lanes}.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default=str(ROOT / "dv/tests/cases/gng"))
    parser.add_argument("--cycles", type=int, default=400)
    parser.add_argument("--seed", type=int, default=55)
    args = parser.parse_args()
    write_cases(Path(args.cases), Table(), args.cycles, args.seed)


if __name__ == "__main__":
    main()
