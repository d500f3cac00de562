#!/usr/bin/env python3
"""Coverage runs of the benches in Verilator, and the merged line and branch report."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

# Verilator puts the time in brackets ahead of a message from $error or an assertion
ERROR_LINE = re.compile(r"^(\[\d+\] )?(ERROR|FATAL|%Error|%Fatal)")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
RTL_SKIP = ("rtl/common/sim/*", "rtl/*_chk.sv", "rtl/*/*_chk.sv")


def run(args):
    os.makedirs(os.path.dirname(args.result), exist_ok=True)
    for stale in (args.database, args.result):
        if os.path.exists(stale):
            os.remove(stale)

    if not os.access(args.binary, os.X_OK):
        verdict = "FAIL (no Verilator build, see %s)" % args.build_log
        write_result(args, verdict)
        return

    # Each $error ends a Verilator run by default, unlike the simulator of
    # make test, so the limit is raised to let a bench reach its own summary.
    # Benches that make test starts from random values start so here. The others start
    # from ones, so that the bench's first reset is a falling edge, as the step from unknown
    # to zero is in the simulator. From zeros, units behind a clock gate saw no edge in
    # reset and kept their zeros.
    start = "2" if args.random_start else "1"
    command = [args.binary, "+seed=%s" % args.seed, "+verilator+seed+%s" % args.seed,
               "+verilator+rand+reset+%s" % start, "+verilator+error+limit+1000",
               "+verilator+coverage+file+%s" % args.database] + args.plusargs
    with open(args.log, "w") as log:
        try:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            status = None
    with open(args.log, errors="replace") as log:
        text = log.read().splitlines()

    errors = [line for line in text if ERROR_LINE.match(line)]
    passed = re.compile(r"^PASS %s seed=%s checks=[1-9][0-9]*( |$)" % (args.bench, args.seed))
    failed = re.compile(r"^FAIL %s seed=%s checks=[1-9]" % (args.bench, args.seed))
    if status is None:
        verdict = "FAIL (time-out after %d s)" % args.timeout
    elif status != 0:
        verdict = "FAIL (exit %d)" % status
    elif errors:
        verdict = "FAIL (error in log)"
    elif not any(passed.match(line) for line in text):
        verdict = "FAIL (no PASS line with checks)"
    else:
        verdict = "PASS"

    # Same known-failure rule as make test
    known = known_pattern(args.known_failures, args.bench)
    if (verdict != "PASS" and known and status is not None and errors
            and any(failed.match(line) for line in text)
            and all(re.search(known, line) for line in errors)):
        verdict = "KNOWN (doc/known_issues.rst)"

    # Runs that pass in make test but fail in Verilator only, for a reason listed with the
    # pattern that every error line must match
    waiver = coverage_waiver(args.waivers, args.bench, args.seed)
    if (verdict.startswith("FAIL") and waiver and status is not None and errors
            and all(re.search(waiver, line) for line in errors)):
        verdict = "KNOWN (Verilator only, doc/known_issues.rst)"
        # A run stopped by $fatal writes no database, and it has nothing to add
        if not os.path.isfile(args.database):
            verdict = "KNOWN (Verilator only, no database, doc/known_issues.rst)"

    if not verdict.startswith("FAIL") and not os.path.isfile(args.database) \
            and "no database" not in verdict:
        verdict = "FAIL (no coverage database)"
    write_result(args, verdict)


def known_pattern(path, bench):
    """Every pattern listed for the bench, as one alternation, as make test reads them."""
    if not os.path.isfile(path):
        return None
    patterns = []
    with open(path) as known:
        for line in known:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 2 and fields[0] == bench:
                patterns.append("(?:%s)" % fields[1])
    return "|".join(patterns) or None


def coverage_waiver(path, bench, seed):
    if not path or not os.path.isfile(path):
        return None
    with open(path) as waivers:
        for line in waivers:
            if line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 4 and fields[0] == bench and fields[1] == str(seed) and fields[3].strip():
                return fields[2]
    return None


def write_result(args, verdict):
    with open(args.result, "w") as result:
        result.write("%s %s seed=%s  %s  %s\n" % (verdict, args.bench, args.seed, args.log,
                                                 args.database))


def parse_lines(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_database(path, problems):
    points = {}
    with open(path, errors="replace") as database:
        for number, line in enumerate(database, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT_LINE.match(line)
            if not match:
                problems.append("%s:%d: unparsed line" % (path, number))
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if not {"f", "l", "t"} <= fields.keys():
                problems.append("%s:%d: point without file, line or type" % (path, number))
                continue
            name = os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else fields["f"]
            key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
                   fields.get("bin", ""))
            entry = points.setdefault(key, {"count": 0, "lines": set(), "page": fields.get("page", ""),
                                            "hier": fields.get("h", "")})
            entry["count"] += int(match.group(2))
            # An else arm without statements of its own carries no line set
            if "S" in fields:
                entry["lines"] |= parse_lines(fields["S"])
            elif fields["t"] == "line":
                entry["lines"].add(int(fields["l"]))
    return points


def read_exclusions(path, problems):
    exclusions = []
    if not os.path.isfile(path):
        problems.append("exclusion file %s missing" % path)
        return exclusions
    with open(path) as source:
        for number, line in enumerate(source, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2 or len(fields[1].split()) < 3:
                problems.append("%s:%d: exclusion without a written reason" % (path, number))
                continue
            pattern, _, span = fields[0].partition(":")
            lines = parse_lines(span) if span else None
            exclusions.append({"pattern": pattern, "lines": lines, "reason": fields[1],
                               "where": "%s:%d" % (path, number), "used": 0})
    return exclusions


def excluded(exclusions, name, lines):
    for exclusion in exclusions:
        if fnmatch.fnmatch(name, exclusion["pattern"]) and (
                exclusion["lines"] is None or lines & exclusion["lines"]):
            exclusion["used"] += 1
            return True
    return False


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def read_plan_points(path, problems):
    points = []
    if not os.path.isfile(path):
        problems.append("cover point list %s missing" % path)
        return points
    with open(path) as source:
        for number, line in enumerate(source, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            label, _, names = line.partition(":")
            points.append((label.strip(), names.split(), "%s:%d" % (path, number)))
    return points


def read_known_misses(path, problems):
    """Cover properties that no run reaches yet, each with its reason."""
    known = {}
    if not path or not os.path.isfile(path):
        return known
    with open(path) as source:
        for number, line in enumerate(source, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2 or len(fields[1].split()) < 3:
                problems.append("%s:%d: known miss without a written reason" % (path, number))
                continue
            known[fields[0]] = fields[1]
    return known


def read_sources(build):
    """RTL files that Verilator read for any bench, from its timestamp lists."""
    files = set()
    for listing in glob.glob(os.path.join(build, "*", "obj", "*__verFiles.dat")):
        with open(listing, errors="replace") as source:
            for line in source:
                if line.startswith("S "):
                    name = line.rstrip().rsplit('"', 2)[-2]
                    name = os.path.relpath(name) if os.path.isabs(name) else os.path.normpath(name)
                    if name.startswith("rtl/"):
                        files.add(name)
    return files


def report(args):
    os.makedirs(args.build, exist_ok=True)
    problems = []
    results = []
    for path in args.results:
        if not os.path.isfile(path):
            problems.append("run without a result: %s" % path)
            continue
        with open(path) as result:
            line = result.readline().strip()
        results.append(line)
        if not (line.startswith("PASS ") or line.startswith("KNOWN ")):
            problems.append("run failed: %s" % line)
    if not args.results:
        problems.append("no run found")

    usable = []
    for line in results:
        if (line.startswith("PASS ") or line.startswith("KNOWN ")) and "no database" not in line:
            database = line.split()[-1]
            if os.path.isfile(database):
                usable.append(database)
            else:
                problems.append("coverage database missing: %s" % database)

    merged = os.path.join(args.build, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    points = {}
    if usable:
        status = subprocess.run(["verilator_coverage", "--write", merged] + usable,
                                capture_output=True, text=True)
        if status.returncode != 0 or not os.path.isfile(merged):
            problems.append("verilator_coverage merge failed: %s" % status.stderr.strip())
        else:
            subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.build, "merged.info"),
                            merged], capture_output=True)
            annotated = os.path.join(args.build, "annotated")
            subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                            merged], capture_output=True)
            points = read_database(merged, problems)
    else:
        problems.append("no coverage database to merge")

    exclusions = read_exclusions(args.exclusions, problems)

    # Line and branch figures of the RTL, instances merged
    rtl_files = sorted(path for path in glob.glob("rtl/**/*.sv", recursive=True)
                       if not any(fnmatch.fnmatch(path, skip) for skip in RTL_SKIP))
    lines = {}
    branches = {}
    user = {}
    groups = {}
    for (name, line, column, kind, label, _), entry in points.items():
        if kind == "user":
            user.setdefault((name, line, label), [0])[0] += entry["count"]
            continue
        if kind == "covergroup":
            group, _, bin_name = entry["hier"].rpartition(".")
            bins = groups.setdefault(group, {})
            bins[bin_name] = bins.get(bin_name, 0) + entry["count"]
            continue
        if name not in rtl_files or kind not in ("line", "branch"):
            continue
        if kind == "branch":
            if excluded(exclusions, name, {line}):
                continue
            key = (name, line, column, label)
            branches[key] = branches.get(key, 0) + entry["count"]
        for number in entry["lines"]:
            if excluded(exclusions, name, {number}):
                continue
            lines[(name, number)] = lines.get((name, number), 0) + entry["count"]

    # Every RTL file must be read by a bench. One that is read but holds no point
    # (instances and continuous assignments only) is listed, and one that no bench
    # reads fails the run unless an exclusion says why.
    read = read_sources(args.build)
    measured = {name for name, _ in lines} | {key[0] for key in branches}
    measured |= {key[0] for key in points if key[0] in rtl_files}
    structural = []
    for name in rtl_files:
        if name in measured or excluded(exclusions, name, set()):
            continue
        if name in read:
            structural.append(name)
        else:
            problems.append("no bench reads %s" % name)

    for exclusion in exclusions:
        if not exclusion["used"]:
            problems.append("%s: exclusion %s matches nothing" % (exclusion["where"], exclusion["pattern"]))

    units = {}
    for (name, _), count in lines.items():
        unit = units.setdefault(unit_of(name), [0, 0, 0, 0])
        unit[1] += 1
        unit[0] += count > 0
    for (name, *_), count in branches.items():
        unit = units.setdefault(unit_of(name), [0, 0, 0, 0])
        unit[3] += 1
        unit[2] += count > 0

    out = []
    out.append("Line and branch coverage of the RTL (make coverage), %d runs merged" % len(usable))
    out.append("")
    out.append("%-8s %17s %8s %17s %8s" % ("unit", "lines hit/total", "lines", "branches hit/total",
                                           "branches"))
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        out.append("%-8s %17s %7.1f%% %18s %7.1f%%" % (unit, "%d/%d" % (figures[0], figures[1]),
                                                      percent(figures[0], figures[1]),
                                                      "%d/%d" % (figures[2], figures[3]),
                                                      percent(figures[2], figures[3])))
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    out.append("%-8s %17s %7.1f%% %18s %7.1f%%" % ("total", "%d/%d" % (total[0], total[1]), line_total,
                                                  "%d/%d" % (total[2], total[3]), branch_total))
    out.append("")

    if total[1] == 0 or total[3] == 0:
        problems.append("no RTL line or branch measured")
    if line_total < args.target:
        problems.append("line coverage %.1f%% is below the target of %g%%" % (line_total, args.target))
    if branch_total < args.target:
        problems.append("branch coverage %.1f%% is below the target of %g%%" % (branch_total, args.target))

    # Files with the most missed lines and branches
    missed = {}
    for (name, _), count in lines.items():
        missed.setdefault(name, [0, 0])[0] += count == 0
    for (name, *_), count in branches.items():
        missed.setdefault(name, [0, 0])[1] += count == 0
    out.append("Files with the most missed lines and branches")
    for name, (line_miss, branch_miss) in sorted(missed.items(), key=lambda item: -sum(item[1]))[:args.holes]:
        if line_miss + branch_miss:
            out.append("  %-40s %4d lines %4d branches" % (name, line_miss, branch_miss))
    out.append("")

    # Cover properties and covergroups
    known = read_known_misses(args.known_misses, problems)
    out.append("Cover properties")
    for name, line, label in sorted(user):
        count = user[(name, line, label)][0]
        out.append("  %8d  %s  %s:%d" % (count, label, name, line))
        if count == 0 and label not in known:
            problems.append("cover property never reached: %s (%s:%d)" % (label, name, line))
    for label in sorted(known):
        counts = [user[key][0] for key in user if key[2] == label]
        if not counts:
            problems.append("known miss %s names no cover property" % label)
        elif sum(counts) > 0:
            problems.append("known miss %s is reached, so its entry goes" % label)
    out.append("")
    out.append("Covergroups")
    for group in sorted(groups):
        bins = groups[group]
        missing = sorted(bin_name for bin_name, count in bins.items() if count == 0)
        out.append("  %-40s %d/%d bins%s" % (group, len(bins) - len(missing), len(bins),
                                              ", missed " + " ".join(missing) if missing else ""))
    out.append("")

    out.append("Cover points of the test plan")
    for label, names, where in read_plan_points(args.points, problems):
        if not names:
            out.append("  not measured   %s" % label)
            problems.append("%s: test plan point not measured: %s" % (where, label))
            continue
        counts = []
        for wanted in names:
            properties = [user[key][0] for key in user if key[2] == wanted]
            bins = [count for group, found in groups.items() if group.split(".")[-1] == wanted
                    for count in found.values()]
            if properties:
                counts.append("%s=%d" % (wanted, sum(properties)))
                reached = sum(properties) > 0
            elif bins:
                hit = sum(count > 0 for count in bins)
                counts.append("%s=%d/%d bins" % (wanted, hit, len(bins)))
                reached = hit == len(bins)
            else:
                counts.append("%s=missing" % wanted)
                problems.append("%s: %s is not in the database" % (where, wanted))
                continue
            if not reached and wanted in known:
                counts[-1] += " (known miss)"
            elif not reached:
                problems.append("%s: %s not reached" % (where, wanted))
        verdict = "reached" if all(not problem.startswith(where) for problem in problems) else "MISSED"
        if verdict == "reached" and any(count.endswith("(known miss)") for count in counts):
            verdict = "KNOWN"
        out.append("  %-8s %s\n           %s" % (verdict, label, " ".join(counts)))
    out.append("")

    out.append("Known misses (%s)" % args.known_misses)
    out.extend("  %s  %s" % (label, reason) for label, reason in sorted(known.items()))
    out.append("")

    out.append("RTL files read by a bench with no coverage point in them")
    out.extend("  " + name for name in structural)
    out.append("")

    out.append("Exclusions")
    for exclusion in exclusions:
        span = "" if exclusion["lines"] is None else ":" + ",".join(str(n) for n in sorted(exclusion["lines"]))
        out.append("  %s%s  %s" % (exclusion["pattern"], span, exclusion["reason"]))
    out.append("")

    out.append("Runs")
    out.extend("  " + line for line in results)
    out.append("")
    if problems:
        out.append("FAIL coverage")
        out.extend("  " + problem for problem in problems)
    else:
        out.append("PASS coverage lines=%.1f%% branches=%.1f%%%s" % (
            line_total, branch_total,
            " known misses: %s" % " ".join(sorted(known)) if known else ""))

    text = "\n".join(out) + "\n"
    with open(os.path.join(args.build, "report.txt"), "w") as summary:
        summary.write(text)
    sys.stdout.write(text)
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    one = commands.add_parser("run")
    one.add_argument("--bench", required=True)
    one.add_argument("--seed", required=True)
    one.add_argument("--binary", required=True)
    one.add_argument("--build-log", required=True)
    one.add_argument("--database", required=True)
    one.add_argument("--log", required=True)
    one.add_argument("--result", required=True)
    one.add_argument("--timeout", type=int, default=900)
    one.add_argument("--known-failures", default="dv/known_failures")
    one.add_argument("--waivers", default="dv/coverage/known_failures")
    one.add_argument("--random-start", action="store_true")
    one.add_argument("plusargs", nargs="*")

    summary = commands.add_parser("report")
    summary.add_argument("--build", required=True)
    summary.add_argument("--target", type=float, required=True)
    summary.add_argument("--exclusions", required=True)
    summary.add_argument("--points", required=True)
    summary.add_argument("--holes", type=int, default=25)
    summary.add_argument("--known-misses", default="dv/coverage/known_misses")
    summary.add_argument("results", nargs="*")

    args = parser.parse_args()
    if args.command == "run":
        run(args)
        return 0
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
