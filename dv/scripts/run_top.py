#!/usr/bin/env python3
"""Build the top-level testbench per configuration and run the top-level tests.

Scenario runs are checked by the reference model on their trace. Tests listed
in dv/tests/known_issues.txt are run and reported, but do not fail the run.
"""
import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def read_list(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def probe_defines(cfg, tests, needs):
    """Test-path probes go into a build only when it runs test-path scenarios."""
    return ["-DPFC_TB_BIST"] if any(t[1] == cfg and needs.get(t[0]) == "bist" for t in tests) else []


def checker_script(case):
    """A scenario folder may name its own trace checker."""
    named = case / "checker"
    return named.read_text().strip() if named.exists() else "dv/model/check_trace.py"


def build(cfg, build_dir, verilator_flags):
    lanes, procs, m_max, t_max = cfg.split(",")
    out = build_dir / f"cfg_{lanes}_{procs}_{m_max}_{t_max}"
    out.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *verilator_flags, "-Mdir", str(out / "obj"), "--top-module", "pfc_tb_top", "-o", "sim",
           f"-DPFC_LANES={lanes}", f"-DPFC_NUM_PROC={procs}", f"-DPFC_M_MAX={m_max}", f"-DPFC_T_MAX={t_max}",
           "-f", "rtl/pfc.f", "-f", "dv/tb/files.f"]
    with open(out / "build.log", "w") as log:
        ok = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0
    return cfg, out, ok


def run(test, cfg_dir, seed, run_flags):
    name, cfg, kind, scenario = test
    out = cfg_dir / name
    out.mkdir(parents=True, exist_ok=True)
    args = [str(cfg_dir / "obj" / "sim"), *run_flags, f"+verilator+seed+{seed}"]
    if kind == "sv":
        test_name, *plusargs = scenario.split()
        plusargs = [p.replace("=dv/", f"={ROOT}/dv/") for p in plusargs]
        args += [f"+TEST={test_name}", *plusargs]
    else:
        case = ROOT / "dv" / "tests" / "cases" / scenario
        extra = (case / "args").read_text().split() if (case / "args").exists() else []
        args += ["+TEST=scenario", f"+SCENARIO={case}", f"+TRACE={out / 'trace.txt'}", *extra]
    with open(out / "run.log", "w") as log:
        rc = subprocess.run(args, cwd=out, stdout=log, stderr=subprocess.STDOUT, timeout=1800).returncode
    log_text = (out / "run.log").read_text()
    if rc != 0 or "PASS" not in log_text:
        return name, False, log_text.strip().splitlines()[-5:]
    if kind == "scenario":
        check = subprocess.run([sys.executable, checker_script(ROOT / "dv/tests/cases" / scenario),
                                str(ROOT / "dv/tests/cases" / scenario),
                                str(out / "trace.txt"), "--cfg", cfg], cwd=ROOT, capture_output=True, text=True)
        if check.returncode != 0:
            return name, False, (check.stdout + check.stderr).strip().splitlines()[-5:]
    return name, True, []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/top")
    parser.add_argument("--needs", default="enc", help="comma list of scenario groups to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", default="1")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--verilator-flags", default="")
    parser.add_argument("--run-flags", default="")
    args = parser.parse_args()

    needs = set(args.needs.split(","))
    scenarios = [r for r in read_list(ROOT / "dv/tests/scenarios.txt") if r[3] in needs]
    tests = [(f"sv_{r[0]}", r[1], "sv", " ".join(r[2:])) for r in read_list(ROOT / "dv/tests/top_tests.txt")]
    tests += [(r[0], r[1], "scenario", r[0]) for r in scenarios]
    needs_of = {r[0]: r[3] for r in scenarios}
    configs = sorted({t[1] for t in tests})
    if args.only:
        tests = [t for t in tests if t[0] in args.only]
        configs = sorted({t[1] for t in tests})
    known = {r[0]: " ".join(r[1:]) for r in read_list(ROOT / "dv/tests/known_issues.txt")} \
        if (ROOT / "dv/tests/known_issues.txt").exists() else {}

    build_dir = ROOT / args.build
    with ThreadPoolExecutor(max(1, min(len(configs), 2))) as pool:
        built = {cfg: (out, ok) for cfg, out, ok in
                 pool.map(lambda c: build(c, build_dir, args.verilator_flags.split() + probe_defines(c, tests, needs_of)),
                          configs)}
    for cfg, (out, ok) in built.items():
        if not ok:
            print(f"FAIL build {cfg}: see {out / 'build.log'}")

    runnable = [t for t in tests if built[t[1]][1]]
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda t: run(t, built[t[1]][0], args.seed, args.run_flags.split()), runnable))
    results += [(t[0], False, ["build failed"]) for t in tests if not built[t[1]][1]]

    passed = failed = 0
    for name, ok, tail in results:
        if ok:
            passed += 1
            print(f"PASS {name}" + (" (listed as a known issue; remove it from the list)" if name in known else ""))
        elif name in known:
            passed += 0
            print(f"KNOWN {name}: {known[name]}")
        else:
            failed += 1
            print(f"FAIL {name}")
            for line in tail:
                print(f"    {line}")
    known_failed = sum(1 for n, ok, _ in results if not ok and n in known)
    print(f"top: {passed} passed, {failed} failed" + (f", {known_failed} known" if known_failed else ""))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
