#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original RTL with eqy.

The mutated file is taken as gate and the original as gold, each read with
the package and the rest of the file list. The proof passes only when eqy
reports every partition equivalent.
"""
import argparse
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
    top = re.search(r"^module\s+(\w+)", "".join(source), re.M).group(1)
    files = [f for f in (ROOT / "rtl/pfc.f").read_text().split() if f != name and not f.endswith("_top.sv")
             and not f.endswith("_layout.sv")]
    common = " ".join(str(ROOT / f) for f in files)
    script = ""
    for side in ("gold", "gate"):
        script += f"[{side}]\nread_slang --ignore-assertions {common} {side}.sv --top {top}\nprep -top {top}\n\n"
    script += "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n"
    (work / f"{ident}.eqy").write_text(script)
    result = subprocess.run(["eqy", "-f", f"{ident}.eqy"], cwd=work, capture_output=True, text=True)
    print(result.stdout.strip().splitlines()[-1] if result.stdout.strip() else result.stderr)
    passed = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"{ident}: {'equivalent' if passed else 'not proved'}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
