#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A test is a make target, or "top NAME" for one top-level scenario through
dv/scripts/run_top.py with the Makefile's simulation flags. A mutant is
killed when its test prints a failure line (a cycle-watchdog stop counts). A
mutant that does not build, hits the wall-clock limit or ends its test with
any other error is reported as such and is not a kill.
The run exits non-zero when a mutant survives that the table does not waive.
"""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
WAIVERS = Path(__file__).with_name("waivers.tsv")
EQUIVALENT = Path(__file__).with_name("equivalent.tsv")
UNIT_TIMEOUT = 3600
# Failure lines of the tests: a testbench or scenario, a lint error, a proof
KILL_LINE = re.compile(r"^(FAIL |%Error|formal: .* failed$)", re.MULTILINE)
TOP_TIMEOUT = 3600


def command(test, tree):
    """Command line and wall-clock limit of a row's test, run in the mutated tree."""
    words = test.split()
    if words[0] != "top":
        return ["make", "--no-print-directory", "-C", str(tree), "BUILD=build", "JOBS=1", "UNIT_OPT_ALL=-O0",
                "SEED_STOP=1", *words], UNIT_TIMEOUT
    flags = subprocess.run(["make", "-s", "--no-print-directory", "-C", str(tree), "JOBS=1", "--eval",
                            "mutant-sim-flags: ; @echo $(SIM_FLAGS)", "mutant-sim-flags"],
                           capture_output=True, text=True, check=True).stdout.strip()
    return [sys.executable, "dv/scripts/run_top.py", "--build", "build/top", "--needs", "enc,dec,bist,sweep",
            "--scenarios-only", "--jobs", "1", "--build-parallel", "1", "--only", *words[1:],
            "--verilator-flags", flags, "--run-flags", "+verilator+rand+reset+2"], TOP_TIMEOUT


def run_one(row, work):
    ident, unit, name, line, kind, old, new, test = row
    tree = work / ident
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
    path = tree / name
    lines = path.read_text().splitlines(keepends=True)
    index = int(line) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # The line may have moved; a unique copy of its text still counts.
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            return ident, "gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    args, limit = command(test, tree)
    # The test runs in its own process group, so that a time-out also stops the simulators it started. It
    # stays in the session of the run, because a session of its own gets its own scheduler group on
    # kernels with autogroup, and the mutants would then take the CPU from the other CI targets.
    process = subprocess.Popen(args, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               process_group=0)
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return ident, "timeout"
    if process.returncode == 0:
        return ident, "survived"
    # A killed mutant's tree is removed, because a hundred built trees fill the disk.
    if "FAIL build" in output:
        return ident, "no-build"
    if "wall-clock time-out" in output:
        return ident, "timeout"
    # Only a failure line of the test itself is a kill. Any other error of the
    # run (a make error, a missing file) is reported and counts as open.
    if not KILL_LINE.search(output):
        (work / f"{ident}.log").write_text(output)
        return ident, "error"
    shutil.rmtree(tree, ignore_errors=True)
    return ident, "killed"


def bench(test):
    """The bench that a row's test builds: the unit of a unit test, else the test itself."""
    return next((word for word in test.split() if word.startswith("UNIT=")), test)


def run_all(order, work, jobs):
    """Run the rows jobs at a time, each as early in order as it may start.

    The other rows of a bench start once its first row has built the bench (or has ended). Their builds
    differ from it in one line only, so they then find nearly every object in the compiler cache. Started
    together, each would compile the whole bench cold.
    """
    first = {}
    for row in order:
        first.setdefault(bench(row[7]), row[0])
    pending = list(order)
    done = set()
    status = {}
    errors = []
    turn = threading.Condition()

    def ready(row):
        leader = first[bench(row[7])]
        unit = bench(row[7]).removeprefix("UNIT=")
        return leader in (row[0], *done) or (work / leader / "build" / "unit" / unit / "obj" / "sim").exists()

    def worker():
        while True:
            with turn:
                row = None
                while pending and row is None:
                    row = next((r for r in pending if ready(r)), None)
                    if row is None:
                        turn.wait(timeout=10)
                if row is None:
                    return
                pending.remove(row)
            try:
                status[row[0]] = run_one(row, work)[1]
            except Exception as error:
                errors.append(error)
                status[row[0]] = "error"
            with turn:
                done.add(row[0])
                turn.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only rows of these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rows = [r.rstrip("\n").split("\t") for r in TABLE.read_text().splitlines(keepends=True)[1:]]
    if args.units:
        rows = [r for r in rows if r[1] in args.units]
    if args.ids:
        rows = [r for r in rows if r[0] in args.ids]
    waived = {}
    for path, label in ((WAIVERS, "waived"), (EQUIVALENT, "equivalent")):
        if path.exists():
            for r in path.read_text().splitlines()[1:]:
                ident, reason = r.split("\t", 1)
                waived[ident] = f"{label}: {reason}"
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    # The longest tests start first: a top-level scenario with its own build, then a unit on all its seeds.
    order = sorted(rows, key=lambda r: (not r[7].startswith("top "), "unit-seeds" not in r[7]))
    status = run_all(order, work, args.jobs)
    results = [(r[0], status[r[0]]) for r in rows]
    killed = sum(1 for _, s in results if s == "killed")
    bad = 0
    for ident, status in results:
        note = ""
        if status == "survived" and ident in waived:
            note = f" ({waived[ident]})"
        elif status != "killed":
            bad += 1
        print(f"mutant {ident}: {status}{note}")
    print(f"mutants: {killed} killed, {len(results) - killed - bad} proved equivalent or waived, {bad} open")
    print(f"mutants: {len(results) - bad} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
