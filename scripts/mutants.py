#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv.

draw: picks lines with shuf (fixed random source) across the units, half of them
control lines, and appends one row per line with a fault from OPERATORS. Rows
already in the table stay; a later draw only adds rows.

run: applies each row to a copy of rtl/ in build/mutants/<id>/, runs its test
there, and reports killed or survived.
"""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "corner"]
UNITS = ["common", "port", "xbar", "bank", "host", "regs"]
SEED = b"seaside-acc mutants"

# fixed fault operators, tried in order; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!\s*(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|full|empty|grant|hold|stall|kill|"
                     r"replay|credit|pending|count|ptr|head|tail)\b|==|!=|&&|\|\|")
STATEMENT = re.compile(r"^\s*(assign\s+)?[a-z_][\w\[\].:+\-* ]*\s*(<=|=)\s*[^=].*;\s*$|"
                       r"^\s*(else\s+)?if\s*\(.*\)")


def candidate_lines(unit):
    rows = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0].rstrip()
                if not STATEMENT.match(code) or "for (" in code:
                    continue
                if mutate(code) is None:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((path, number, kind, code))
    return rows


def mutate(code):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():]
    return None


def shuffled(items):
    # shuf reads its randomness from a fixed byte stream, so a draw repeats
    source = os.path.join("build", "mutants", "random_source.bin")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(SEED + str(block).encode()).digest())
    text = "\n".join("|".join(map(str, item)) for item in items) + "\n"
    result = subprocess.run(["shuf", "--random-source=" + source],
                            input=text, capture_output=True, text=True, check=True)
    return [line.split("|", 3) for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    per_kind = {"control": args.count // 2, "data": args.count - args.count // 2}
    pool = {"control": [], "data": []}
    for unit in UNITS:
        for path, number, kind, code in candidate_lines(unit):
            if (path, str(number)) not in taken:
                pool[kind].append((path, number, kind, code))
    next_id = len(rows) + 1
    for kind, wanted in per_kind.items():
        for path, number, _, code in shuffled(pool[kind])[:wanted]:
            unit = path.split("/")[1]
            rows.append({
                "id": "M%02d" % next_id, "unit": unit, "file": path, "line": number,
                "kind": kind, "old": code.strip(), "new": mutate(code).strip(),
                "test": "", "corner": "h_small",
            })
            next_id += 1
    write_table(rows)
    print("table has %d rows" % len(rows))


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    killed = survived = 0
    for row in selected:
        if not row["test"]:
            print("%s: no test named: counted as survived" % row["id"])
            survived += 1
            continue
        work = os.path.join("build", "mutants", row["id"])
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for item in ["rtl", "dv", "scripts"]:
            shutil.copytree(item, os.path.join(work, item))
        target = os.path.join(work, row["file"])
        with open(target) as handle:
            lines = handle.readlines()
        number = int(row["line"])
        if row["old"] not in lines[number - 1]:
            print("%s: line changed since the draw" % row["id"])
            survived += 1
            continue
        lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
        with open(target, "w") as handle:
            handle.writelines(lines)
        result = subprocess.run(["dv/run_top.sh", row["corner"], row["test"]], cwd=work,
                                capture_output=True, text=True)
        built = "build failed" not in result.stdout
        if result.returncode != 0 and built:
            print("%s: killed by %s" % (row["id"], row["test"]))
            killed += 1
        else:
            print("%s: survived %s%s" % (row["id"], row["test"], "" if built else " (no build)"))
            survived += 1
    print("mutants: %d passed, %d failed" % (killed, survived))
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
