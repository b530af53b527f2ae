#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the runs that make test left in the build folder."""
import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0


def read_list(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def known_names():
    path = ROOT / "dv/tests/known_issues.txt"
    return {row[0] for row in read_list(path)} if path.exists() else set()


# RUNS OF MAKE TEST

def unit_runs(build, unit_seeds, known):
    """Each unit bench on seed 1, and the units of UNIT_SEEDS on their further seeds."""
    seeds = {entry.split(":")[0]: int(entry.split(":")[1]) for entry in unit_seeds.split()}
    runs = []
    for unit in sorted({p.parent.name for p in ROOT.glob("dv/unit/*/tb_*.sv")}):
        folder = build / "unit" / unit
        runs.append((f"unit:{unit}", "PASS" if (folder / "pass").exists() else "FAIL", folder / "coverage.dat"))
        for seed in range(2, seeds.get(unit, 1) + 1):
            name = f"unit:{unit}:{seed}"
            log = folder / f"seed{seed}" / "run.log"
            passed = log.exists() and re.search(rf"^PASS tb_{unit}\b", log.read_text(), re.M)
            verdict = "KNOWN" if name in known else "PASS" if passed else "FAIL"
            runs.append((name, verdict, folder / f"seed{seed}" / "coverage.dat"))
    datas = sorted((build / "gng" / "coverage").glob("coverage_*.dat"))
    runs += [(f"py:test_gng:{data.stem}", "PASS", data) for data in datas] or [("py:test_gng", "PASS", None)]
    return runs


def top_runs(build):
    """Top-level SV tests and scenarios as make top-tests listed them."""
    listing = build / "top" / "results.tsv"
    if not listing.exists():
        return [("top", "FAIL", None)], []
    runs, builds = [], []
    for number, line in enumerate(listing.read_text().splitlines(), 1):
        fields = line.split("\t")
        if len(fields) != 5 or fields[2] not in ("PASS", "FAIL", "KNOWN"):
            sys.exit(f"coverage: cannot parse {listing} line {number}")
        name, cfg, verdict, folder, _ = fields
        runs.append((f"top:{name}", verdict, Path(folder) / "coverage.dat"))
        builds.append(cfg)
    return runs, list(dict.fromkeys(builds))


# EXCLUSIONS

RULE = re.compile(r'^(\S+)\s+(ASSERTIONS|(?:function|class):\w+|"[^"]+"(?:\+\d+)?)\s+(\S.*)$')


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = RULE.match(line.strip())
        if not match:
            sys.exit(f"coverage: cannot parse {path.name} line {number} (file, selector and reason)")
        rules.append(match.groups())
    return rules


def excluded_lines(path, where):
    """Line numbers of one file that a selector names: ASSERTIONS, function:NAME, class:NAME, or
    "TEXT"+N, every line whose text is TEXT (spaces squeezed) with the N lines after it."""
    lines = path.read_text().splitlines()
    if where == "ASSERTIONS":
        start = next((i for i, line in enumerate(lines, 1) if line.strip() == "// ASSERTIONS"), None)
        return set(range(start, len(lines) + 1)) if start else set()
    if where.startswith('"'):
        text, _, after = where[1:].partition('"')
        count = int(after[1:]) if after else 0
        squeeze = " ".join(text.split())
        chosen = set()
        for number, line in enumerate(lines, 1):
            if " ".join(line.split()) == squeeze:
                chosen |= set(range(number, number + count + 1))
        return chosen
    kind, _, name = where.partition(":")
    opening = re.compile(rf"^\s*(virtual\s+)?{kind}\b.*\b{re.escape(name)}\b")
    for first, line in enumerate(lines, 1):
        if opening.match(line):
            last = next((i for i, text in enumerate(lines[first:], first + 1)
                         if text.strip().startswith(f"end{kind}")), None)
            if last is None:
                sys.exit(f"coverage: {path.relative_to(ROOT)} {where} has no end{kind}")
            return set(range(first, last + 1))
    return set()


def exclusion_map(rules, files):
    """Excluded lines per file, and the rules that matched nothing."""
    lines = defaultdict(set)
    unused = []
    for pattern, where, _ in rules:
        found = False
        for name in files:
            if fnmatch.fnmatch(name, pattern):
                chosen = excluded_lines(ROOT / name, where)
                lines[name] |= chosen
                found |= bool(chosen)
        if not found:
            unused.append(f"{pattern} {where}")
    return lines, unused


# REPORT

POINT = re.compile(r"^C '(.*)' (\d+)$")
HEADER = "# SystemC::Coverage-3"
KINDS = ("line", "branch")
PROCEDURAL = re.compile(r"^\s*(always\w*|initial|function|task)\b", re.M)


def point_fields(text, where):
    """Fields of one coverage line. Anything that is not a coverage line stops the report."""
    match = POINT.match(text)
    if not match:
        sys.exit(f"coverage: cannot parse {where}: {text[:80]!r}")
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    if not {"f", "l", "t"} <= fields.keys() or not fields["l"].isdigit():
        sys.exit(f"coverage: coverage point without file, line or type at {where}")
    return fields, int(match.group(2))


def check_data(path):
    """A coverage file must start with the Verilator header and hold only coverage lines."""
    lines = path.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        sys.exit(f"coverage: {path} is empty or has no coverage header")
    for number, line in enumerate(lines[1:], 2):
        point_fields(line, f"{path} line {number}")


def report(args, build, work):
    known = known_names()
    runs = unit_runs(build, args.unit_seeds, known)
    more, builds = top_runs(build)
    runs += more
    with open(work / "runs_top.tsv", "w") as listing:
        for name, verdict, data in runs:
            if name.startswith("top:"):
                listing.write(f"{name}\t{verdict}\t{data}\t0\n")

    passing = [(name, data) for name, verdict, data in runs if verdict == "PASS"]
    datas = [data for _, data in passing if data is not None and data.exists()]
    missing = [name for name, data in passing if data is None or not data.exists()]
    failed = [name for name, verdict, _ in runs if verdict == "FAIL"]
    known_runs = [name for name, verdict, _ in runs if verdict == "KNOWN"]
    if not datas:
        print("coverage: FAIL, no coverage data from a passing run")
        return False
    for data in datas:
        check_data(data)
    merged = work / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, datas)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    check_data(merged)

    rtl = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.sv"))
    rules = read_exclusions(ROOT / "dv/coverage/exclusions.txt")
    excluded, unused = exclusion_map(rules, rtl)

    kept = work / "filtered.dat"
    points = defaultdict(int)
    dropped = set()
    with open(merged) as source, open(kept, "w") as sink:
        for number, line in enumerate(source, 1):
            if number == 1:
                sink.write(line)
                continue
            fields, count = point_fields(line.rstrip("\n"), f"{merged} line {number}")
            name, row = fields["f"], int(fields["l"])
            if name not in rtl:
                continue
            key = (name, row, int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            if row in excluded[name]:
                dropped.add(key)
                continue
            if fields["t"] not in KINDS:
                sys.exit(f"coverage: unexpected point type {fields['t']!r} at {merged} line {number}")
            points[key] += count
            sink.write(line)

    annotate = work / "annotate"
    shutil.rmtree(annotate, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1",
                    "--annotate-points", str(kept)], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    table = {name: {kind: [0, 0] for kind in KINDS} for name in rtl}
    for (name, _, _, kind, _), count in points.items():
        table[name][kind][1] += 1
        table[name][kind][0] += count > 0

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    rows = ["file                         blocks hit/total      branches hit/total    below 90%"]
    totals = {kind: [0, 0] for kind in KINDS}
    for name in rtl:
        line, branch = table[name]["line"], table[name]["branch"]
        for kind in KINDS:
            totals[kind][0] += table[name][kind][0]
            totals[kind][1] += table[name][kind][1]
        if line[1] + branch[1] == 0:
            procedural = PROCEDURAL.search((ROOT / name).read_text())
            rows.append(f"{Path(name).name:28} no coverage points" + ("" if procedural else " (no procedural code)"))
            continue
        flag = pct(*line) < TARGET or pct(*branch) < TARGET
        rows.append(f"{Path(name).name:28} {line[0]:5}/{line[1]:<5} {pct(*line):5.1f}%   "
                    f"{branch[0]:5}/{branch[1]:<5} {pct(*branch):5.1f}%   {'yes' if flag else ''}")
    line_pct, branch_pct = pct(*totals["line"]), pct(*totals["branch"])
    rows.append(f"{'total':28} {totals['line'][0]:5}/{totals['line'][1]:<5} {line_pct:5.1f}%   "
                f"{totals['branch'][0]:5}/{totals['branch'][1]:<5} {branch_pct:5.1f}%")

    missed = sorted((name, row, kind) for (name, row, _, kind, _), count in points.items() if not count)
    summary = [
        f"top-level builds: {' '.join(builds) or 'none'}",
        f"runs merged: {len(datas)}, failed runs: {len(failed)}, known issues left out: {len(known_runs)}, "
        f"passing runs without data: {len(missing)}",
        f"points excluded by dv/coverage/exclusions.txt: {len(dropped)}",
        *(f"exclusion that matches no line: {rule}" for rule in unused),
        f"annotated sources: {annotate}",
        *(f"missed {kind}: {name}:{row}" for name, row, kind in missed),
    ]
    text = "\n".join(rows + [""] + summary + [f"failed run: {name}" for name in failed]
                     + [f"known issue: {name}" for name in known_runs]
                     + [f"no data: {name}" for name in missing]) + "\n"
    (work / "report.txt").write_text(text)
    print(text, end="")

    ok = not failed and not missing and not unused and line_pct >= TARGET and branch_pct >= TARGET
    print(f"coverage: {'PASS' if ok else 'FAIL'} (blocks {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"target {TARGET:.0f}% each)")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build", help="build folder of the last make test")
    parser.add_argument("--unit-seeds", default="", help="UNIT_SEEDS of the Makefile, e.g. pfc_rmrx:64")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    work = build / "coverage"
    work.mkdir(parents=True, exist_ok=True)
    ok = report(args, build, work)
    points = subprocess.run([sys.executable, "dv/coverage/cover_points.py", "--work", str(work)], cwd=ROOT)
    return 0 if ok and points.returncode == 0 else 1


if __name__ == "__main__":
    os.environ.setdefault("TMPDIR", "/tmp")
    sys.exit(main())
