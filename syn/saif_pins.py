#!/usr/bin/env python3
"""Turn net activity of a flat netlist into activity on the pins of its cells.

The simulator writes a SAIF file with the nets of the netlist's top module, while the power
analysis annotates pins of cell instances. We give every cell a plain instance name (i0, i1, ...)
in a copy of the netlist, so that no escaped name has to survive both tools, and write each
pin with the activity of the net it is connected to.
"""

import argparse
import re
import sys

CELL_START = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
NET_LINE = re.compile(r"^\((\S+) (\(T0 \d+\) \(T1 \d+\)(?: \(TX \d+\))?(?: \(TZ \d+\))? \(TC \d+\)(?: \(IG \d+\))?)\)$")
CONSTANT = re.compile(r"^\d*'[bhd][0-9a-fA-FxXzZ]+$")


def unescape(name):
    name = name.strip()
    if name.startswith("\\"):
        return name[1:]
    return name.replace("\\", "")


def saif_name(name):
    return re.sub(r"([\[\]\.\\/$])", r"\\\1", name)


def read_saif(path, scope):
    """Durations of the nets directly in the scope instance, and the header lines."""
    header = []
    nets = {}
    path_names = []
    in_net = False
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("(INSTANCE "):
                path_names.append(unescape(line.split(None, 1)[1]))
            elif line == "(NET":
                in_net = True
            elif line == ")":
                if in_net:
                    in_net = False
                elif path_names:
                    path_names.pop()
            elif in_net:
                match = NET_LINE.match(line)
                if not match:
                    raise SystemExit(f"{path}: line not understood: {line}")
                if "/".join(path_names) == scope:
                    nets[unescape(match.group(1))] = match.group(2)
            elif not path_names and line.startswith("(") and not line.startswith("(SAIFILE"):
                header.append(line)
    if not nets:
        raise SystemExit(f"{path}: no nets under {scope}")
    return header, nets


def connections(expression):
    """Net names of a pin connection, most significant bit first."""
    expression = expression.strip()
    if expression.startswith("{"):
        return [part.strip() for part in expression.strip("{} ").split(",")]
    return [expression]


def convert(netlist, saif, scope, netlist_out, saif_out):
    header, nets = read_saif(saif, scope)
    instances = 0
    pins = 0
    missing = set()
    with open(netlist) as source, open(netlist_out, "w") as named, open(saif_out, "w") as activity:
        activity.write("(SAIFILE\n")
        for line in header:
            activity.write(line + "\n")
        for part in scope.split("/"):
            activity.write(f"(INSTANCE {part}\n")
        activity.write("(NET\n")
        for name, durations in nets.items():
            if not name.startswith("_"):
                activity.write(f"({saif_name(name)} {durations})\n")
        activity.write(")\n")

        cell_pins = None
        for line in source:
            if cell_pins is None:
                match = CELL_START.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    cell_pins = []
                    named.write(f"  {match.group(1)} i{instances} (\n")
                    continue
                named.write(line)
                continue
            if line.strip() == ");":
                activity.write(f"(INSTANCE i{instances}\n(NET\n")
                for pin_name, net_list in cell_pins:
                    width = len(net_list)
                    for index, net in enumerate(net_list):
                        if CONSTANT.match(net):
                            continue
                        durations = nets.get(unescape(net))
                        if durations is None:
                            missing.add(net)
                            continue
                        bit = pin_name if width == 1 else f"{pin_name}[{width - 1 - index}]"
                        activity.write(f"({saif_name(bit)} {durations})\n")
                        pins += 1
                activity.write(")\n)\n")
                named.write(line)
                instances += 1
                cell_pins = None
                continue
            match = PIN.match(line)
            if not match:
                raise SystemExit(f"{netlist}: pin line not understood: {line.strip()}")
            cell_pins.append((match.group(1), connections(match.group(2))))
            named.write(line)
        for _ in scope.split("/"):
            activity.write(")\n")
        activity.write(")\n")
    return instances, pins, missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--saif", required=True, help="net activity from the simulator")
    parser.add_argument("--scope", required=True, help="instance of the netlist's top, as tb/dut")
    parser.add_argument("--netlist-out", required=True)
    parser.add_argument("--saif-out", required=True)
    args = parser.parse_args()
    instances, pins, missing = convert(args.netlist, args.saif, args.scope, args.netlist_out, args.saif_out)
    print(f"saif_pins: {instances} cells, {pins} pins annotated, {len(missing)} nets without activity")
    if missing or instances == 0:
        for net in sorted(missing)[:20]:
            print(f"saif_pins: no activity for net {net}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
