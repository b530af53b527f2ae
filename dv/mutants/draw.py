#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, and each line gets the
first operator of the fixed list that applies to it. Rows already in the
table are never changed; a new draw only adds rows.

With --unit, the draw takes --count rows from the listed files. With
--missing, one draw covers every RTL file of rtl/pfc.f that has mutable lines
and no row yet, --per-file rows each, half of them in control logic, and each
row gets the test that runs its file (see test_for).
"""
import argparse
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("xor-to-or", r"(?<=\s)\^(?=\s)", "|"),
    ("band-to-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-to-band", r"(?<=\s)\|(?=\s)", "&"),
    ("drop-not", r"!(?=[a-z_(])", ""),
    ("drop-invert", r"~(?=[a-z_(])", ""),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|count|last|first|fresh|tail|full|empty|en\b|we\b|push|pop|done|lock|busy|srst|if\s*\(")

# Unit of a file whose name does not start with its unit's name
UNIT_OF = {
    "pfc_bank": "pfc_dproc", "pfc_dline": "pfc_dproc", "pfc_pre_store": "pfc_dproc", "pfc_post_store": "pfc_dproc",
    "pfc_cnu": "pfc_dproc", "pfc_vnu": "pfc_dproc",
    "pfc_len_mod": "pfc_sched", "pfc_desc_q": "pfc_sched", "pfc_cmpl_q": "pfc_sched", "pfc_step_ctx": "pfc_sched",
    "pfc_synd": "pfc_dout",
    "pfc_dec_head": "pfc_dec_core",
    "pfc_prbs_step": "pfc_bist", "pfc_prbs_gen": "pfc_bist", "pfc_prbs_chk": "pfc_bist", "pfc_crc32": "pfc_bist",
    "pfc_ram_sp": "pfc_ram", "pfc_ram_1r1w": "pfc_ram",
}
UNIT_PREFIXES = ("pfc_rmrx", "pfc_sched", "pfc_tbl", "pfc_dout", "pfc_gng", "pfc_regs", "pfc_bist")

# Files that no unit testbench builds, and the packages, run this top-level scenario of the 4,2,32,16 build
TOP_SCENARIO = "small_dec_loopback"


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_checks = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        # Assertions close every module and are not design logic.
        if stripped.startswith("// ASSERTIONS") or stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if stripped.startswith("endmodule"):
            in_checks = False
        if in_checks or stripped.startswith("//") or not stripped:
            continue
        if "assert_off" in stripped:
            continue
        if re.search(r"\bassert\b|\bassume\b|\bcover\b|\$display|\$fatal|\$error|property\b", stripped):
            continue
        if re.match(r"(input|output|logic|localparam|parameter|typedef|module|import|endmodule)\b", stripped):
            continue
        yield number, text


def mutate(text):
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[: match.start()] + replacement + code[match.end():]
            return name, new_code + (("//" + comment) if comment else "")
    return None, None


def is_control(text):
    return bool(CONTROL_WORDS.search(text))


def shuffled(pool, seed):
    return subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input="\n".join(pool), capture_output=True, text=True, check=True,
    ).stdout.split()


def unit_of(name):
    stem = Path(name).stem
    if stem in UNIT_OF:
        return UNIT_OF[stem]
    return next((prefix for prefix in UNIT_PREFIXES if stem.startswith(prefix)), stem)


def benches():
    """Unit testbenches with the RTL files each builds."""
    found = {}
    for listing in sorted((ROOT / "dv" / "unit").glob("*/rtl.f")):
        bench = listing.parent.name
        if (listing.parent / f"tb_{bench}.sv").exists():
            found[bench] = [line.strip() for line in listing.read_text().splitlines() if line.strip()]
    return found


def seed_units():
    """Units that make test also runs on further seeds (UNIT_SEEDS of the Makefile)."""
    match = re.search(r"^UNIT_SEEDS\s*:=(.*)$", (ROOT / "Makefile").read_text(), re.M)
    return {entry.split(":")[0] for entry in match.group(1).split()} if match else set()


def test_for(name, unit, rows, bench_files):
    """The test of a file: a testbench named after it, else the test that most rows of its unit use, else the
    smallest testbench that builds it, else a top-level scenario. Every testbench builds the packages, so their
    functions are tested at the top level."""
    stem = Path(name).stem
    seeded = seed_units()

    def unit_test(bench):
        return f"unit-seeds UNIT={bench}" if bench in seeded else f"unit UNIT={bench}"
    if stem.endswith("_pkg"):
        return f"top {TOP_SCENARIO}"
    if stem in bench_files:
        return unit_test(stem)
    used = Counter(row[7] for row in rows if row[1] == unit)
    if used:
        return used.most_common(1)[0][0]
    building = sorted((len(files), bench) for bench, files in bench_files.items() if name in files)
    if building:
        return unit_test(building[0][1])
    return f"top {TOP_SCENARIO}"


def missing_files(rows):
    """RTL files with at least one mutable line and no row in the table."""
    listed = [line.strip() for line in (ROOT / "rtl" / "pfc.f").read_text().splitlines()
              if line.strip().endswith(".sv")]
    have = {row[2] for row in rows}
    return [name for name in listed if name not in have
            and any(mutate(text)[0] for _, text in candidate_lines(ROOT / name))]


def draw(pool, quota, seed, used):
    """Walk the shuffled pool once; quota maps file -> [control rows, data rows] still wanted."""
    picked = []
    for entry in shuffled(pool, seed):
        name, number = entry.rsplit(":", 1)
        if (name, number) in used:
            continue
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        operator, new_text = mutate(text)
        if operator is None:
            continue
        kind = 0 if is_control(text) else 1
        if quota[name][kind] == 0:
            continue
        quota[name][kind] -= 1
        picked.append((name, number, kind, text, new_text))
    return picked


def plan_missing(files, per_file):
    """Rows wanted per file: half in control logic over the whole draw, moved to the other class of the same
    file where a file has too few lines of one class."""
    quota = {}
    control_turn = 0
    for name in files:
        counts = [0, 0]
        for _, text in candidate_lines(ROOT / name):
            if mutate(text)[0]:
                counts[0 if is_control(text) else 1] += 1
        control = per_file // 2 + (per_file % 2 if control_turn % 2 == 0 else 0)
        control_turn += per_file % 2
        wanted = [control, per_file - control]
        for kind in (0, 1):
            short = max(0, wanted[kind] - counts[kind])
            wanted[kind] -= short
            wanted[1 - kind] = min(counts[1 - kind], wanted[1 - kind] + short)
        quota[name] = wanted
    return quota


def main():
    parser = argparse.ArgumentParser()
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--unit", help="draw --count rows from --files for this unit")
    mode.add_argument("--missing", action="store_true", help="draw for every RTL file with no row yet")
    parser.add_argument("--files", nargs="+")
    parser.add_argument("--count", type=int)
    parser.add_argument("--control", type=int, help="rows to take from control lines")
    parser.add_argument("--test", help="make target that must catch the fault")
    parser.add_argument("--per-file", type=int, default=2, help="rows per file with --missing")
    parser.add_argument("--seed", default="prehnite")
    parser.add_argument("--dry-run", action="store_true", help="print the rows without adding them")
    args = parser.parse_args()

    lines = TABLE.read_text().splitlines(keepends=True) if TABLE.exists() else [HEADER]
    rows = [line.rstrip("\n").split("\t") for line in lines[1:]]
    used = {(row[2], row[3]) for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    if args.missing:
        files = missing_files(rows)
        quota = plan_missing(files, args.per_file)
        bench_files = benches()
        tests = {name: test_for(name, unit_of(name), rows, bench_files) for name in files}
        units = {name: unit_of(name) for name in files}
    else:
        if not (args.files and args.count is not None and args.control is not None and args.test):
            parser.error("--unit needs --files, --count, --control and --test")
        files = args.files
        quota = {name: None for name in files}
        tests = {name: args.test for name in files}
        units = {name: args.unit for name in files}

    pool = [f"{name}:{number}" for name in files for number, _ in candidate_lines(ROOT / name)]
    if args.missing:
        picked = draw(pool, quota, args.seed, used)
        short = {name: wanted for name, wanted in quota.items() if any(wanted)}
        if short:
            sys.exit(f"draw: not enough mutable lines in {short}")
    else:
        # one quota shared by the listed files
        shared = [args.control, args.count - args.control]
        for name in files:
            quota[name] = shared
        picked = draw(pool, quota, args.seed, used)
        if any(shared):
            sys.exit(f"draw: not enough mutable lines in {args.unit}")

    added = []
    for name, number, kind, text, new_text in picked:
        added.append(f"M{next_id:02d}\t{units[name]}\t{name}\t{number}\t{('control', 'data')[kind]}\t"
                     f"{text.strip()}\t{new_text.strip()}\t{tests[name]}\n")
        next_id += 1
    if not args.dry_run:
        TABLE.write_text("".join(lines + added))
    for row in added:
        print(row, end="")
    if args.missing:
        control = sum(1 for row in added if row.split("\t")[4] == "control")
        print(f"draw: {len(added)} rows for {len(files)} files, {control} in control logic"
              + (" (dry run, table unchanged)" if args.dry_run else ""), file=sys.stderr)


if __name__ == "__main__":
    main()
