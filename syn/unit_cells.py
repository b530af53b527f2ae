#!/usr/bin/env python3
"""Standard cells and macros per unit from a hierarchical Yosys stat report."""
import re
import sys

SECTION = re.compile(r"^=== (.+) ===$")
COUNT = re.compile(r"^\s+(\d+)\s+(?:[-\d.eE+]+\s+)?(cells|submodules)$")
ITEM = re.compile(r"^\s+(\d+)\s+(?:[-\d.eE+]+\s+)?(\S+)$")


def parse(path):
    modules = {}
    current = None
    group = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            section = SECTION.match(line)
            if section:
                name = section.group(1)
                current = None if name == "design hierarchy" else modules.setdefault(name, {})
                group = None
                continue
            if current is None:
                continue
            count = COUNT.match(line)
            if count:
                group = count.group(2)
                continue
            item = ITEM.match(line)
            if group and item and line.startswith("   "):
                current[item.group(2)] = current.get(item.group(2), 0) + int(item.group(1))
            elif not line.strip():
                group = None
    return modules


def totals(modules, name, cache):
    if name not in cache:
        cells = 0
        macros = 0
        for kind, count in modules[name].items():
            if kind in modules:
                sub_cells, sub_macros = totals(modules, kind, cache)
                cells += count * sub_cells
                macros += count * sub_macros
            elif kind.startswith("fake"):
                macros += count
            else:
                cells += count
        cache[name] = (cells, macros)
    return cache[name]


def main(path, top):
    modules = parse(path)
    cache = {}
    # A top that only wraps another module is looked through.
    unit = top
    while True:
        children = [kind for kind in modules[unit] if kind in modules]
        own = [kind for kind in modules[unit] if kind not in modules]
        if len(children) == 1 and not own:
            unit = children[0]
        else:
            break

    print(f"{'unit':<40} {'instances':>9} {'cells':>10} {'macros':>7}")
    for kind in sorted(modules[unit]):
        if kind in modules:
            cells, macros = totals(modules, kind, cache)
            count = modules[unit][kind]
            label = kind.split("$", 1)[0]
            print(f"{label:<40} {count:>9} {count * cells:>10} {count * macros:>7}")
    own_cells = sum(count for kind, count in modules[unit].items()
                    if kind not in modules and not kind.startswith("fake"))
    print(f"{'(glue in ' + unit.split('$', 1)[0] + ')':<40} {'':>9} {own_cells:>10} {'':>7}")
    cells, macros = totals(modules, top, cache)
    print(f"{'total':<40} {'':>9} {cells:>10} {macros:>7}")


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2])
