#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit and top-level tests of make test."""
import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
import zlib
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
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


# UNIT TESTBENCHES

def unit_sources(unit):
    folder = ROOT / "dv/unit" / unit
    bench = f"dv/unit/{unit}/tb_{unit}.sv"
    files = []
    for name in ("rtl.f", "files.f"):
        if (folder / name).exists():
            files += (folder / name).read_text().split()
    return [f for f in files if f != bench] + [bench]


def build_unit(unit, work, flags):
    out = work / "unit" / unit
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    cmd = ["verilator", *flags, "-Mdir", str(out / "obj"), "--top-module", f"tb_{unit}", "-o", "sim",
           *unit_sources(unit)]
    start = time.time()
    with open(out / "build.log", "w") as log:
        ok = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0
    return ok, time.time() - start


def run_unit(unit, work, run_flags, seed, first_seed):
    out = work / "unit" / unit / f"seed{seed}"
    out.mkdir(parents=True, exist_ok=True)
    args = [str(work / "unit" / unit / "obj" / "sim"), *run_flags,
            f"+verilator+seed+{first_seed}" if seed == 1 else f"+verilator+seed+{seed}",
            f"+verilator+coverage+file+{out / 'coverage.dat'}"]
    if seed != 1:
        args.append(f"+SEED={seed}")
    start = time.time()
    try:
        with open(out / "run.log", "w") as log:
            rc = subprocess.run(args, cwd=out, stdout=log, stderr=subprocess.STDOUT, timeout=3600).returncode
    except subprocess.TimeoutExpired:
        return False, 3600.0
    passed = rc == 0 and re.search(rf"^PASS tb_{unit}\b", (out / "run.log").read_text(), re.M) is not None
    return passed, time.time() - start


def run_gng_script(work, timeout=1800):
    """test_gng.py runs the noise generator bench many times, so each run gets its own coverage file."""
    out = work / "unit" / "pfc_gng" / "script"
    shutil.rmtree(out, ignore_errors=True)
    (out / "data").mkdir(parents=True)
    wrapper = out / "sim"
    wrapper.write_text("#!/bin/sh\n"
                       f'exec "{work / "unit/pfc_gng/obj/sim"}" "$@" '
                       f'"+verilator+coverage+file+{out / "data"}/coverage_$$.dat"\n')
    wrapper.chmod(0o755)
    start = time.time()
    try:
        with open(out / "run.log", "w") as log:
            rc = subprocess.run([sys.executable, "dv/tests/test_gng.py", "--sim", str(wrapper), "--work",
                                 str(out / "work")], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return False, time.time() - start, []
    return rc == 0, time.time() - start, sorted((out / "data").glob("coverage_*.dat"))


def unit_part(args, work, flags, results):
    units = sorted({p.parent.name for p in ROOT.glob("dv/unit/*/tb_*.sv")
                    if not args.units or p.parent.name in args.units.split()})
    seeds = {entry.split(":")[0]: int(entry.split(":")[1]) for entry in args.unit_seeds.split()}
    known = known_names()
    for unit in units:
        ok, build_seconds = build_unit(unit, work, flags)
        results["build_seconds"] += build_seconds
        if not ok:
            print(f"FAIL build tb_{unit}", flush=True)
            results["runs"].append((f"unit:{unit}", "FAIL", None, 0.0))
            continue
        runs = [1] + [s for s in range(2, seeds.get(unit, 1) + 1) if f"unit:{unit}:{s}" not in known]
        with ThreadPoolExecutor(args.jobs) as pool:
            outcomes = list(pool.map(lambda s: (s, *run_unit(unit, work, args.run_flags.split(), s, args.seed)),
                                     runs))
        for seed, passed, seconds in outcomes:
            name = f"unit:{unit}" + ("" if seed == 1 else f":{seed}")
            results["runs"].append((name, "PASS" if passed else "FAIL",
                                    work / "unit" / unit / f"seed{seed}" / "coverage.dat", seconds))
        failed = [s for s, p, _ in outcomes if not p]
        print(f"{'PASS' if not failed else 'FAIL'} tb_{unit} ({len(runs)} run(s), build {build_seconds:.0f} s"
              + (f", failed seeds {failed}" if failed else "") + ")", flush=True)
    if "pfc_gng" in units:
        passed, seconds, files = run_gng_script(work)
        print(f"{'PASS' if passed else 'FAIL'} test_gng.py ({len(files)} runs, {seconds:.0f} s)", flush=True)
        verdict = "PASS" if passed else "FAIL"
        results["runs"] += [("py:test_gng", verdict, f, seconds / max(1, len(files))) for f in files] or \
            [("py:test_gng", "FAIL", None, seconds)]


# TOP-LEVEL TESTS

def top_part(args, work, flags, results):
    builds = set(args.builds.split())
    needs = set(args.needs.split(","))
    tests = [f"sv_{r[0]}" for r in read_list(ROOT / "dv/tests/top_tests.txt") if r[1] in builds]
    tests += [r[0] for r in read_list(ROOT / "dv/tests/scenarios.txt") if r[1] in builds and r[3] in needs]
    top = work / "top"
    for name in tests:
        for old in top.glob(f"cfg_*/{name}/coverage.dat"):
            old.unlink()
    cmd = [sys.executable, "dv/scripts/run_top.py", "--build", str(top.relative_to(ROOT)),
           "--needs", args.needs, "--seed", args.seed, "--jobs", str(args.jobs), "--build-parallel", "1",
           "--verilator-flags", " ".join(flags), "--run-flags", args.run_flags,
           *(["--reuse"] if args.reuse else []), "--only", *tests]
    listing = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (work / "top.log").write_text(listing.stdout + listing.stderr)
    status = {}
    for line in listing.stdout.splitlines():
        match = re.match(r"(PASS|KNOWN|FAIL) (\S+?):?(?: \((\d+) s\))?(?:\s|$)", line)
        if match:
            status[match.group(2)] = (match.group(1), float(match.group(3) or 0))
        match = re.match(r"built (\S+) in (\d+) s", line)
        if match:
            results["build_seconds"] += float(match.group(2))
    for name in tests:
        verdict, seconds = status.get(name, ("FAIL", 0.0))
        folder = next(top.glob(f"cfg_*/{name}"), None)
        data = folder / "coverage.dat" if folder else None
        results["runs"].append((f"top:{name}", verdict, data, seconds))
        print(f"{verdict} {name} ({seconds:.0f} s)", flush=True)


# EXCLUSIONS

def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"coverage: {path.name} line {number} has no reason")
        rules.append((parts[0], parts[1], parts[2].strip()))
    return rules


def excluded_lines(path, where):
    """Line numbers of one file that a selector names: ASSERTIONS, function:NAME, class:NAME or
    lines:FIRST-LAST:CRC, where CRC is the CRC-32 of the stripped lines joined by newlines."""
    lines = path.read_text().splitlines()
    if where == "ASSERTIONS":
        start = next((i for i, line in enumerate(lines, 1) if line.strip() == "// ASSERTIONS"), None)
        return set(range(start, len(lines) + 1)) if start else set()
    kind, _, name = where.partition(":")
    if kind == "lines":
        span, _, checksum = name.partition(":")
        first, _, last = span.partition("-")
        chosen = range(int(first), int(last or first) + 1)
        text = "\n".join(lines[i - 1].strip() for i in chosen if i <= len(lines))
        if f"{zlib.crc32(text.encode()):08x}" != checksum:
            sys.exit(f"coverage: {path.relative_to(ROOT)} {where} no longer matches its text, review the exclusion")
        return set(chosen)
    if kind not in ("function", "class"):
        sys.exit(f"coverage: unknown exclusion selector {where}")
    opening = re.compile(rf"^\s*(virtual\s+)?{kind}\b.*\b{re.escape(name)}\b")
    for first, line in enumerate(lines, 1):
        if opening.match(line):
            last = next(i for i, text in enumerate(lines[first:], first + 1) if text.strip().startswith(f"end{kind}"))
            return set(range(first, last + 1))
    return set()


def exclusion_map(rules, files):
    """Excluded lines per file, and the rules that matched nothing."""
    lines = defaultdict(set)
    unused = []
    for pattern, where, reason in rules:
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
PROCEDURAL = re.compile(r"^\s*(always\w*|initial|function|task)\b", re.M)


def parse_points(path):
    """Coverage points of the RTL with instances merged: (file, line, column, type, kind) to count."""
    points = defaultdict(int)
    for line in path.read_text().splitlines():
        match = POINT.match(line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[key] += int(match.group(2))
    return points


def save_runs(path, runs):
    path.write_text("".join(f"{name}\t{verdict}\t{data or '-'}\t{seconds:.1f}\n"
                            for name, verdict, data, seconds in runs))


def load_runs(work, pattern="runs_*.tsv"):
    runs = []
    for path in sorted(work.glob(pattern)):
        for line in path.read_text().splitlines():
            name, verdict, data, seconds = line.split("\t")
            runs.append((name, verdict, None if data == "-" else Path(data), float(seconds)))
    return runs


def report(args, work):
    runs = load_runs(work)
    passing = [r for r in runs if r[1] == "PASS"]
    datas = [str(d) for _, _, d, _ in passing if d is not None and d.exists()]
    missing = [name for name, _, d, _ in passing if d is None or not d.exists()]
    failed = [name for name, verdict, _, _ in runs if verdict == "FAIL"]
    known = [name for name, verdict, _, _ in runs if verdict == "KNOWN"]
    builds = (work / "builds.txt").read_text().strip() if (work / "builds.txt").exists() else "none"
    merged = work / "merged.dat"
    if not datas:
        print("coverage: no coverage data from a passing run")
        return False
    subprocess.run(["verilator_coverage", "--write", str(merged), *datas], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)

    rtl = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.sv"))
    rules = read_exclusions(ROOT / "dv/coverage/exclusions.txt")
    excluded, unused = exclusion_map(rules, rtl)

    kept = work / "filtered.dat"
    dropped = set()
    with open(merged) as source, open(kept, "w") as sink:
        for line in source:
            match = POINT.match(line.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
                if fields.get("f") not in rtl or int(fields["l"]) in excluded[fields["f"]]:
                    if fields.get("f") in rtl:
                        dropped.add((fields["f"], fields["l"], fields.get("n"), fields["t"], fields.get("o")))
                    continue
            sink.write(line)

    annotate = work / "annotate"
    shutil.rmtree(annotate, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1", "--annotate-points",
                    str(kept)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    points = parse_points(kept)
    table = {name: {"line": [0, 0], "branch": [0, 0]} for name in rtl}
    for (name, _, _, kind, _), count in points.items():
        table[name][kind][1] += 1
        table[name][kind][0] += count > 0

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    rows = ["file                         blocks hit/total      branches hit/total    below 90%"]
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name in rtl:
        line, branch = table[name]["line"], table[name]["branch"]
        for kind in totals:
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

    summary = [
        f"top-level builds: {builds}",
        f"runs merged: {len(datas)}, failed runs left out: {len(failed)}, known issues left out: "
        f"{len(known)}, passing runs without data: {len(missing)}",
        f"points excluded by dv/coverage/exclusions.txt: {len(dropped)}",
        *(f"exclusion that matches no line: {rule}" for rule in unused),
        f"simulation time {sum(r[3] for r in runs):.0f} s over {len(runs)} runs",
        f"annotated sources: {annotate.relative_to(ROOT)}",
    ]
    text = "\n".join(rows + [""] + summary + [f"failed run: {name}" for name in failed]
                     + [f"known issue: {name}" for name in known]
                     + [f"no data: {name}" for name in missing]) + "\n"
    (work / "report.txt").write_text(text)
    print(text, end="")

    ok = not failed and not missing and not unused and line_pct >= TARGET and branch_pct >= TARGET
    print(f"coverage: {'PASS' if ok else 'FAIL'} (blocks {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"target {TARGET:.0f}% each)")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--verilator-flags", required=True)
    parser.add_argument("--run-flags", default="+verilator+rand+reset+2")
    parser.add_argument("--builds", default="32,12,128,64 4,2,32,16 1,1,16,8 4,3,64,32")
    parser.add_argument("--needs", default="enc,dec,bist")
    parser.add_argument("--unit-seeds", default="")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--plain", action="store_true", help="same runs without instrumentation, for timing")
    parser.add_argument("--units", default="", help="unit testbenches to run, all by default")
    parser.add_argument("--units-only", action="store_true")
    parser.add_argument("--top-only", action="store_true")
    parser.add_argument("--report-only", action="store_true", help="report on the data of the last runs")
    parser.add_argument("--add", action="store_true", help="keep the earlier runs of tests not run again")
    parser.add_argument("--reuse", action="store_true", help="run the top-level tests on the existing builds")
    args = parser.parse_args()

    work = ROOT / args.work
    work.mkdir(parents=True, exist_ok=True)
    flags = args.verilator_flags.split() + ([] if args.plain else ["--coverage-line"])
    start = time.time()
    if not args.report_only:
        for part, runner in (("unit", unit_part), ("top", top_part)):
            if (part == "unit" and args.top_only) or (part == "top" and args.units_only):
                continue
            results = {"runs": [], "build_seconds": 0.0}
            begin = time.time()
            runner(args, work, flags, results)
            simulated = sum(run[3] for run in results["runs"])
            listing = work / f"runs_{part}.tsv"
            builds = args.builds.split()
            if args.add and listing.exists():
                names = {run[0] for run in results["runs"]}
                results["runs"] = [run for run in load_runs(work, listing.name) if run[0] not in names] \
                    + results["runs"]
                if part == "top" and (work / "builds.txt").exists():
                    builds = (work / "builds.txt").read_text().split() + builds
            save_runs(listing, results["runs"])
            if part == "top":
                (work / "builds.txt").write_text(" ".join(dict.fromkeys(builds)) + "\n")
            print(f"{part}: build time {results['build_seconds']:.0f} s, simulation time "
                  f"{simulated:.0f} s, wall time {time.time() - begin:.0f} s", flush=True)
    if args.plain:
        return 0 if all(r[1] != "FAIL" for r in load_runs(work)) else 1
    ok = report(args, work)
    points = subprocess.run([sys.executable, "dv/coverage/cover_points.py", "--work", args.work], cwd=ROOT)
    print(f"coverage: wall time {time.time() - start:.0f} s")
    return 0 if ok and points.returncode == 0 else 1


if __name__ == "__main__":
    os.environ.setdefault("TMPDIR", "/tmp")
    sys.exit(main())
