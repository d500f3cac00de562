#!/usr/bin/env python3
"""Run mutants from mutants.csv, each on its own copy of the repository."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

import mutant

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
WORK = ROOT / "build" / "mutants"
WAIVERS = Path(__file__).resolve().parent / "waivers"
EQUIVALENT = Path(__file__).resolve().parent / "equivalent"
PROOFS = Path(__file__).resolve().parent / "proof"
MAX_WAIVED = 2


def read_waivers():
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split("\t", 1)
                if not reason.strip():
                    sys.exit(f"run.py: waiver of row {ident} has no reason")
                waived[ident.strip()] = reason.strip()
    if len(waived) > MAX_WAIVED:
        sys.exit(f"run.py: {len(waived)} waived rows, at most {MAX_WAIVED} allowed")
    return waived


WAIVED = read_waivers()


def read_equivalent():
    """Rows that survive their bench but are proved equivalent: id, proof file and tasks, reason."""
    rows = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, proof, reason = line.split("\t", 2)
                if not reason.strip():
                    sys.exit(f"run.py: equivalence of row {ident} has no reason")
                rows[ident.strip()] = (proof.strip(), reason.strip())
    return rows


EQUIVALENT_ROWS = read_equivalent()


def prove_equivalent(ident, timeout):
    """Run the row's equivalence proof. Only a proof that passes counts."""
    proof, _ = EQUIVALENT_ROWS[ident]
    prefix = WORK / f"proof_{ident}" / "run"
    if prefix.parent.exists():
        shutil.rmtree(prefix.parent)
    prefix.parent.mkdir(parents=True)
    command = ["sby", "-f", *proof.split(), "--prefix", str(prefix)]
    try:
        result = subprocess.run(command, cwd=PROOFS, stdin=subprocess.DEVNULL,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
    except (OSError, subprocess.TimeoutExpired):
        return "survived (proof did not finish)"
    (prefix.parent / "sby.log").write_text(result.stdout)
    if result.returncode != 0:
        return f"survived (proof exit {result.returncode})"
    return "proved equivalent"


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))


def make(tree, goal, timeout, *variables):
    command = ["make", "--no-print-directory", "-C", str(tree), goal, *variables]
    # A session of its own, so that a time-out also ends the simulator below make
    process = subprocess.Popen(command, stdin=subprocess.DEVNULL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


LINE_GONE = "line gone"


def find_line(row):
    """Line number of the row's original text in the checked-out file, or None."""
    source = ROOT / row["file"]
    if not source.is_file():
        return None
    return mutant.find_line(source.read_text().split("\n"), row)


def run_row(row, timeout):
    try:
        number = find_line(row)
    except (OSError, ValueError) as error:
        return f"{LINE_GONE} ({error})"
    if number is None:
        return LINE_GONE
    if not (ROOT / "dv" / row["bench"] / "tb.f").is_file():
        return f"not killed (bench {row['bench']} missing)"

    tree = WORK / row["id"]
    copy_tree(tree)
    source = tree / row["file"]
    source.write_text("\n".join(mutant.apply(source.read_text().split("\n"), row, number)))

    bench = row["bench"]
    status, output = make(tree, f"sim-check-{bench}", timeout)
    (tree / "build").mkdir(exist_ok=True)
    (tree / "build" / "sim-check.log").write_text(output)
    if status is None:
        return "not killed (time-out)"
    if status != 0:
        return "not killed (build error)"

    # The bench's own time-out is set past ours, so that only ours ends a hung run.
    status, output = make(tree, f"test-{bench}", timeout, "-j2", f"TEST_TIMEOUT={timeout + 60}")
    (tree / "build" / "test.log").write_text(output)
    if status is None:
        return "not killed (time-out)"
    if status != 0:
        return "killed"
    if row["id"] in EQUIVALENT_ROWS:
        return prove_equivalent(row["id"], timeout)
    return "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="space-separated units whose rows run")
    parser.add_argument("--ids", default="", help="comma-separated row ids instead of units")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per mutant")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="rows run side by side, each bench with make -j2")
    args = parser.parse_args()

    if not TABLE.exists():
        sys.exit(f"run.py: {TABLE.name} is missing")
    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle))
    ids = {item for item in args.ids.split(",") if item}
    units = set(args.units.split())
    selected = [row for row in rows if row["id"] in ids or row["unit"] in units]
    if not selected:
        print("no mutant selected (set MUTANT_UNITS or --ids)")
        print("0 killed, 0 not killed")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_row(row, args.timeout), selected))

    with open(WORK / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "file", "line", "bench", "verdict"])
        for row, verdict in zip(selected, verdicts):
            writer.writerow([row["id"], row["unit"], row["file"], row["line"], row["bench"],
                             verdict])
            print(f"{verdict:26s} #{row['id']} {row['file']}:{row['line']} ({row['bench']})")
    killed = sum(verdict == "killed" for verdict in verdicts)
    proved = [row["id"] for row, verdict in zip(selected, verdicts)
              if verdict == "proved equivalent"]
    for ident in proved:
        print(f"proved equivalent #{ident}: {EQUIVALENT_ROWS[ident][1]}")
    gone = [row["id"] for row, verdict in zip(selected, verdicts) if verdict.startswith(LINE_GONE)]
    waived = [row["id"] for row, verdict in zip(selected, verdicts)
              if verdict != "killed" and row["id"] in WAIVED and row["id"] not in gone]
    for ident in waived:
        print(f"waived #{ident}: {WAIVED[ident]}")
    # A row whose line is gone is not run. It stays a failure until the row is taken out of
    # the table and a replacement is drawn, as dv/mutants/README.rst describes.
    for ident in gone:
        print(f"line gone #{ident}: remove the row and draw a replacement (dv/mutants/README.rst)")
    missed = len(verdicts) - killed - len(proved) - len(waived) - len(gone)
    print(f"{killed} killed, {len(proved)} proved equivalent, {len(waived)} waived, "
          f"{len(gone)} line gone, {missed} not killed")
    return 0 if missed == 0 and not gone else 1


if __name__ == "__main__":
    sys.exit(main())
