#!/usr/bin/env python3
"""Merge identical module copies in an RTLIL file, in place.

The slang frontend gives every instance its own module, so the twelve
processors arrive as twelve copies of every unit below them. Copies that
are identical apart from their name and source attributes are merged into
the first one, from the leaves upwards, so each is synthesized once.
"""
import hashlib
import re
import sys

CELL = re.compile(r"^(\s+cell )(\S+)( .*)$")
SERIAL = re.compile(r"\$(\d+)")


def split_modules(lines):
    head = []
    modules = []
    pending = []
    current = None
    for line in lines:
        if current is None:
            if line.startswith("attribute "):
                pending.append(line)
            elif line.startswith("module "):
                current = {"name": line.split()[1], "lines": pending + [line]}
                pending = []
            else:
                head.extend(pending)
                pending = []
                head.append(line)
        else:
            current["lines"].append(line)
            if line.rstrip("\n") == "end":
                modules.append(current)
                current = None
    return head, modules, pending


def body_key(module, renamed):
    # Generated names carry serial numbers that differ between copies, so
    # they are numbered again in order of first use.
    serials = {}

    def renumber(match):
        return "$" + str(serials.setdefault(match.group(1), len(serials)))

    digest = hashlib.sha1()
    for line in module["lines"]:
        if line.startswith("module ") or line.lstrip().startswith("attribute \\src "):
            continue
        match = CELL.match(line)
        if match and match.group(2) in renamed:
            line = match.group(1) + renamed[match.group(2)] + match.group(3) + "\n"
        digest.update(SERIAL.sub(renumber, line).encode())
    base = module["name"].split("$", 1)[0]
    return base, digest.hexdigest()


def main(path):
    with open(path) as handle:
        head, modules, tail = split_modules(handle.readlines())

    renamed = {}
    while True:
        first = {}
        merged = 0
        for module in modules:
            name = module["name"]
            if name in renamed or "$" not in name:
                continue
            key = body_key(module, renamed)
            if key in first:
                renamed[name] = first[key]
                merged += 1
            else:
                first[key] = name
        if merged == 0:
            break

    kept = [module for module in modules if module["name"] not in renamed]
    with open(path, "w") as handle:
        handle.writelines(head)
        for module in kept:
            for line in module["lines"]:
                match = CELL.match(line)
                if match and match.group(2) in renamed:
                    line = match.group(1) + renamed[match.group(2)] + match.group(3) + "\n"
                handle.write(line)
        handle.writelines(tail)

    print(f"merge_modules: {len(modules)} modules, {len(renamed)} merged, {len(kept)} kept")


if __name__ == "__main__":
    main(sys.argv[1])
