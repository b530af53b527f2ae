#!/usr/bin/env python3
"""Processor links between the routed decoder head and processor blocks, timed together in OpenSTA."""
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEAD = "pfc_pnr_dec_head"
PROC = "pfc_pnr_dproc"
TOP = "pfc_link_dec_core"

# Link nets of the top: name, driving instance and port, receiving instance and port
LINKS = [("link0", "u_head", "out_link", "u_proc0", "in_link"),
         ("link1", "u_proc0", "out_link", "u_proc1", "in_link")]
INSTANCES = {"u_head": HEAD, "u_proc0": PROC, "u_proc1": PROC}

SEGMENTS = 8
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", re.M)
C_SCALE = {"FF": 1.0, "PF": 1e3}
R_SCALE = {"OHM": 1e-3, "KOHM": 1.0}


class Missing(Exception):
    pass


def flow_variable(work, name):
    command = ["make", "--no-print-directory", "-s", "-C", os.environ["FLOW_HOME"],
               f"DESIGN_CONFIG={ROOT / 'syn/config.mk'}", f"WORK_HOME={work}", f"DESIGN_NAME={PROC}", f"print-{name}"]
    output = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    return output.split(":", 1)[1].split()


def results(work, design, name):
    path = work / "results/asap7" / design / "base" / name
    if not path.is_file():
        raise Missing(f"no {path}")
    return path


def ports(netlist):
    """Direction and width of every port of a netlist."""
    found = {}
    for match in PORT.finditer(netlist.read_text()):
        found[match[4]] = (match[1], abs(int(match[2]) - int(match[3])) + 1 if match[2] else 1)
    return found


def die_um(def_file):
    text = def_file.read_text()
    units = float(re.search(r"UNITS DISTANCE MICRONS (\d+)", text)[1])
    box = [float(v) for v in re.search(r"DIEAREA \( (\S+) (\S+) \) \( (\S+) (\S+) \)", text).groups()]
    return (box[2] - box[0]) / units, (box[3] - box[1]) / units


def unescape(name):
    return name.replace("\\", "")


def split_node(token):
    """Name and suffix of a node or pin token, split at its last unescaped colon."""
    for i in range(len(token) - 1, 0, -1):
        if token[i] == ":" and token[i - 1] != "\\":
            return token[:i], token[i + 1:]
    return token, None


def read_spef(path, wanted):
    """Ground capacitance and resistors of the nets in `wanted`, with names resolved and values in fF and kohm."""
    name_map = {}
    nets = {}
    c_scale = r_scale = 1.0
    net = None
    section = None
    for line in path.open():
        line = line.split("//")[0].strip()
        if not line:
            continue
        fields = line.split()
        keyword = fields[0][1:] if fields[0][:1] == "*" and fields[0][1:2].isalpha() else None
        if keyword == "I":
            if net is not None:
                net["conn"].append((resolve(fields[1], name_map, net["name"]), fields[2]))
        elif keyword == "P":
            continue
        elif keyword == "C_UNIT":
            c_scale = float(fields[1]) * C_SCALE[fields[2].upper()]
        elif keyword == "R_UNIT":
            r_scale = float(fields[1]) * R_SCALE[fields[2].upper()]
        elif keyword == "D_NET":
            name = unescape(name_map.get(fields[1], fields[1]))
            net = {"name": name, "conn": [], "cap": [], "res": []} if name in wanted else None
            if net is not None:
                nets[name] = net
        elif keyword == "END":
            net = None
        elif keyword is not None:
            section = keyword.lower()
        elif section == "name_map":
            name_map[fields[0]] = fields[1]
        elif net is None:
            continue
        elif section == "cap":
            # A coupling capacitance counts as ground capacitance on this net's node, which either node of
            # the entry can be.
            own = [node for node in (own_node(token, name_map, net) for token in fields[1:-1]) if node]
            if own:
                net["cap"].append((own[0], float(fields[-1]) * c_scale))
        elif section == "res":
            net["res"].append((resolve(fields[1], name_map, net["name"]), resolve(fields[2], name_map, net["name"]),
                               float(fields[3]) * r_scale))
    missing = sorted(set(wanted) - set(nets))
    if missing:
        raise Missing(f"{len(missing)} port nets without parasitics in {path}, first {missing[0]}")
    return nets


def own_node(token, name_map, net):
    """The resolved node of a token if it lies on `net`: its port, one of its nodes or one of its pins."""
    node = resolve(token, name_map, net["name"])
    if node[0] == "port":
        return node if unescape(name_map.get(token, token)) == net["name"] else None
    if node[0] == "node":
        return node
    return node if any(pin == node for pin, _ in net["conn"]) else None


def resolve(token, name_map, net_name):
    """('port',), ('node', index) or ('pin', instance, pin) of a token of the net `net_name`."""
    name, suffix = split_node(token)
    name = name_map.get(name, name)
    if suffix is None:
        return ("port",)
    if unescape(name) == net_name and suffix.isdigit():
        return ("node", int(suffix))
    return ("pin", name, suffix)


class NetWriter:
    """One net of the top, made of block nets that meet at their ports."""

    def __init__(self, name):
        self.name = name
        self.conn = []
        self.cap = {}
        self.res = []

    def node(self, part, node):
        if node[0] == "pin":
            return f"{part[0]}/{node[1]}:{node[2]}"
        if node[0] == "port":
            return f"{self.name}:{part[1]}"
        return f"{self.name}:{part[1] + node[1]}"

    def add(self, part, net):
        for pin, direction in net["conn"]:
            self.conn.append((self.node(part, pin), direction))
        for node, value in net["cap"]:
            key = self.node(part, node)
            self.cap[key] = self.cap.get(key, 0.0) + value
        for one, two, value in net["res"]:
            self.res.append((self.node(part, one), self.node(part, two), value))

    def wire(self, start, end, length, r_um, c_um):
        """Distributed wire between two nodes, as SEGMENTS pi sections."""
        if length == 0:
            self.res.append((start, end, 1e-6))
            return
        nodes = [start] + [f"{self.name}:{3000000 + i}" for i in range(1, SEGMENTS)] + [end]
        for one, two in zip(nodes, nodes[1:]):
            self.res.append((one, two, r_um * length / SEGMENTS))
            for node in (one, two):
                self.cap[node] = self.cap.get(node, 0.0) + c_um * length / SEGMENTS / 2

    def text(self):
        lines = [f"*D_NET {self.name} {sum(self.cap.values()):.6f}", "*CONN"]
        lines += [f"*P {pin} {direction}" if pin == self.name else f"*I {pin} {direction}" for pin, direction in self.conn]
        lines.append("*CAP")
        lines += [f"{i} {node} {value:.6f}" for i, (node, value) in enumerate(self.cap.items(), 1)]
        lines.append("*RES")
        lines += [f"{i} {one} {two} {value:.6f}" for i, (one, two, value) in enumerate(self.res, 1)]
        lines.append("*END")
        return "\n".join(lines)


SPEF_HEADER = """*SPEF "ieee 1481-1999"
*DESIGN "{top}"
*DATE "-"
*VENDOR "-"
*PROGRAM "syn/pnr/link.py"
*VERSION "-"
*DESIGN_FLOW "NETLIST_TYPE_VERILOG"
*DIVIDER /
*DELIMITER :
*BUS_DELIMITER [ ]
*T_UNIT 1 PS
*C_UNIT 1 FF
*R_UNIT 1 KOHM
*L_UNIT 1 UH

*PORTS
clk I
"""

STA = """define_corners WC BC
foreach lib {{{wc}}} {{ read_liberty -corner WC $lib }}
foreach lib {{{bc}}} {{ read_liberty -corner BC $lib }}
read_verilog {head_v}
read_verilog {proc_v}
read_verilog {top_v}
link_design {top}
read_spef -path u_head {head_spef}
read_spef -path u_proc0 {proc_spef}
read_spef -path u_proc1 {proc_spef}
read_spef {link_spef}
create_clock -name clk -period {period} [get_ports clk]
set_propagated_clock [all_clocks]
report_parasitic_annotation
foreach {{link through}} {{link0 u_proc0/in_link* link1 u_proc1/in_link*}} {{
  foreach corner {{WC BC}} {{
    set path [lindex [find_timing_paths -through [get_pins $through] -path_delay {delay} -corner $corner -sort_by_slack -group_path_count 1] 0]
    if {{$path eq ""}} {{
      puts "LINK $link $corner {check} no path"
    }} else {{
      puts "LINK $link $corner {check} slack [format %.1f [expr {{floor([get_property $path slack] * 10.0) / 10.0}}]]"
    }}
  }}
  report_checks -through [get_pins $through] -path_delay {delay} -corner {corner} -format full_clock_expanded -fields {{cap slew fanout}} -digits 1
}}
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/pnr")
    args = parser.parse_args()
    work = Path(args.work).resolve()
    out = work / "link"
    out.mkdir(parents=True, exist_ok=True)

    try:
        files = {design: {kind: results(work, design, f"6_final.{kind}") for kind in ("v", "spef", "def")}
                 for design in (HEAD, PROC)}
    except Missing as error:
        print(f"FAIL link: {error}")
        return 1
    block_ports = {design: ports(files[design]["v"]) for design in (HEAD, PROC)}
    widths = {block_ports[design].get(port, (None, None))[1]
              for design, port in ((HEAD, "out_link"), (PROC, "in_link"), (PROC, "out_link"))}
    if len(widths) != 1 or None in widths:
        print(f"FAIL link: link ports differ between the blocks ({widths})")
        return 1
    width = block_ports[PROC]["in_link"][1]

    # TOP NETLIST
    # The head and both processors abut in a row, and the clock reaches the three clk pins at once. Every other
    # block port becomes a top port without constraints, so that no path starts or ends there.
    connections = {"u_head": {"clk": "clk", "out_link": "link0"},
                   "u_proc0": {"clk": "clk", "in_link": "link0", "out_link": "link1"},
                   "u_proc1": {"clk": "clk", "in_link": "link1"}}
    top_ports = {"clk": ("input", 1)}
    for inst, design in INSTANCES.items():
        for port, (direction, bits) in block_ports[design].items():
            if port not in connections[inst]:
                connections[inst][port] = f"{inst}_{port}"
                top_ports[f"{inst}_{port}"] = (direction, bits)
    top_v = out / f"{TOP}.v"
    top_v.write_text(f"module {TOP} ({', '.join(top_ports)});\n"
                     + "".join(f"  {direction} " + (f"[{bits - 1}:0] " if bits > 1 else "") + f"{port};\n"
                               for port, (direction, bits) in top_ports.items())
                     + "".join(f"  wire [{width - 1}:0] {net};\n" for net in ("link0", "link1"))
                     + "".join(f"  {INSTANCES[inst]} {inst} ("
                               + ", ".join(f".{port}({net})" for port, net in pins.items()) + ");\n"
                               for inst, pins in connections.items())
                     + "endmodule\n")

    # LINK PARASITICS
    # Setup is timed with the longest wire that two abutting blocks can need, and hold with none.
    sdc = (ROOT / "syn" / "constraint.sdc").read_text()
    period = re.search(r"set clock_period (\S+)", sdc)[1]
    set_rc = Path(flow_variable(work, "SET_RC_TCL")[0]).read_text()
    r_um, c_um = (float(v) for v in re.search(r"set_wire_rc -signal -resistance (\S+) -capacitance (\S+)",
                                                 set_rc).groups())
    sizes = {design: die_um(files[design]["def"]) for design in (HEAD, PROC)}
    bits = [f"[{bit}]" for bit in range(width)] if width > 1 else [""]
    try:
        head_nets = read_spef(files[HEAD]["spef"], {f"out_link{bit}" for bit in bits} | {"clk"})
        proc_nets = read_spef(files[PROC]["spef"],
                              {f"{port}{bit}" for port in ("in_link", "out_link") for bit in bits} | {"clk"})
    except Missing as error:
        print(f"FAIL link: {error}")
        return 1
    nets = {HEAD: head_nets, PROC: proc_nets}
    lengths = {}
    for corner, name in (("max", "link_max.spef"), ("min", "link_min.spef")):
        blocks = [SPEF_HEADER.format(top=TOP)]
        clock = NetWriter("clk")
        clock.conn.append(("clk", "I"))
        for number, inst in enumerate(INSTANCES, 1):
            clock.add((inst, number * 1000000), nets[INSTANCES[inst]]["clk"])
            clock.wire("clk", f"clk:{number * 1000000}", 0, r_um, c_um)
        blocks.append(clock.text())
        for net, driver, out_port, receiver, in_port in LINKS:
            a_w, a_h = sizes[INSTANCES[driver]]
            b_w, b_h = sizes[INSTANCES[receiver]]
            length = a_w + b_w + max(a_h, b_h) if corner == "max" else 0.0
            lengths[net] = max(lengths.get(net, 0.0), length)
            for bit in bits:
                writer = NetWriter(f"{net}{bit}")
                writer.add((driver, 1000000), nets[INSTANCES[driver]][f"{out_port}{bit}"])
                writer.add((receiver, 2000000), nets[INSTANCES[receiver]][f"{in_port}{bit}"])
                writer.wire(f"{net}{bit}:1000000", f"{net}{bit}:2000000", length, r_um, c_um)
                blocks.append(writer.text())
        (out / name).write_text("\n\n".join(blocks) + "\n")

    # TIMING
    libs = {corner: " ".join(flow_variable(work, f"{corner}_LIB_FILES")) for corner in ("WC", "BC")}
    # A read_spef with -min or -max drops the block parasitics read before it, so setup and hold are two runs.
    text = ""
    status = 0
    for check, delay, corner, wire in (("setup", "max", "WC", "max"), ("hold", "min", "BC", "min")):
        script = out / f"link_{check}.tcl"
        script.write_text(STA.format(wc=libs["WC"], bc=libs["BC"], head_v=files[HEAD]["v"], proc_v=files[PROC]["v"],
                                     top_v=top_v, top=TOP, head_spef=files[HEAD]["spef"],
                                     proc_spef=files[PROC]["spef"], link_spef=out / f"link_{wire}.spef",
                                     period=period, check=check, delay=delay, corner=corner))
        log = out / f"link_{check}.log"
        with log.open("w") as handle:
            run = subprocess.run(["sta", "-no_splash", "-exit", str(script)], stdout=handle, stderr=subprocess.STDOUT)
        status = status or run.returncode
        text += log.read_text()
    slacks = re.findall(r"^LINK (\S+) (\S+) (\S+) (?:slack (\S+)|no path)$", text, re.M)
    # A block port net that the reader cannot find is either replaced by the link parasitics or off every link
    # path. Any other parasitics warning, and every error, fails the check.
    names = {port for design in block_ports for port in block_ports[design]}
    warnings = []
    for line in text.splitlines():
        missing = re.search(r"\.spef line \d+, net (\S+) not found", line)
        if line.startswith("Error") or (line.startswith("Warning") and ".spef" in line
                                        and not (missing and unescape(missing[1]).split("[")[0] in names)):
            warnings.append(line)

    failed = []
    print(f"{'link':<6} {'wire um':>8} {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8}")
    for net, *_ in LINKS:
        row = {(corner, check): slack for name, corner, check, slack in slacks if name == net}
        values = [row.get(key, "") for key in (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"))]
        print(f"{net:<6} {lengths[net]:>8.1f} " + " ".join(f"{v or '-':>9}" for v in values))
        for (corner, check), value in row.items():
            if not value:
                failed.append(f"{net}: no {check} path at {corner}")
            elif float(value) < 0:
                failed.append(f"{net}: {check} slack {value} ps at {corner}")
        if len(row) != 4:
            failed.append(f"{net}: {4 - len(row)} corner checks missing")
    if status:
        failed.append(f"sta exited with {status}")
    for line in warnings:
        failed.append(f"sta: {line}")
    for line in failed:
        print(f"FAIL {line}")
    print(f"link: {out}/link_setup.log and link_hold.log")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
