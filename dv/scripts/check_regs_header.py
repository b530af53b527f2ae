#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Field cells without bit ranges that are understood as they stand.
FREE_TEXT = {
    'ascii "pfec"',
    "one bit per event below",
    "same layout",
    "l in cycles",
    "d_rx + l + d_out",
    "encoder latency in cycles",
    "17 counters, 4 bytes apart",
    "head record: steps",
    "head record: corrected bits",
    "head record: unsatisfied checks",
    "any value pops the head",
    "table word at tbl_addr",
    "any value clears the statistics",
}

FIELD_RE = re.compile(r"\[(\d+)(?::(\d+))?\]\s*([^,\[]+)")


def read_tables(text):
    """Return every simple table as (header cells, rows of cells)."""
    lines = text.splitlines()
    tables = []
    index = 0
    while index < len(lines):
        line = lines[index]
        if re.fullmatch(r"=+( +=+)+ *", line) and index + 2 < len(lines) \
                and lines[index + 2] == line:
            spans = [(m.start(), m.end()) for m in re.finditer(r"=+", line)]
            header = split_row(lines[index + 1], spans)
            rows = []
            index += 3
            while index < len(lines) and lines[index] != line:
                if lines[index].strip():
                    cells = split_row(lines[index], spans)
                    if cells[0] == "" and rows:
                        rows[-1] = [" ".join(filter(None, pair)) for pair in zip(rows[-1], cells)]
                    else:
                        rows.append(cells)
                index += 1
            tables.append((header, rows))
        index += 1
    return tables


def split_row(line, spans):
    cells = []
    for number, (start, _) in enumerate(spans):
        end = spans[number + 1][0] if number + 1 < len(spans) else len(line)
        cells.append(line[start:end].strip())
    return cells


def find_table(tables, first_cells):
    for header, rows in tables:
        if header[:len(first_cells)] == first_cells:
            return rows
    raise SystemExit(f"table with header {first_cells} not found")


def find_tables(tables, first_cells):
    rows = [row for header, table in tables if header[:len(first_cells)] == first_cells
            for row in table]
    if not rows:
        raise SystemExit(f"table with header {first_cells} not found")
    return rows


def symbol(name):
    name = re.sub(r"\([^)]*\)", "", name)
    return re.sub(r"[^A-Za-z0-9]+", "_", name.strip()).strip("_").upper()


def parse_fields(cell):
    if ":" in cell.split("[")[0]:
        cell = cell.split(":", 1)[1]
    fields = []
    for match in FIELD_RE.finditer(cell):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        fields.append((symbol(match.group(3)), high, low))
    return fields


def read_header(path):
    values = {}
    functions = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?\s+(.+?)\s*(/\*.*)?$", line)
        if not match or match.group(1).endswith("_H"):
            continue
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]?[lL]?\b", r"\1", match.group(4))
        if match.group(2):
            arguments = [arg.strip() for arg in match.group(3).split(",")]
            functions[match.group(1)] = (arguments, body)
        else:
            values[match.group(1)] = body
    resolved = {}

    def evaluate(name, trail=()):
        if name in resolved:
            return resolved[name]
        if name in trail:
            raise SystemExit(f"recursive macro {name}")
        expression = re.sub(r"\b([A-Z_][A-Z0-9_]*)\b",
                            lambda m: str(evaluate(m.group(1), trail + (name,))), values[name])
        resolved[name] = eval(expression, {"__builtins__": {}})
        return resolved[name]

    for name in values:
        evaluate(name)

    def call(name, *arguments):
        names, body = functions[name]
        expression = body
        for argument, value in zip(names, arguments):
            expression = re.sub(rf"\b{argument}\b", str(value), expression)
        expression = re.sub(r"\b([A-Z_][A-Z0-9_]*)\b", lambda m: str(resolved[m.group(1)]),
                            expression)
        return eval(expression, {"__builtins__": {}})

    return resolved, functions, call


class Checker:
    def __init__(self, values):
        self.values = values
        self.errors = []
        self.checked = 0

    def expect(self, name, value, where):
        self.checked += 1
        if name not in self.values:
            self.errors.append(f"{where}: {name} missing from the header")
        elif self.values[name] != value:
            self.errors.append(f"{where}: {name} is {self.values[name]:#x}, expected {value:#x}")

    def field(self, prefix, name, high, low, where):
        mask = ((1 << (high - low + 1)) - 1) << low
        self.expect(f"{prefix}_{name}_SHIFT", low, where)
        self.expect(f"{prefix}_{name}_MASK", mask, where)


def main():
    parser = argparse.ArgumentParser(
        description="Check the register header against the interface specification.")
    parser.add_argument("--spec", type=Path, default=ROOT / "doc" / "interface.rst")
    parser.add_argument("--header", type=Path, default=ROOT / "sw" / "pfc_regs.h")
    args = parser.parse_args()

    tables = read_tables(args.spec.read_text())
    values, functions, call = read_header(args.header)
    check = Checker(values)

    # Registers
    register_fields = {}
    for offset, name, access, reset, fields in find_tables(tables, ["Offset", "Name", "Access"]):
        where = f"register {name}"
        if not re.fullmatch(r"0x[0-9A-Fa-f]+", offset):
            check.errors.append(f"{where}: offset {offset!r} not understood")
            continue
        register = "COUNTERS" if name == "counters" else symbol(name)
        check.expect(f"PFC_REG_{register}", int(offset, 16), where)
        if access == "RO" and re.fullmatch(r"0x[0-9A-Fa-f]+", reset):
            check.expect(f"PFC_{register}_VALUE", int(reset, 16), where)
        if access == "RW" and re.fullmatch(r"0x[0-9A-Fa-f]+", reset):
            check.expect(f"PFC_{register}_RESET", int(reset, 16), where)
        copy = re.fullmatch(r"as (\w+)", fields)
        parsed = register_fields.get(copy.group(1), []) if copy else parse_fields(fields)
        if not parsed and fields.lower() not in FREE_TEXT:
            check.errors.append(f"{where}: fields {fields!r} not parsed")
        if fields.lower().startswith("17 counters"):
            count = re.match(r"(\d+) counters, (\d+) bytes apart", fields)
            check.expect("PFC_NUM_COUNTERS", int(count.group(1)), where)
            check.expect("PFC_COUNTER_STRIDE", int(count.group(2)), where)
        register_fields[name] = parsed
        for field, high, low in parsed:
            check.field(f"PFC_{register}", field, high, low, where)

    # Interrupts and counters
    for bit, event, counter, _ in find_table(tables, ["Bit", "Event", "Counter index"]):
        where = f"event row {bit} {event} {counter}"
        match = re.fullmatch(r"(\d+)(?: (\w+))?", counter)
        if not match:
            check.errors.append(f"{where}: counter index not parsed")
            continue
        counter_name = match.group(2) or event
        check.expect(f"PFC_CNT_{symbol(counter_name)}", int(match.group(1)), where)
        if bit != "n/a":
            if not bit.isdigit():
                check.errors.append(f"{where}: bit not parsed")
                continue
            check.expect(f"PFC_IRQ_{symbol(event)}", 1 << int(bit), where)

    # Completion status
    for bit, field, _ in find_table(tables, ["Bit", "Status field"]):
        where = f"status bit {bit} {field}"
        if not bit.isdigit():
            check.errors.append(f"{where}: bit not parsed")
            continue
        check.expect(f"PFC_STATUS_{symbol(field)}", 1 << int(bit), where)

    # Code slot words
    for index, name, fields in find_table(tables, ["Word index", "Name"]):
        where = f"slot word {name}"
        terms = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?: \+ (\d+) phi)?(?: \+ (\w))?", index)
        if not terms:
            check.errors.append(f"{where}: word index {index!r} not parsed")
            continue
        macro = f"PFC_TBL_{symbol(name)}"
        base = int(terms.group(1), 16)
        stride = int(terms.group(2)) if terms.group(2) else 0
        if terms.group(2) or terms.group(3):
            samples = [(phi, extra) for phi in (0, 1, 5) for extra in (0, 3)]
            if macro not in functions:
                check.errors.append(f"{where}: {macro}() missing from the header")
                continue
            for phi, extra in samples:
                arguments = (phi, extra) if terms.group(3) else (phi,)
                expected = base + stride * phi + (extra if terms.group(3) else 0)
                check.checked += 1
                if call(macro, *arguments) != expected:
                    check.errors.append(f"{where}: {macro}{arguments} is not {expected:#x}")
        else:
            check.expect(macro, base, where)
        parsed = parse_fields(fields)
        if not parsed and not fields.startswith("bit j is mask bit"):
            check.errors.append(f"{where}: fields {fields!r} not parsed")
        for field, high, low in parsed:
            check.field(macro, field, high, low, where)

    for error in check.errors:
        print(f"check_regs_header: {error}")
    if check.errors:
        print(f"check_regs_header: {len(check.errors)} mismatches in {check.checked} checks")
        return 1
    print(f"check_regs_header: {check.checked} checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
