#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, and each line gets the
first operator of the fixed list that applies to it. Rows already in the
table are never changed; a new draw for a unit only adds rows.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--control", type=int, required=True, help="rows to take from control lines")
    parser.add_argument("--test", required=True, help="make target that must catch the fault")
    parser.add_argument("--seed", default="prehnite")
    args = parser.parse_args()

    rows = TABLE.read_text().splitlines(keepends=True) if TABLE.exists() else [HEADER]
    used = {(r.split("\t")[2], r.split("\t")[3]) for r in rows[1:]}
    next_id = len(rows)

    pool = []
    for name in args.files:
        for number, text in candidate_lines(Path(name)):
            pool.append(f"{name}:{number}")
    shuffled = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {args.seed})"],
        input="\n".join(pool), capture_output=True, text=True, check=True,
    ).stdout.split()

    want_control = args.control
    want_data = args.count - args.control
    added = []
    for entry in shuffled:
        if want_control == 0 and want_data == 0:
            break
        name, number = entry.rsplit(":", 1)
        if (name, number) in used:
            continue
        text = Path(name).read_text().splitlines()[int(number) - 1]
        operator, new_text = mutate(text)
        if operator is None:
            continue
        is_control = bool(CONTROL_WORDS.search(text))
        if is_control and want_control > 0:
            want_control -= 1
        elif not is_control and want_data > 0:
            want_data -= 1
        else:
            continue
        kind = "control" if is_control else "data"
        added.append(f"M{next_id:02d}\t{args.unit}\t{name}\t{number}\t{kind}\t{text.strip()}\t{new_text.strip()}\t{args.test}\n")
        next_id += 1

    if want_control or want_data:
        sys.exit(f"draw: not enough mutable lines in {args.unit}")
    TABLE.write_text("".join(rows + added))
    for row in added:
        print(row, end="")


if __name__ == "__main__":
    main()
