#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL.

The mutated file is taken as gate and the original as gold, each read with
the package and the rest of the file list. By default eqy matches the two
register for register, and the proof passes only when every partition is
equivalent. A mutant that changes a reset value leaves no register match, so
--from-reset instead builds a miter of gold and gate, starts it in reset and
proves with abc pdr that the outputs agree in every later cycle.

A mutant of the tile choice in a RAM wrapper changes the design only where
two macro shapes tie for the smallest footprint, so --no-tie checks every
depth and width up to the given limits for such a tie before eqy runs.

Flops without a reset start independent on the two sides of the miter, so
a design whose outputs show one of them right after reset fails at once.
--zero-init maps memories to flops and starts every flop without a reset at
zero on both sides. pdr must learn the equality of every register pair on
its own and did not finish on the miter of pfc_rmrx in 50 minutes, so
--dprove hands the same AIG to abc dprove, which matches the registers
first.

--top proves the mutant inside an unchanged module that instantiates the
mutated one. It is needed where the mutated module has type parameters
without defaults, or where only the enclosing module ignores the changed
output.
"""
import argparse
import json
import numpy as np
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--work", default=str(ROOT / "build" / "equivalent"))
    parser.add_argument("--from-reset", action="store_true", help="sequential proof from reset, for reset-value mutants")
    parser.add_argument("--zero-init", action="store_true",
                        help="with --from-reset, start the flops and memory words without a reset at zero on both sides")
    parser.add_argument("--dprove", action="store_true",
                        help="with --from-reset, prove with abc dprove instead of sby and abc pdr")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter of the top for both sides, e.g. a smaller CFG")
    parser.add_argument("--flatten", action="store_true",
                        help="flatten both sides and map memories to words before matching")
    parser.add_argument("--nomatch", action="append", default=[], metavar="PATTERN",
                        help="nets left out of the matching on both sides")
    parser.add_argument("--changed-module-only", action="store_true",
                        help="keep the hierarchy and treat the unchanged modules below the top as black boxes")
    parser.add_argument("--top", help="enclosing module to prove at, instead of the mutated file's own")
    parser.add_argument("--no-tie", nargs=2, type=int, metavar=("DEPTH", "WIDTH"),
                        help="first check the wrapper's shapes for a footprint tie up to these sizes")
    args = parser.parse_args()

    rows = {r.split("\t")[0]: r.rstrip("\n").split("\t") for r in TABLE.read_text().splitlines()[1:]}
    ident, unit, name, line, kind, old, new, test = rows[args.mutant]
    source = (ROOT / name).read_text().splitlines(keepends=True)
    index = int(line) - 1
    if source[index].strip() != old:
        sys.exit(f"{ident}: line {line} of {name} no longer holds the mutated text")
    indent = source[index][: len(source[index]) - len(source[index].lstrip())]
    mutated = source[:index] + [indent + new + "\n"] + source[index + 1:]

    work = Path(args.work) / ident
    work.mkdir(parents=True, exist_ok=True)
    (work / "gold.sv").write_text("".join(source))
    (work / "gate.sv").write_text("".join(mutated))
    top = args.top or re.search(r"^module\s+(\w+)", "".join(source), re.M).group(1)
    files = [f for f in (ROOT / "rtl/pfc.f").read_text().split() if f != name and not f.endswith("_top.sv")
             and not f.endswith("_layout.sv")]
    common = " ".join(str(ROOT / f) for f in files)
    common += "".join(f" -G {value}" for value in args.param)
    if args.no_tie and not no_tie("".join(source), *args.no_tie):
        passed = False
    elif args.from_reset:
        passed = prove_from_reset(work, top, common, args.zero_init, args.dprove)
    else:
        passed = prove_matched(work, ident, top, common, args)
    print(f"{ident}: {'equivalent' if passed else 'not proved'}")
    sys.exit(0 if passed else 1)


def no_tie(source, depth_max, width_max):
    """True when no depth and width up to the limits has two shapes of equal least footprint."""
    tables = {}
    for table in ("SHAPE_DEPTH", "SHAPE_WIDTH", "FOOTPRINT"):
        found = re.search(table + r"\[SHAPES\]\s*=\s*'\{([^}]*)\}", source)
        if not found:
            print(f"no {table} table in the wrapper")
            return False
        tables[table] = np.array([int(value) for value in found.group(1).split(",")], dtype=np.int64)
    rows = (np.arange(1, depth_max + 1)[:, None] + tables["SHAPE_DEPTH"] - 1) // tables["SHAPE_DEPTH"]
    for width in range(1, width_max + 1):
        columns = (width + tables["SHAPE_WIDTH"] - 1) // tables["SHAPE_WIDTH"]
        cost = rows * columns * tables["FOOTPRINT"]
        tied = np.nonzero((cost == cost.min(axis=1)[:, None]).sum(axis=1) > 1)[0]
        if tied.size:
            print(f"footprint tie at depth {tied[0] + 1} and width {width}")
            return False
    print(f"no footprint tie up to depth {depth_max} and width {width_max}")
    return True


def prove_matched(work, ident, top, common, args):
    script = ""
    hierarchy = " --best-effort-hierarchy" if args.changed_module_only else ""
    for side in ("gold", "gate"):
        script += f"[{side}]\nread_slang --ignore-assertions{hierarchy} {common} {side}.sv --top {top}\nprep -top {top}\n"
        if args.flatten:
            # Memory words become registers, so that a write port without its enable is not compared.
            script += "flatten\nmemory_map\ndffunmap\nopt_clean\n"
        if args.changed_module_only:
            # The modules below the top come from the same files on both sides.
            script += "blackbox A:top %n\n"
        script += "\n"
    if args.nomatch:
        script += "[match *]\n" + "".join(f"{side}-nomatch {pattern}\n" for pattern in args.nomatch
                                         for side in ("gold", "gate")) + "\n"
    script += "[strategy sat]\nuse sat\ndepth 2\n\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n"
    (work / f"{ident}.eqy").write_text(script)
    result = subprocess.run(["eqy", "-f", "-j2", f"{ident}.eqy"], cwd=work, capture_output=True, text=True)
    print(result.stdout.strip().splitlines()[-1] if result.stdout.strip() else result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def prove_from_reset(work, top, common, zero_init=False, dprove=False):
    # MITER
    script = ""
    for side in ("gold", "gate"):
        script += (f"read_slang --ignore-assertions {common} {side}.sv --top {top}\nprep -top {top}\nflatten\n"
                   + ("memory_map\nopt_clean\nsetundef -zero -init\n" if zero_init else "") +
                   f"rename {top} {side}\ndesign -stash {side}\n")
    script += ("design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
               "miter -equiv -flatten -make_assert gold gate miter\nhierarchy -top miter\n"
               "write_rtlil miter.il\nwrite_json miter.json\n")
    (work / "miter.ys").write_text(script)
    result = subprocess.run(["yosys", "-q", "miter.ys"], cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        return False

    # RESET WRAPPER
    # The assumption binds only the first cycle, so later resets stay free inputs.
    ports = json.loads((work / "miter.json").read_text())["modules"]["miter"]["ports"]
    inputs = sorted(name for name, port in ports.items() if port["direction"] == "input")
    if "in_rst_n" not in inputs:
        print(f"{top} has no rst_n input")
        return False
    declarations = ",\n".join(f"    input [{len(ports[name]['bits']) - 1}:0] {name[3:]}" for name in inputs)
    connections = ",\n".join([f"      .{name}({name[3:]})" for name in inputs] + ["      .trigger()"])
    (work / "reset_miter.sv").write_text(
        f"module reset_miter (\n{declarations}\n);\n\n  miter u_miter (\n{connections}\n  );\n\n"
        "  always @* if ($initstate) assume (!rst_n);\n\nendmodule\n")

    # PROOF
    if dprove:
        return prove_dprove(work)
    (work / "reset.sby").write_text(
        "[options]\nmode prove\ntimeout 3600\n\n[engines]\nabc pdr\n\n[script]\nread_rtlil miter.il\n"
        "read_verilog -formal reset_miter.sv\nprep -top reset_miter\n\n[files]\nmiter.il\nreset_miter.sv\n")
    result = subprocess.run(["sby", "-f", "reset.sby"], cwd=work, capture_output=True, text=True)
    print(result.stdout.strip().splitlines()[-1] if result.stdout.strip() else result.stderr)
    return result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout


def prove_dprove(work):
    # The AIG is built as sby builds it for its abc engines.
    script = ("read_rtlil miter.il\nread_verilog -formal reset_miter.sv\nprep -top reset_miter\n"
              "hierarchy -smtcheck\nscc -select; simplemap; select -clear\nmemory_nordff\nasync2sync\n"
              "chformal -assume -early\nopt_clean\nformalff -setundef -clk2ff -ff2anyinit -hierarchy\n"
              "chformal -live -fair -cover -remove\nopt_clean\ncheck -assert\nsetundef -undriven -anyseq\n"
              "opt -fast\nflatten\nsetattr -unset keep\ndelete -output\nopt -full\ntechmap\nopt -fast\n"
              "memory_map -formal\nformalff -clk2ff -ff2anyinit\nsimplemap\ndffunmap\naigmap\nopt_clean\n"
              "write_aiger -I -B -zinit -no-startoffset miter.aig\n")
    (work / "aiger.ys").write_text(script)
    result = subprocess.run(["yosys", "-q", "aiger.ys"], cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        return False
    result = subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; fold; strash; print_stats; dprove"],
                            cwd=work, capture_output=True, text=True)
    (work / "dprove.log").write_text(result.stdout + result.stderr)
    print(result.stdout.strip().splitlines()[-1] if result.stdout.strip() else result.stderr)
    return result.returncode == 0 and "Networks are equivalent" in result.stdout


if __name__ == "__main__":
    main()
