#!/usr/bin/env python3
"""Routed results of the layout blocks from the flow's reports and logs."""
import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_cells  # noqa: E402

CELL_LIMIT = 55000
ELAPSED = re.compile(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
AREA = re.compile(r"^Design area ([\d.]+) \S+ ([\d.]+)% utilization")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
SLACK = re.compile(r"^(WC|BC) (setup|hold|setup data|hold data|recovery|removal) (?:slack (-?[\d.]+)|no path)$")
COUNT = re.compile(r"^(macros|standard cells|unrouted nets) (\d+)$")
CHECKS = [f"{corner} {check}" for corner in ("WC", "BC")
          for check in ("setup", "hold", "setup data", "hold data", "recovery", "removal")]


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text().splitlines()


def synthesized(reports, design):
    modules = unit_cells.parse(reports / "synth_stat.txt") if (reports / "synth_stat.txt").is_file() else {}
    if design not in modules:
        raise Missing(f"no cell count of {design} in {reports / 'synth_stat.txt'}")
    return unit_cells.totals(modules, design, {})


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def routed(logs, reports):
    result = {}
    for line in read(reports / "6_corners.rpt"):
        if match := SLACK.match(line):
            if match[3] is None:
                raise Missing(f"no path for {match[1]} {match[2]} in {reports / '6_corners.rpt'}")
            result[f"{match[1]} {match[2]}"] = float(match[3])
        elif match := COUNT.match(line):
            result[match[1]] = int(match[2])
        else:
            raise Missing(f"unparsed line '{line}' in {reports / '6_corners.rpt'}")
    for key in CHECKS + ["macros", "standard cells", "unrouted nets"]:
        if key not in result:
            raise Missing(f"no '{key}' in {reports / '6_corners.rpt'}")

    areas = [m for line in read(logs / "6_report.log") if (m := AREA.match(line))]
    if not areas:
        raise Missing(f"no design area in {logs / '6_report.log'}")
    result["area"] = float(areas[-1][1])
    result["utilization"] = float(areas[-1][2])

    counts = [int(m[1]) for line in read(logs / "5_2_route.log") if (m := VIOLATIONS.search(line))]
    if not counts:
        raise Missing(f"no violation count in {logs / '5_2_route.log'}")
    result["drc"] = counts[-1]

    steps = [m for log in sorted(logs.glob("[1-6]_*.log")) for line in read(log) if (m := ELAPSED.match(line))]
    result["hours"] = sum(seconds(m[1]) for m in steps) / 3600
    result["peak GB"] = max(int(m[2]) for m in steps) / 2**20
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/pnr")
    parser.add_argument("--synth", action="store_true", help="synthesized cells only")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    failed = []
    print(f"{'block':<14} {'cells':>7} {'macros':>6}" + ("" if args.synth else
          f" {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} {'area um2':>9} {'util':>5}"
          f" {'DRC':>4} {'unrouted':>8} {'hours':>5} {'peak GB':>7}"))
    for block in args.blocks:
        design = "pfc_pnr_" + block.removeprefix("pfc_")
        logs = Path(args.work) / "logs/asap7" / design / "base"
        reports = Path(args.work) / "reports/asap7" / design / "base"
        try:
            cells, macros = synthesized(reports, design)
            row = f"{block:<14} {cells:>7} {macros:>6}"
            if cells > CELL_LIMIT:
                failed.append(f"{block}: {cells} cells, above {CELL_LIMIT}")
            if not args.synth:
                r = routed(logs, reports)
                row += (f" {r['WC setup']:>9.1f} {r['WC hold']:>8.1f} {r['BC setup']:>9.1f} {r['BC hold']:>8.1f}"
                        f" {r['area']:>9.0f} {r['utilization']:>4.0f}% {r['drc']:>4} {r['unrouted nets']:>8}"
                        f" {r['hours']:>5.2f} {r['peak GB']:>7.1f}")
                for key in CHECKS:
                    if r[key] < 0:
                        failed.append(f"{block}: {key} slack {r[key]} ps")
                if r["drc"]:
                    failed.append(f"{block}: {r['drc']} DRC violations")
                if r["unrouted nets"]:
                    failed.append(f"{block}: {r['unrouted nets']} unrouted nets")
                if r["macros"] != macros:
                    failed.append(f"{block}: {r['macros']} macros placed, {macros} synthesized")
                row += (f"\n{'':<14} data paths: WC setup {r['WC setup data']:.1f}, WC hold {r['WC hold data']:.1f},"
                        f" BC setup {r['BC setup data']:.1f}, BC hold {r['BC hold data']:.1f} ps")
                row += (f"\n{'':<14} rst_n: WC recovery {r['WC recovery']:.1f}, WC removal {r['WC removal']:.1f},"
                        f" BC recovery {r['BC recovery']:.1f}, BC removal {r['BC removal']:.1f} ps")
            print(row)
        except Missing as error:
            failed.append(f"{block}: {error}")
    for line in failed:
        print(f"FAIL {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
