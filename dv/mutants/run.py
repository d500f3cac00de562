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
    # The copy is run as a make of its own, without the options of a make above us
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    # A session of its own, so that a time-out also ends the simulator below make
    process = subprocess.Popen(command, stdin=subprocess.DEVNULL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True,
                               env=environment)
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


def run_row(row, timeout, jobs=2):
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

    # The bench's own time-out is set past ours, so that only ours ends a hung run. The
    # first failed seed kills the row, so make starts no seed after it.
    status, output = make(tree, f"test-{bench}", timeout, f"-j{jobs}", f"TEST_TIMEOUT={timeout + 60}",
                          "TEST_STOP_ON_FAIL=yes")
    (tree / "build" / "test.log").write_text(output)
    if status is None:
        return "not killed (time-out)"
    if status != 0:
        return "killed"
    if row["id"] in EQUIVALENT_ROWS:
        return prove_equivalent(row["id"], timeout)
    return "survived"


def read_rows():
    if not TABLE.exists():
        sys.exit(f"run.py: {TABLE.name} is missing")
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle))


def report(selected, verdicts):
    """Write results.csv, print the verdicts and the summary, and return the exit status."""
    WORK.mkdir(parents=True, exist_ok=True)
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="space-separated units whose rows run")
    parser.add_argument("--ids", default="", help="comma-separated row ids instead of units")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per mutant")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="rows run side by side, each bench with make -j2")
    parser.add_argument("--list", action="store_true",
                        help="print id:bench of each selected row and stop")
    parser.add_argument("--result", help="run the one selected row and write its verdict here")
    parser.add_argument("--report", nargs="*", metavar="RESULT",
                        help="summarize the verdict files of single rows instead of running")
    args = parser.parse_args()

    rows = read_rows()
    ids = {item for item in args.ids.split(",") if item}
    units = set(args.units.split())
    selected = [row for row in rows if row["id"] in ids or row["unit"] in units]

    if args.list:
        print(" ".join(f"{row['id']}:{row['bench']}" for row in selected))
        return 0

    if args.report is not None:
        if not args.report:
            print("no mutant selected (set MUTANT_UNITS or --ids)")
            print("0 killed, 0 not killed")
            return 1
        by_id = {row["id"]: row for row in rows}
        reported, verdicts = [], []
        for path in args.report:
            ident = Path(path).stem.removeprefix("row")
            if ident not in by_id:
                sys.exit(f"run.py: {path} names no row of {TABLE.name}")
            try:
                verdict = Path(path).read_text().strip()
            except OSError:
                verdict = ""
            reported.append(by_id[ident])
            verdicts.append(verdict or "not killed (no verdict)")
        return report(reported, verdicts)

    if not selected:
        print("no mutant selected (set MUTANT_UNITS or --ids)")
        print("0 killed, 0 not killed")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    if args.result:
        if len(selected) != 1:
            sys.exit("run.py: --result takes exactly one row")
        result = Path(args.result)
        result.unlink(missing_ok=True)
        try:
            # A row run by make holds one of its job slots, so its seeds run one at a time.
            verdict = run_row(selected[0], args.timeout, jobs=1)
        except Exception as error:  # a runner fault is reported as a row not killed
            verdict = f"not killed (runner error: {error})"
        result.write_text(verdict + "\n")
        return 0

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_row(row, args.timeout), selected))
    return report(selected, verdicts)


if __name__ == "__main__":
    sys.exit(main())
