#!/usr/bin/env python3
"""Energy figures of the small build from the power reports, against the targets."""

import argparse
import re
import sys

CLOCK_NS = 2.5
IDLE_TARGET = 0.05
MXFP4_TARGET = 0.60

TOTAL = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+%?)?\s*$")


class Unreadable(Exception):
    pass


def total_power(path):
    """Total power in watts from the first summary table of a report."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise Unreadable(f"{path}: {error.strerror}")
    for line in lines:
        match = TOTAL.match(line.strip())
        if match:
            try:
                return float(match.group(4))
            except ValueError:
                raise Unreadable(f"{path}: total not a number: {line.strip()}")
    raise Unreadable(f"{path}: no Total line")


def window(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise Unreadable(f"{path}: {error.strerror}")
    fields = {}
    for line in lines:
        words = line.split()
        if len(words) != 2 or not words[1].isdigit():
            raise Unreadable(f"{path}: line not understood: {line}")
        fields[words[0]] = int(words[1])
    for key in ("busy_cycles", "busy_macs", "busy_issue_cycles"):
        if not fields.get(key):
            raise Unreadable(f"{path}: no {key}")
    return fields


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mxfp8", required=True, help="power report of the busy MXFP8 window")
    parser.add_argument("--mxfp8-window", required=True)
    parser.add_argument("--idle", required=True, help="power report of the idle window")
    parser.add_argument("--mxfp4", required=True, help="power report of the busy MXFP4 window")
    parser.add_argument("--mxfp4-window", required=True)
    parser.add_argument("--sparse-mxfp8", required=True, help="power report of the busy sparse MXFP8 window")
    parser.add_argument("--sparse-mxfp8-window", required=True)
    parser.add_argument("--out", help="file that receives the figures as well")
    args = parser.parse_args()

    try:
        busy8 = total_power(args.mxfp8)
        idle = total_power(args.idle)
        busy4 = total_power(args.mxfp4)
        window8 = window(args.mxfp8_window)
        window4 = window(args.mxfp4_window)
        busy_sparse = total_power(args.sparse_mxfp8)
        window_sparse = window(args.sparse_mxfp8_window)
    except Unreadable as error:
        print(f"energy: FAIL, {error}")
        return 1
    if window_sparse.get("busy_sparse_cycles") != window_sparse["busy_issue_cycles"]:
        print(f"energy: FAIL, {args.sparse_mxfp8_window}: not every grid issue was sparse")
        return 1

    energy8 = busy8 * window8["busy_cycles"] * CLOCK_NS * 1e-9 / window8["busy_macs"]
    energy4 = busy4 * window4["busy_cycles"] * CLOCK_NS * 1e-9 / window4["busy_macs"]

    # Sparse MACs are those of the dense GEMM, and the figure is reported without a target
    energy_sparse = busy_sparse * window_sparse["busy_cycles"] * CLOCK_NS * 1e-9 / window_sparse["busy_macs"]
    idle_ratio = idle / busy8
    energy_ratio = energy4 / energy8
    idle_met = idle_ratio <= IDLE_TARGET
    energy_met = energy_ratio <= MXFP4_TARGET

    lines = [
        f"busy MXFP8 power {busy8 * 1e3:.3f} mW over {window8['busy_cycles']} cycles, "
        f"{window8['busy_issue_cycles']} with grid issue, {energy8 * 1e15:.3f} fJ per MAC",
        f"busy MXFP4 power {busy4 * 1e3:.3f} mW over {window4['busy_cycles']} cycles, "
        f"{window4['busy_issue_cycles']} with grid issue, {energy4 * 1e15:.3f} fJ per MAC",
        f"busy sparse MXFP8 power {busy_sparse * 1e3:.3f} mW over {window_sparse['busy_cycles']} cycles, "
        f"{window_sparse['busy_issue_cycles']} with grid issue, {energy_sparse * 1e15:.3f} fJ per dense-equivalent MAC",
        f"idle power {idle * 1e3:.3f} mW",
        f"idle / busy MXFP8 {100 * idle_ratio:.2f}% (target at most {100 * IDLE_TARGET:.0f}%) "
        f"{'MET' if idle_met else 'MISSED'}",
        f"MXFP4 / MXFP8 energy per MAC {100 * energy_ratio:.2f}% (target at most {100 * MXFP4_TARGET:.0f}%) "
        f"{'MET' if energy_met else 'MISSED'}",
        f"sparse MXFP8 / MXFP8 energy per dense-equivalent MAC {100 * energy_sparse / energy8:.2f}% (no target)",
    ]
    verdict = "PASS" if idle_met and energy_met else "FAIL"
    lines.append(f"energy: {verdict}")
    text = "\n".join(lines)
    print(text)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text + "\n")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
