#!/usr/bin/env python3
"""Draw RTL lines for mutants and add them, each with one fault, to mutants.csv."""

import argparse
import csv
import fnmatch
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path(__file__).resolve().parent / "mutants.csv"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "bench"]

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|genvar|input|output|inout|localparam|parameter|"
    r"typedef|module|endmodule|import|package|endpackage|function|endfunction|task|endtask|"
    r"begin|end|endcase|endgenerate|generate|default:|case|unique|priority|always_ff|"
    r"always_comb|always_latch|always|initial|`)\b"
)
IDENTIFIER = re.compile(r"(?<![\w'$.])([A-Za-z_]\w*)(?:\s*\[[^\]]*\]|\.\w+)*(?![\w('.]|\s*\()")
KEYWORDS = {
    "if", "else", "begin", "end", "assign", "posedge", "negedge", "or", "and", "not",
    "case", "inside", "unique", "priority", "for", "return", "signed", "unsigned",
}


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def expression_span(code):
    """Start and end of the part of a statement that is read, not written."""
    match = re.match(r"^\s*(?:end\s+)?(?:else\s+)?(?:if|while)\s*\(", code)
    if match:
        depth = 1
        for position in range(match.end(), len(code)):
            if code[position] == "(":
                depth += 1
            elif code[position] == ")":
                depth -= 1
                if depth == 0:
                    return match.end(), position
        return None
    match = re.match(r"^\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(<=|=)(?!=)", code)
    if match:
        return match.end(), len(code)
    return None


def swap_eq(code, span):
    region = code[span[0]:span[1]]
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", region)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    start = span[0] + match.start()
    return code[:start] + new + code[start + 2:]


def swap_logic(code, span):
    region = code[span[0]:span[1]]
    match = re.search(r"&&|\|\|", region)
    if not match:
        return None
    new = "||" if match.group(0) == "&&" else "&&"
    start = span[0] + match.start()
    return code[:start] + new + code[start + 2:]


def invert(code, span):
    if not re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", code):
        return None
    condition = code[span[0]:span[1]]
    simple = re.fullmatch(r"\s*!\s*([\w.]+(\[[^\]]*\])?)\s*", condition)
    if simple:
        new_condition = simple.group(1)
    else:
        new_condition = "!(" + condition.strip() + ")"
    return code[:span[0]] + new_condition + code[span[1]:]


def constant_plus_one(code, span):
    region = code[span[0]:span[1]]
    sized = re.search(r"(\d+)'([dDhHbB])([0-9a-fA-F_]+)", region)
    if sized:
        width = int(sized.group(1))
        base = {"d": 10, "h": 16, "b": 2}[sized.group(2).lower()]
        value = (int(sized.group(3).replace("_", ""), base) + 1) % (1 << width)
        digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
        start = span[0] + sized.start()
        replacement = f"{width}'{sized.group(2)}{digits}"
        return code[:start] + replacement + code[span[0] + sized.end():]
    plain = re.search(r"(?<![\w'.$])(\d+)(?![\w'.])", region)
    if plain:
        start = span[0] + plain.start()
        return code[:start] + str(int(plain.group(1)) + 1) + code[span[0] + plain.end():]
    return None


def signal_to_zero(code, span):
    region = code[span[0]:span[1]]
    for match in IDENTIFIER.finditer(region):
        name = match.group(1)
        if name in KEYWORDS or name.isupper():
            continue
        start = span[0] + match.start()
        return code[:start] + "'0" + code[span[0] + match.end():]
    return None


def swap_less(code, span):
    region = code[span[0]:span[1]]
    match = re.search(r"(?<![<>=!])(<=|<)(?![<=])", region)
    if not match:
        return None
    new = "<" if match.group(1) == "<=" else "<="
    start = span[0] + match.start()
    return code[:start] + new + code[start + len(match.group(1)):]


OPERAND = r"(?:[!~]*\s*(?:\([^()]*\)|[\w.]+(?:\[[^\]]*\])*))"


def drop_term(code, span):
    region = code[span[0]:span[1]]
    match = re.search(r"\s*(\|\||&&|\||&)\s*" + OPERAND, region)
    if not match or match.group(1) in ("|", "&") and re.search(r"[|&]=", region):
        return None
    start = span[0] + match.start()
    return code[:start] + code[span[0] + match.end():]


OPERATORS = {
    "swap_eq_ne": swap_eq,
    "swap_and_or": swap_logic,
    "invert_condition": invert,
    "constant_plus_one": constant_plus_one,
    "signal_to_zero": signal_to_zero,
    "swap_lt_le": swap_less,
    "drop_term": drop_term,
}


def faults(text):
    code = code_part(text)
    stripped = code.strip()
    if not stripped or stripped.startswith(("/*", "*")) or DECLARATION.match(code):
        return {}
    span = expression_span(code)
    if span is None:
        return {}
    found = {}
    for name, operator in OPERATORS.items():
        new = operator(code, span)
        if new is not None and new != code:
            found[name] = new + text[len(code):]
    return found


def random_source(seed, folder):
    """A byte stream for shuf, the same for the same seed."""
    path = Path(folder) / "random"
    block = hashlib.sha256(str(seed).encode()).digest()
    with open(path, "wb") as stream:
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            stream.write(block)
    return path


def shuf(items, count, source):
    if count == 0 or not items:
        return []
    command = ["shuf", "-n", str(count)]
    if source:
        command.append(f"--random-source={source}")
    result = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def changed_lines(revision, name):
    """Line numbers of a file that were added or changed since a git revision."""
    command = ["git", "diff", "--no-color", "--no-ext-diff", "-U0", revision, "--", name]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    lines = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(hunk.group(1))
        length = 1 if hunk.group(2) is None else int(hunk.group(2))
        lines.update(range(start, start + length))
    return lines


def bench_for(benches, unit, name):
    for key, bench in benches.items():
        if ("/" in key or "*" in key) and fnmatch.fnmatch(name, key):
            return bench
    return benches.get(unit, unit)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, required=True, help="lines to draw, split evenly")
    parser.add_argument("--control", required=True, action="append",
                        help="glob of control-logic files (repeatable)")
    parser.add_argument("--datapath", required=True, action="append",
                        help="glob of datapath files (repeatable)")
    parser.add_argument("--seed", help="makes the draw repeatable")
    parser.add_argument("--bench", action="append", default=[],
                        help="unit=bench or file-glob=bench, where the bench is not named "
                             "after the unit")
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only lines added or changed since this git revision")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    benches = dict(entry.split("=", 1) for entry in args.bench)
    rows = []
    if TABLE.exists():
        with open(TABLE, newline="") as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1

    candidates = {"control": [], "datapath": []}
    for name in args.files:
        if name.endswith(("_chk.sv", "_bind.sv")):
            continue
        kind = ("control" if any(fnmatch.fnmatch(name, glob) for glob in args.control)
                else "datapath" if any(fnmatch.fnmatch(name, glob) for glob in args.datapath)
                else None)
        if kind is None:
            continue
        changed = changed_lines(args.since, name) if args.since else None
        for number, text in enumerate(Path(name).read_text().splitlines(), start=1):
            if changed is not None and number not in changed:
                continue
            if (name, str(number)) not in taken and faults(text):
                candidates[kind].append(f"{name}:{number}")

    with tempfile.TemporaryDirectory() as folder:
        source = random_source(args.seed, folder) if args.seed else None
        picker = random.Random(args.seed)
        drawn = []
        for kind, share in (("control", args.count - args.count // 2),
                            ("datapath", args.count // 2)):
            if len(candidates[kind]) < share:
                sys.exit(f"draw.py: {len(candidates[kind])} {kind} lines, {share} wanted")
            drawn += [(kind, item) for item in shuf(candidates[kind], share, source)]

    for kind, item in drawn:
        name, number = item.rsplit(":", 1)
        text = Path(name).read_text().splitlines()[int(number) - 1]
        options = faults(text)
        operator = picker.choice(sorted(options))
        parts = Path(name).parts
        unit = parts[parts.index("rtl") + 1] if "rtl" in parts else ""
        rows.append({
            "id": str(next_id), "unit": unit, "class": kind, "file": name, "line": number,
            "operator": operator, "old": text, "new": options[operator],
            "bench": bench_for(benches, unit, name),
        })
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added, {len(rows)} in {TABLE.name}")


if __name__ == "__main__":
    main()
