#!/usr/bin/env python3
"""Build the top-level testbench per configuration and run the top-level tests.

Scenario runs are checked by the reference model on their trace. Tests listed
in dv/tests/known_issues.txt are run and reported as KNOWN, but do not fail the run.
"""
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
sys.path.insert(0, str(ROOT / "dv" / "model"))
import pfc_model  # noqa: E402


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


def build(cfg, build_dir, verilator_flags, reuse=False):
    lanes, procs, m_max, t_max = cfg.split(",")
    out = build_dir / f"cfg_{lanes}_{procs}_{m_max}_{t_max}"
    out.mkdir(parents=True, exist_ok=True)
    if reuse and (out / "obj" / "sim").exists():
        return cfg, out, True, 0.0
    cmd = ["verilator", *verilator_flags, "-Mdir", str(out / "obj"), "--top-module", "pfc_tb_top", "-o", "sim",
           f"-DPFC_LANES={lanes}", f"-DPFC_NUM_PROC={procs}", f"-DPFC_M_MAX={m_max}", f"-DPFC_T_MAX={t_max}",
           *(f"-DPFC_SPEC_{name}={pfc_model.SPEC_TIMING[name]}" for name in ("D_RX", "D_OUT", "LAT_ENC")),
           "-f", "rtl/pfc.f", "-f", "dv/tb/files.f"]
    start = time.time()
    with open(out / "build.log", "w") as log:
        ok = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0
    return cfg, out, ok, time.time() - start


def run(test, cfg_dir, seed, run_flags):
    name, cfg, kind, scenario = test
    out = cfg_dir / name
    out.mkdir(parents=True, exist_ok=True)
    (out / "coverage.dat").unlink(missing_ok=True)
    args = [str(cfg_dir / "obj" / "sim"), *run_flags, f"+verilator+seed+{seed}",
            "+verilator+coverage+file+coverage.dat"]
    if kind == "sv":
        test_name, *plusargs = scenario.split()
        plusargs = [p.replace("=dv/", f"={ROOT}/dv/") for p in plusargs]
        args += [f"+TEST={test_name}", *plusargs]
    else:
        case = Path(scenario)
        extra = (case / "args").read_text().split() if (case / "args").exists() else []
        args += ["+TEST=scenario", f"+SCENARIO={case}", f"+TRACE={out / 'trace.txt'}", *extra]
    start = time.time()
    try:
        with open(out / "run.log", "w") as log:
            rc = subprocess.run(args, cwd=out, stdout=log, stderr=subprocess.STDOUT, timeout=3600).returncode
    except subprocess.TimeoutExpired:
        return name, False, ["wall-clock time-out after 3600 s"], time.time() - start
    log_text = (out / "run.log").read_text()
    if rc != 0 or "PASS" not in log_text:
        return name, False, log_text.strip().splitlines()[-5:], time.time() - start
    if kind == "scenario":
        check = subprocess.run([sys.executable, checker_script(case), scenario, str(out / "trace.txt"),
                                "--cfg", cfg], cwd=ROOT, capture_output=True, text=True)
        (out / "check.log").write_text(check.stdout + check.stderr)
        if check.returncode != 0:
            return name, False, (check.stdout + check.stderr).strip().splitlines()[-5:], time.time() - start
    return name, True, [], time.time() - start


def regress_tests(first, last, build_dir):
    """Random scenarios written by the generator, one per seed."""
    cases = build_dir / "cases"
    cases.mkdir(parents=True, exist_ok=True)
    listing = subprocess.run([sys.executable, "dv/model/gen_scenario.py", "--regress", str(first), str(last),
                              "--out", str(cases)], cwd=ROOT, capture_output=True, text=True, check=True).stdout
    return [(name, cfg, "scenario", str(cases / name)) for name, cfg in (line.split() for line in listing.splitlines())]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/top")
    parser.add_argument("--needs", default="enc", help="comma list of scenario groups to run")
    parser.add_argument("--scenarios-only", action="store_true", help="leave out the SystemVerilog tests")
    parser.add_argument("--regress", type=int, nargs=2, metavar=("FIRST", "LAST"),
                        help="run random scenarios of these seeds instead of the listed tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-parallel", type=int, default=2, help="builds at a time")
    parser.add_argument("--reuse", action="store_true", help="run on existing builds without rebuilding them")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--builds", nargs="*", help="run only the tests of these builds")
    parser.add_argument("--results", help="file for one line per test: name, build, verdict, run folder")
    parser.add_argument("--verilator-flags", default="")
    parser.add_argument("--run-flags", default="")
    args = parser.parse_args()

    build_dir = ROOT / args.build
    needs_of = {}
    if args.regress:
        tests = regress_tests(args.regress[0], args.regress[1], build_dir)
    else:
        needs = set(args.needs.split(","))
        scenarios = [r for r in read_list(ROOT / "dv/tests/scenarios.txt") if r[3] in needs]
        tests = [] if args.scenarios_only else \
            [(f"sv_{r[0]}", r[1], "sv", " ".join(r[2:])) for r in read_list(ROOT / "dv/tests/top_tests.txt")]
        tests += [(r[0], r[1], "scenario", str(CASES / r[0])) for r in scenarios]
        needs_of = {r[0]: r[3] for r in scenarios}
    if args.only:
        tests = [t for t in tests if t[0] in args.only]
    if args.builds:
        tests = [t for t in tests if t[1] in args.builds]
    configs = sorted({t[1] for t in tests})
    known = {r[0]: " ".join(r[1:]) for r in read_list(ROOT / "dv/tests/known_issues.txt")} \
        if (ROOT / "dv/tests/known_issues.txt").exists() else {}

    # Runs of a build start as soon as it is built
    start = time.time()
    results = []
    built_time = 0.0
    with ThreadPoolExecutor(max(1, min(len(configs), args.build_parallel))) as builders, \
            ThreadPoolExecutor(args.jobs) as runners:
        flags = {cfg: args.verilator_flags.split() + probe_defines(cfg, tests, needs_of) for cfg in configs}
        builds = [builders.submit(build, cfg, build_dir, flags[cfg], args.reuse) for cfg in configs]
        runs = []
        for done in as_completed(builds):
            cfg, out, ok, seconds = done.result()
            built_time = max(built_time, time.time() - start)
            mine = [t for t in tests if t[1] == cfg]
            if not ok:
                print(f"FAIL build {cfg}: see {out / 'build.log'}", flush=True)
                results += [(t[0], False, ["build failed"], 0.0) for t in mine]
                continue
            print(f"built {cfg} in {seconds:.0f} s", flush=True)
            runs += [runners.submit(run, t, out, args.seed, args.run_flags.split()) for t in mine]
        for done in as_completed(runs):
            results.append(done.result())
            name, ok, _, seconds = results[-1]
            print(f"{'ran' if ok else 'failed'} {name} in {seconds:.0f} s", flush=True)
    order = {t[0]: i for i, t in enumerate(tests)}
    results.sort(key=lambda result: order[result[0]])

    if args.results:
        folders = {t[0]: build_dir / ("cfg_" + t[1].replace(",", "_")) / t[0] for t in tests}
        cfgs = {t[0]: t[1] for t in tests}
        Path(args.results).parent.mkdir(parents=True, exist_ok=True)
        Path(args.results).write_text("".join(
            f"{name}\t{cfgs[name]}\t{'PASS' if ok else 'KNOWN' if name in known else 'FAIL'}\t"
            f"{folders[name]}\t{seconds:.1f}\n" for name, ok, _, seconds in results))

    passed = failed = known_failed = 0
    for name, ok, tail, seconds in results:
        if ok:
            passed += 1
            print(f"PASS {name} ({seconds:.0f} s)" + (" (listed as a known issue; remove it from the list)"
                                                       if name in known else ""))
        elif name in known:
            known_failed += 1
            print(f"KNOWN {name}: {known[name]}")
            for line in tail[-2:]:
                print(f"    {line}")
        else:
            failed += 1
            print(f"FAIL {name}")
            for line in tail:
                print(f"    {line}")
    print(f"top: {passed} passed, {failed} failed" + (f", {known_failed} known" if known_failed else "")
          + f" ({len(configs)} builds done after {built_time:.0f} s, {time.time() - start:.0f} s in all)")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
