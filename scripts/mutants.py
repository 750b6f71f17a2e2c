#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import glob
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = "dv/mutants/mutants.tsv"
CI_UNITS = "dv/mutants/units_in_ci.txt"
WORK = "build/mutants"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waived"]
BANNER = ("# deliberate test bugs: each row is one planted fault, applied only to a copy of the "
          "tree by scripts/mutants.py run and never to the design itself")
UNITS = ["common", "port", "xbar", "bank", "host", "regs", "pf_stride", "pf_walker", "devmem",
         "maint"]
# units drawn from named files; every other unit is its folder under rtl/ less these files
UNIT_FILES = {
    "pf_stride": ["rtl/pf/sea_pf_pkg.sv", "rtl/pf/sea_pf_train_front.sv",
                  "rtl/pf/sea_pf_min_tree.sv", "rtl/pf/sea_pf_stride_issue.sv",
                  "rtl/pf/sea_pf_stride.sv"],
    "pf_walker": ["rtl/pf/sea_pf_hint_queue.sv", "rtl/pf/sea_pf_walk.sv",
                  "rtl/pf/sea_pf_walker.sv"],
    "maint": ["rtl/regs/sea_maint.sv"],
}
SEED = "seaside-acc mutants"
MAX_WAIVERS = 2
COPIED = ["rtl", "dv", "scripts", "syn", "sw"]
TEST_LOGS = "build/test"

UNIT_TESTS = {
    "common": "dv/unit/common/run.sh",
    "host": "dv/unit/host_agent/run.sh",
    "bank": "dv/unit/bank/run.sh",
    "port": "dv/run_top.sh h_small rnd_coherence:1",
    "xbar": "dv/run_top.sh h_small rnd_coherence:1",
    "regs": "dv/run_top.sh h_small rnd_coherence:1",
    "pf_stride": "dv/unit/pf_stride/run.sh",
    "pf_walker": "dv/unit/pf_walker/run.sh",
    "devmem": "dv/unit/devmem/run.sh",
    "maint": "dv/unit/maint/run.sh",
}
FILE_TESTS = {
    "rtl/port/sea_port_amo.sv": "dv/run_top.sh h_small dir_atomic_contention:1",
    "rtl/port/sea_port_order.sv": "dv/run_top.sh h_small dir_port_order:1",
    "rtl/port/sea_port_order_table.sv": "dv/run_top.sh h_small dir_port_order:1",
    "rtl/regs/sea_regs.sv": "dv/run_top.sh h_small smoke:1",
    "rtl/regs/sea_err_log.sv": "dv/unit/regs/run.sh",
    "rtl/regs/sea_event_counters.sv": "dv/unit/regs/run.sh",
}

# fault operators: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge_to_gt", r"(?<=\s)>=(?=\s)", ">"),
    ("add_to_sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub_to_add", r"(?<=\s)-(?=\s)", "+"),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor_to_and", r"(?<=\s)\^(?=\s)", "&"),
    ("shl_to_shr", r"(?<=\s)<<(?=\s)", ">>"),
    ("shr_to_shl", r"(?<=\s)>>(?=\s)", "<<"),
    ("one_to_zero", r"(?<![\w'])1'b1\b", "1'b0"),
    ("zero_to_one", r"(?<![\w'])1'b0\b", "1'b1"),
    ("fill_zero_to_ones", r"(?<![\w'])'0\b", "'1"),
    ("fill_ones_to_zero", r"(?<![\w'])'1\b", "'0"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
]

CONTROL_WORDS = {
    "valid", "ready", "state", "count", "counter", "ptr", "pointer", "head", "tail", "credit",
    "credits", "grant", "granted", "busy", "full", "empty", "pending", "stall", "hold", "held",
    "kill", "killed", "replay", "push", "pop", "fire", "take", "taken", "advance", "accept",
    "accepted", "enable", "ack", "req", "request", "done", "hit", "miss", "select", "sel",
    "available", "room", "alloc", "free", "last", "first", "wait", "waiting", "retry", "sent",
    "start", "stop", "flush", "age", "oldest", "index", "idx", "slot", "lock", "locked", "block",
    "blocked", "match", "conflict", "hazard", "go", "active", "window", "sweep", "phase", "mode",
    "turn", "winner", "priority", "bad", "live", "open", "owner", "up", "in_window", "park",
    "parked", "left", "remaining", "flight", "front", "back", "gen", "acked", "candidate",
    "candidates", "eligible", "walk", "reserved", "drain", "draining", "issue", "issued", "next", "win", "wins", "claim", "claimed",
}
STRONG_CONTROL_WORDS = {"valid", "ready", "state", "count", "ptr", "pointer", "credit", "credits",
                        "priority", "head", "tail", "grant"}
DATA_WORDS = {"data", "hamming", "syndrome", "mask", "parity", "check", "code", "flip", "bit",
              "bits", "byte", "bytes", "word", "words", "lane", "lanes", "strobe", "strb", "addr",
              "address", "tag", "line", "value", "operand", "offset", "payload", "ecc", "poison",
              "resp", "size", "len", "beats", "image", "field"}
SUFFIXES = {"q", "d", "r", "n", "reg", "comb", "now", "o", "i"}
KEYWORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "longint", "shortint", "genvar",
    "localparam", "parameter", "typedef", "input", "output", "inout", "import", "automatic",
    "static", "const", "var", "for", "foreach", "while", "repeat", "forever", "return",
    "assign", "if", "else", "case", "begin", "end", "default",
}

NAME = r"[A-Za-z_]\w*(?:\s*\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*"
ASSIGNMENT = re.compile(r"^(?P<prefix>(?:assign\s+)?)(?P<lhs>" + NAME + r"|\{[^}]*\})\s*"
                        r"(?P<op>[-+|&^]?=|<=)(?!=)")
CONDITION = re.compile(r"^(?P<prefix>(?:end\s+)?(?:else\s+)?(?:(?:unique0?|priority)\s+)?)"
                       r"(?P<word>if|case|casez|casex)\s*\(")
RETURN = re.compile(r"^return\b")
CASE_LABEL = re.compile(r"^(?:default|[\w'.]+(?:\s*,\s*[\w'.]+)*)\s*:(?!:)\s*(?=\S)")
GENERATE_LABEL = re.compile(r"\bbegin\s*:\s*\w+")
DECLARATION = re.compile(r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(?:logic|wire|reg|bit)\s+"
                         r"(?P<packed>(?:\[[^\]]*\]\s*)*)(?P<names>[A-Za-z_]\w*.*?)\s*[,;)]?\s*$")
FUNCTION = re.compile(r"^\s*function\s+(?:(?:automatic|static)\s+)?(?P<type>.*?)\s*\b\w+\s*\(")
CONSTANT_VALUE = re.compile(r"^\s*(?:'[01]|\d*'[bdh][\da-fA-F_]+|\d+)\s*[,;]?\s*$")
RESET_ONLY = re.compile(r"^(?:else\s+)?if\s*\(\s*[!~]\s*rst_n\s*\)\s*(?:begin)?$")
RESET_PREFIX = re.compile(r"^(?:else\s+)?if\s*\(\s*[!~]\s*rst_n\s*\)\s*(?=[A-Za-z_{])(?!begin\b)")


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def paren_depth(text):
    return text.count("(") - text.count(")")


def declared_dimensions(paths):
    # packed plus unpacked dimensions of every declared name
    dimensions = {}
    for path in paths:
        with open(path) as handle:
            for text in handle:
                declaration = DECLARATION.match(code_of(text))
                if not declaration:
                    continue
                packed = declaration.group("packed").count("[")
                for name, unpacked in re.findall(r"([A-Za-z_]\w*)\s*((?:\[[^\]]*\]\s*)*)",
                                                 declaration.group("names")):
                    dimensions[name] = packed + unpacked.count("[")
    return dimensions


def one_bit(target, dimensions):
    parts = [part for part in re.split(r"[.\s{},]+", target) if part]
    if len(parts) != 1 and "." not in target:
        return False
    last = target.split(".")[-1].strip()
    name = re.match(r"[A-Za-z_]\w*", last)
    if not name or name.group(0) not in dimensions:
        return False
    indices = [index for index in re.findall(r"\[([^\]]*)\]", last) if ":" not in index]
    ranges = len(re.findall(r"\[[^\]]*:[^\]]*\]", last))
    return ranges == 0 and len(indices) >= dimensions[name.group(0)]


def kind_of_name(target, dimensions):
    last = target.split(".")[-1]
    name = re.sub(r"\s*\[[^\]]*\]", "", last).strip("{} ")
    words = [word for word in re.split(r"[_\s,]+", name.lower()) if word]
    while len(words) > 1 and words[-1] in SUFFIXES:
        words.pop()
    if not words:
        return "data"
    if words[-1] in CONTROL_WORDS or words[-1].endswith(("valid", "ready")):
        return "control"
    if STRONG_CONTROL_WORDS & set(words):
        return "control"
    if DATA_WORDS & set(words):
        return "data"
    return "control" if one_bit(target, dimensions) else "data"


def constant_only(text):
    text = re.sub(r"\w+::", "", text)
    words = set(re.findall(r"(?<!['$\w])[A-Za-z_]\w*", text)) - {"if", "else", "begin", "end", "case"}
    return not any(re.search(r"[a-z]", word) for word in words)


def statement_start(code, dimensions, returns_bit=False):
    # kind, where the mutable text starts, and whether it is a condition
    stripped = code.lstrip()
    indent = len(code) - len(stripped)
    reset = RESET_PREFIX.match(stripped)
    if reset:
        indent += reset.end()
        stripped = stripped[reset.end():]
    label = CASE_LABEL.match(stripped)
    if label and not stripped.startswith(("end", "begin")):
        indent += label.end()
        stripped = stripped[label.end():]
    condition = CONDITION.match(stripped)
    if condition:
        if (GENERATE_LABEL.search(stripped) or RESET_ONLY.match(stripped)
                or constant_only(stripped[condition.end():])):
            return None
        return "control", indent + condition.start("word"), True
    if RETURN.match(stripped):
        return "control" if returns_bit else "data", indent + len("return"), False
    assignment = ASSIGNMENT.match(stripped)
    if assignment:
        first = re.match(r"\w+", assignment.group("lhs"))
        if first and first.group(0) in KEYWORDS and not assignment.group("prefix"):
            return None
        return kind_of_name(assignment.group("lhs"), dimensions), indent + assignment.end(), False
    return None


def logic_lines(path, dimensions):
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = 0
    in_block_comment = False
    returns_bit = False
    while number < len(lines):
        code = code_of(lines[number])
        if in_block_comment or code.lstrip().startswith("/*"):
            in_block_comment = "*/" not in code
            number += 1
            continue
        if code.lstrip().startswith("`") or "$error" in code or "$display" in code:
            number += 1
            continue
        function = FUNCTION.match(code)
        if function:
            returns_bit = function.group("type").strip() in ("logic", "bit")
        start = statement_start(code, dimensions, returns_bit)
        if start is None:
            number += 1
            continue
        kind, offset, is_condition = start
        depth = 0
        first = True
        while number < len(lines):
            code = code_of(lines[number])
            yield number + 1, kind, code, offset if first else 0
            depth += paren_depth(code)
            number += 1
            if is_condition and depth <= 0:
                break
            if not is_condition and depth <= 0 and code.endswith(";"):
                break
            first = False


def mutations(code, offset, operators=OPERATORS):
    found = []
    for name, pattern, replacement in operators:
        for match in re.finditer(pattern, code):
            if match.start() < offset:
                continue
            new = code[:match.start()] + replacement + code[match.end():]
            found.append((name, new))
    return found


def unit_files(unit):
    if unit in UNIT_FILES:
        return sorted(UNIT_FILES[unit])
    claimed = {path for paths in UNIT_FILES.values() for path in paths}
    return sorted(set(glob.glob(os.path.join("rtl", unit, "*.sv"))) - claimed)


def candidates(units=UNITS):
    pool = []
    logic_count = {unit: 0 for unit in units}
    for unit in units:
        for path in unit_files(unit):
            folder = os.path.dirname(path)
            packages = glob.glob(os.path.join(folder, "*_pkg.sv")) + ["rtl/pkg/sea_pkg.sv"]
            dimensions = declared_dimensions(sorted(set(packages) - {path}) + [path])
            with open(path) as handle:
                texts = [code_of(text).strip() for text in handle.read().split("\n")]
            for number, kind, code, offset in logic_lines(path, dimensions):
                logic_count[unit] += 1
                # a line whose text occurs twice could not be placed once it moves
                if texts.count(code.strip()) > 1:
                    continue
                # data reset values and defaults are mostly overwritten, so their faults are
                # nearly always equivalent
                if kind == "data" and CONSTANT_VALUE.match(code[offset:]):
                    continue
                if mutations(code, offset):
                    pool.append((unit, path, number, kind, code, offset))
    return pool, logic_count


def apportion(total, weights):
    # largest remainder
    weight_sum = sum(weights.values())
    exact = {key: total * value / weight_sum for key, value in weights.items()}
    shares = {key: int(value) for key, value in exact.items()}
    order = sorted(exact, key=lambda key: (-(exact[key] - shares[key]), UNITS.index(key)))
    for key in order[:total - sum(shares.values())]:
        shares[key] += 1
    return shares


def split_kinds(shares, count, available, table_control=0, table_rows=0):
    # an odd share gives its extra line to the kind that keeps the table at half each
    units = list(shares)
    split = {unit: {"control": shares[unit] // 2, "data": shares[unit] // 2} for unit in units}
    odd = [unit for unit in units if shares[unit] % 2]
    control_extras = ((table_rows + count) // 2 - table_control
                      - sum(split[unit]["control"] for unit in units))
    odd.sort(key=lambda unit: (min(available[unit].values()) > split[unit]["data"],
                               UNITS.index(unit)))
    for unit in odd:
        room = {kind: available[unit][kind] - split[unit][kind] for kind in split[unit]}
        to_control = room["data"] <= 0 or (control_extras > 0 and room["control"] > 0)
        kind = "control" if to_control else "data"
        split[unit][kind] += 1
        control_extras -= 1 if to_control else 0
    return split


def random_source(seed):
    handle = tempfile.NamedTemporaryFile(prefix="shuf_source_", dir=WORK, delete=False)
    with handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(("%s/%d" % (seed, block)).encode()).digest())
    return handle.name


def shuffled(items, seed):
    os.makedirs(WORK, exist_ok=True)
    source = random_source(seed)
    try:
        text = "".join("%d\n" % index for index in range(len(items)))
        result = subprocess.run(["shuf", "--random-source=" + source], input=text,
                                capture_output=True, text=True, check=True)
    finally:
        os.remove(source)
    return [items[int(line)] for line in result.stdout.split()]


def pick_operator(path, code, offset, seed):
    found = mutations(code, offset)
    digest = hashlib.sha256(("%s|%s|%s" % (seed, path, code.strip())).encode()).digest()
    return found[int.from_bytes(digest[:4], "big") % len(found)]


def test_for(unit, path):
    return FILE_TESTS.get(path, UNIT_TESTS[unit])


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        body = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\"))
    for row in rows:
        row["waived"] = row.get("waived") or ""
    return rows


def write_table(rows, path=TABLE):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as handle:
        handle.write(BANNER + "\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, escapechar="\\")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    if rows and not args.add:
        print("draw: %s already has %d rows; a later draw needs --add" % (TABLE, len(rows)))
        return 1
    taken = {(row["file"], row["old"]) for row in rows}
    units = args.units or UNITS
    pool, logic_count = candidates(units)
    pool = [item for item in pool if (item[1], item[4].strip()) not in taken]
    shares = apportion(args.count, logic_count)
    available = {unit: {kind: sum(1 for item in pool if item[0] == unit and item[3] == kind)
                        for kind in ("control", "data")} for unit in units}
    table_control = sum(1 for row in rows if row["kind"] == "control")
    quota = split_kinds(shares, args.count, available, table_control, len(rows))
    print("logic lines: " + ", ".join("%s %d" % (unit, logic_count[unit]) for unit in units))
    print("shares: " + ", ".join("%s %d+%d" % (unit, quota[unit]["control"], quota[unit]["data"])
                                 for unit in units))
    added = []
    seen = set()
    for unit, path, number, kind, code, offset in shuffled(pool, args.seed):
        if quota[unit][kind] == 0 or (path, code.strip()) in seen:
            continue
        quota[unit][kind] -= 1
        seen.add((path, code.strip()))
        _, new = pick_operator(path, code, offset, args.seed)
        added.append({
            "unit": unit, "file": path, "line": number, "kind": kind, "old": code.strip(),
            "new": new.strip(), "test": test_for(unit, path), "waived": "",
        })
    short = {unit: left for unit in units for left in [sum(quota[unit].values())] if left}
    if short:
        print("draw: too few candidate lines for %s" % short)
        return 1
    added.sort(key=lambda row: (UNITS.index(row["unit"]), row["file"], row["line"]))
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] or [0])
    for offset, row in enumerate(added):
        row["id"] = "M%02d" % (next_id + offset)
    for row in added:
        print("\t".join(str(row[field]) for field in FIELDS[:-1]))
    if args.dry_run:
        print("dry run: table not written")
        return 0
    write_table(rows + added)
    print("draw: %d rows added, table has %d rows" % (len(added), len(rows) + len(added)))
    return 0


def survey(args):
    pool, logic_count = candidates()
    for unit, path, number, kind, code, offset in pool:
        if args.unit and unit != args.unit:
            continue
        name, new = pick_operator(path, code, offset, SEED)
        print("%s:%d\t%s\t%s\t%s" % (path, number, kind, name, code.strip()))
    for unit in UNITS:
        control = sum(1 for item in pool if item[0] == unit and item[3] == "control")
        data = sum(1 for item in pool if item[0] == unit and item[3] == "data")
        print("%s: %d logic lines, %d mutable (%d control, %d data)" %
              (unit, logic_count[unit], control + data, control, data))
    return 0


# kill evidence in a simulation log

EVIDENCE = re.compile(r"Assertion failed|^ERROR\b|^TEST FAILED|^RESULT \S+ FAIL|"
                      r"^FAIL \S+ at cycle|^TEST \S+ FAIL", re.MULTILINE)


def evidence_in(path):
    if not os.path.exists(path):
        return None
    with open(path, errors="replace") as handle:
        match = EVIDENCE.search(handle.read())
    if not match:
        return None
    return match.group(0)


def verdict_common(work, output):
    kills, builds = [], []
    for name in re.findall(r"^FAIL (\S+)", output, re.MULTILINE):
        if name.startswith(("lint_", "slang", "yosys_", "checker")):
            continue
        if name.startswith("build_"):
            builds.append(name)
        elif name.startswith("run_"):
            log = os.path.join(work, "build/common", name + ".log")
            if evidence_in(log):
                kills.append(name)
        else:
            kills.append(name)
    return kills, builds, []


def verdict_host(work, output):
    kills, builds = [], []
    pattern = r"^banks (\d+) device_mem (\d): FAIL (\S+)"
    for banks, device_mem, name in re.findall(pattern, output, re.MULTILINE):
        kills.append("%s at BANKS=%s DEVICE_MEM=%s" % (name, banks, device_mem))
    pattern = r"^FAIL run at BANKS=(\d+) DEVICE_MEM=(\d)"
    for banks, device_mem in re.findall(pattern, output, re.MULTILINE):
        log = os.path.join(work, "build/agent/host_agent/banks%s_dm%s.run.txt" % (banks, device_mem))
        if evidence_in(log):
            kills.append("run at BANKS=%s DEVICE_MEM=%s" % (banks, device_mem))
    builds += re.findall(r"^FAIL build at BANKS=\d+ DEVICE_MEM=\d", output, re.MULTILINE)
    return kills, builds, []


def verdict_bank(work, output):
    kills, builds = [], []
    for corner, entry in re.findall(r"^FAIL (\S+) (\S+)$", output, re.MULTILINE):
        if entry == "build":
            builds.append(corner)
            continue
        test, _, rest = entry.partition(":")
        seed = rest.split(":")[0]
        pattern = "%s_%s_%s.log" % (corner, test, seed or "*")
        logs = glob.glob(os.path.join(work, "build/vbank", pattern))
        if any(evidence_in(log) for log in logs):
            kills.append("%s %s" % (corner, entry))
    return kills, builds, []


def verdict_pf(work, output, unit):
    kills, builds = [], []
    for corner, entry in re.findall(r"^FAIL (\S+) (\S+)$", output, re.MULTILINE):
        if entry.startswith("lint_"):
            continue
        if entry == "build":
            builds.append(corner)
            continue
        test = entry.split(":")[0]
        logs = glob.glob(os.path.join(work, "build", unit, "%s_%s_*.log" % (corner, test)))
        if any(evidence_in(log) for log in logs):
            kills.append("%s %s" % (corner, entry))
    return kills, builds, []


def verdict_devmem(work, output):
    kills = re.findall(r"^(banks \d+(?: seed \d+)?): (?:TEST \S+ FAIL|ERROR)", output, re.MULTILINE)
    for banks in re.findall(r"^FAIL run at BANKS=(\d+)", output, re.MULTILINE):
        if evidence_in(os.path.join(work, "build/devmem/banks%s.run.txt" % banks)):
            kills.append("run at BANKS=%s" % banks)
    builds = re.findall(r"^FAIL build at BANKS=\d+", output, re.MULTILINE)
    return kills, builds, []


def verdict_regs_tb(work, output, folder):
    # the register testbench runners name a failure <build>_<test> and log to run_<build>.log
    kills, builds = [], []
    logs = glob.glob(os.path.join(work, "build", folder, "run_*.log"))
    for name in re.findall(r"^FAIL (\S+)", output, re.MULTILINE):
        if name.startswith("lint_"):
            continue
        if name.startswith("build_"):
            builds.append(name)
            continue
        name_tail = name.removeprefix("run_")
        owned = [log for log in logs
                 if name_tail.startswith(os.path.basename(log)[len("run_"):-len(".log")])]
        if any(evidence_in(log) for log in owned):
            kills.append(name)
    return kills, builds, []


def verdict_top(work, output, corner):
    kills, builds, timeouts = [], [], []
    if re.search(r"^top-\S+: build failed", output, re.MULTILINE):
        builds.append(corner)
    for name, reason in re.findall(r"^FAIL (\S+) ?(.*)$", output, re.MULTILINE):
        test, _, seed = name.partition(":")
        log = os.path.join(work, "build/dv_top", corner, "%s.%s.log" % (test, seed or "1"))
        if evidence_in(log):
            kills.append(name)
        elif reason.startswith("(timeout"):
            timeouts.append(name)
    return kills, builds, timeouts


def verdict_eqy(work, output):
    # an equivalence proof of the row against the unchanged tree: a pass proves the fault
    # equivalent, which counts with the kills
    if re.search(r"DONE \(PASS, rc=0\)", output):
        return ["equivalence proved by eqy"], [], []
    return [], re.findall(r"^ERROR.*$", output, re.MULTILINE)[:1], []


def verdict(row, work, output):
    command = shlex.split(row["test"])
    if command[0] == "eqy":
        return verdict_eqy(work, output)
    if command[0] == "dv/unit/common/run.sh":
        return verdict_common(work, output)
    if command[0] == "dv/unit/host_agent/run.sh":
        return verdict_host(work, output)
    if command[0] == "dv/unit/bank/run.sh":
        return verdict_bank(work, output)
    if command[0] in ("dv/unit/pf_stride/run.sh", "dv/unit/pf_walker/run.sh"):
        return verdict_pf(work, output, command[0].split("/")[2])
    if command[0] == "dv/unit/devmem/run.sh":
        return verdict_devmem(work, output)
    if command[0] in ("dv/unit/maint/run.sh", "dv/unit/regs/run.sh"):
        return verdict_regs_tb(work, output, command[0].split("/")[2])
    if command[0] == "dv/run_top.sh":
        return verdict_top(work, output, command[1])
    raise ValueError("no verdict rule for test command %s" % row["test"])


def make_copy(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPIED:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item), symlinks=True,
                            ignore=shutil.ignore_patterns("__pycache__"))


def apply_row(row, work):
    target = os.path.join(work, row["file"])
    if not os.path.exists(target):
        return None
    with open(target) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and row["old"] in code_of(lines[number - 1])):
        found = [index + 1 for index, text in enumerate(lines) if code_of(text).strip() == row["old"]]
        if len(found) != 1:
            return None
        number = found[0]
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return number


def reap(process):
    # cpu seconds of the command and the processes it waited for
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def stop(process):
    # cpu seconds, as reap gives them
    os.killpg(process.pid, signal.SIGTERM)
    deadline = time.time() + 30
    while time.time() < deadline:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return usage.ru_utime + usage.ru_stime
        time.sleep(1)
    os.killpg(process.pid, signal.SIGKILL)
    return reap(process)[1]


def execute(command, work, log, timeout, killed=None):
    # killed, when given, is asked every few seconds whether the output so far holds a kill,
    # and the test stops there; the cpu time counts the processes that had ended by then
    deadline = time.time() + timeout
    cpu = 0.0
    with open(log, "w") as handle:
        process = subprocess.Popen(shlex.split(command), cwd=work, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        code = timed_out = None
        checked = time.time()
        while code is None:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = process.returncode = os.waitstatus_to_exitcode(status)
                cpu = usage.ru_utime + usage.ru_stime
                break
            time.sleep(1)
            if time.time() - checked < 10:
                continue
            checked = time.time()
            if time.time() > deadline:
                cpu = stop(process)
                timed_out = True
                break
            with open(log, errors="replace") as output:
                if killed and killed(output.read()):
                    cpu = stop(process)
                    break
    with open(log, errors="replace") as handle:
        return code, bool(timed_out), handle.read(), cpu


def run_mutant(row, timeout, full):
    work = os.path.join(WORK, row["id"])
    make_copy(work)
    landed = apply_row(row, work)
    if landed is None:
        return row, "line gone", ""
    if row["test"].startswith("eqy "):
        # the proof reads the unchanged design beside the planted copy
        shutil.copytree("rtl", os.path.join(work, "gold", "rtl"), symlinks=True)
    start = time.time()
    killed = None if full else (lambda output: bool(verdict(row, work, output)[0]))
    code, timed_out, output, cpu = execute(row["test"], work, work + ".log", timeout, killed)
    seconds = time.time() - start
    if timed_out:
        return row, "timeout", "after %d s" % seconds
    kills, builds, timeouts = verdict(row, work, output)
    moved = "" if landed == int(row["line"]) else ", line now %d" % landed
    spent = "%d s, %d cpu s" % (seconds, cpu)
    if kills and row["test"].startswith("eqy "):
        return row, "proved", "equivalent, eqy passed in %s%s" % (spent, moved)
    if kills:
        kills = list(dict.fromkeys(kills))
        more = ", ..." if len(kills) > 3 else ""
        return row, "killed", "by %s%s in %s%s" % (", ".join(kills[:3]), more, spent, moved)
    if code == 0 or (row["test"].startswith("eqy ") and "DONE (FAIL" in output):
        return row, "survived", "test passed in %s%s" % (spent, moved)
    if builds:
        return row, "no build", ", ".join(builds[:3])
    if timeouts:
        return row, "timeout", ", ".join(timeouts[:3])
    return row, "no check", "test failed with no check, assertion or watchdog failing (exit %s)" % code


def run_baseline(command, timeout):
    # named by the command, so that runs over other units can go on at the same time
    work = os.path.join(WORK, "baseline_" + hashlib.sha256(command.encode()).hexdigest()[:8])
    make_copy(work)
    code, timed_out, output, cpu = execute(command, work, work + ".log", timeout)
    print("baseline run: %s in %d cpu s" % (command, cpu))
    return command, (code == 0 and not timed_out), work + ".log"


def newest_source():
    newest = 0.0
    for folder in COPIED:
        for base, _, names in os.walk(folder):
            for name in names:
                newest = max(newest, os.path.getmtime(os.path.join(base, name)))
    return newest


def make_test_result(command, newest):
    # what the log of make test's runner says about the command: passed, failed, running (make
    # test runs beside make mutants and has not finished the runner), or none (no log newer than
    # every source file, or the runner did not run the command's entries)
    words = shlex.split(command)
    runner = words[:2] if words[0] == "dv/run_top.sh" else words[:1]
    log = os.path.join(TEST_LOGS, " ".join(runner).replace(" ", "_").replace("/", "_") + ".txt")
    if not os.path.exists(log) or os.path.getmtime(log) < newest:
        return "none", log
    with open(log, errors="replace") as handle:
        text = handle.read()
    finished = re.search(r"^exit: \d+$", text, re.MULTILINE)
    if words[0] == "dv/run_top.sh":
        names = [entry if ":" in entry else entry + ":1" for entry in words[2:]]
    elif len(words) > 2:
        # a unit runner named with a corner and entries prints "PASS <corner> <entry>"
        names = ["%s %s" % (words[1], entry) for entry in words[2:]]
    else:
        if not finished:
            return "running", log
        return ("passed" if re.search(r"^exit: 0$", text, re.MULTILINE) else "none"), log
    # a unit runner's entry may carry its seed and options after the test name
    tail = "(:\\S*)?" if words[0] != "dv/run_top.sh" else ""
    for name in names:
        if re.search(r"^(FAIL|KNOWN) %s%s(:| |$)" % (re.escape(name), tail), text, re.MULTILINE):
            return "failed", log
        if not re.search(r"^PASS %s%s( |$)" % (re.escape(name), tail), text, re.MULTILINE):
            return ("none" if finished else "running"), log
    return "passed", log


def wait_for_make_test(command, newest, timeout):
    deadline = time.time() + timeout
    state, log = make_test_result(command, newest)
    while state == "running" and time.time() < deadline:
        time.sleep(10)
        state, log = make_test_result(command, newest)
    return state, log


def selected_rows(args, rows):
    if args.ids:
        unknown = sorted(set(args.ids) - {row["id"] for row in rows})
        if unknown:
            raise SystemExit("run: no such rows: %s" % " ".join(unknown))
        return [row for row in rows if row["id"] in args.ids]
    units = set(args.units or [])
    if args.ci:
        if not os.path.exists(CI_UNITS):
            raise SystemExit("run: %s is missing" % CI_UNITS)
        with open(CI_UNITS) as handle:
            listed = {line.split("#")[0].strip() for line in handle} - {""}
        if listed - set(UNITS):
            raise SystemExit("run: unknown units in %s: %s" % (CI_UNITS, " ".join(listed - set(UNITS))))
        units |= listed
    if not units:
        return rows
    return [row for row in rows if row["unit"] in units]


def run(args):
    rows = read_table()
    waivers = [row["id"] for row in rows if row["waived"].strip()]
    failed = 0
    if len(waivers) > MAX_WAIVERS:
        print("run: %d waived rows (%s), at most %d are allowed" %
              (len(waivers), " ".join(waivers), MAX_WAIVERS))
        failed += 1
    selected = selected_rows(args, rows)
    if not selected:
        print("run: no rows selected from %s" % TABLE)
        print("mutants: 0 passed, 1 failed")
        return 1
    # a waived row survived a full run already, so CI does not spend a run on it
    skipped = [row for row in selected if args.ci and row["waived"].strip()]
    selected = [row for row in selected if row not in skipped]
    os.makedirs(WORK, exist_ok=True)
    jobs = args.jobs or max(1, int(os.environ.get("SEA_CORES") or os.cpu_count() or 2) // 2)
    # an equivalence proof compares with the unchanged tree itself and needs no baseline
    commands = sorted({row["test"] for row in selected
                       if not row["test"].startswith("eqy ")}) if args.baseline else []
    # a test that passed in make test on this tree needs no run of its own without the mutant
    newest = newest_source()
    awaited = []
    baselines = []
    for command in list(commands):
        state, log = make_test_result(command, newest)
        if state == "none":
            continue
        commands.remove(command)
        if state == "running":
            awaited.append(command)
        else:
            baselines.append((command, state == "passed", log))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        baseline_jobs = [pool.submit(run_baseline, command, args.timeout) for command in commands]
        mutant_jobs = [pool.submit(run_mutant, row, args.timeout, args.full) for row in selected]
        # make test running beside this run gives the baselines of its runners when it ends
        for command in awaited:
            state, log = wait_for_make_test(command, newest, args.timeout)
            if state == "none":
                baseline_jobs.append(pool.submit(run_baseline, command, args.timeout))
            elif state == "running":
                print("make test did not finish the runner of %s within %d s" %
                      (command, args.timeout))
                baselines.append((command, False, log))
            else:
                baselines.append((command, state == "passed", log))
        baselines += [job.result() for job in baseline_jobs]
        results = [job.result() for job in mutant_jobs]
    for command, passed, log in baselines:
        if passed and log.startswith(TEST_LOGS):
            print("baseline passed in make test: %s (%s)" % (command, log))
    broken = {command for command, passed, _ in baselines if not passed}
    for command, passed, log in baselines:
        if not passed:
            print("baseline fails without any mutant: %s (see %s)" % (command, log))
    killed = waived = 0
    for row, status, detail in results:
        if row["test"] in broken:
            status, detail = "no verdict", "its test fails without the mutant"
        line = "%s %s %s:%s %s" % (row["id"], row["unit"], row["file"], row["line"], status)
        if detail:
            line += " (%s)" % detail
        if status in ("killed", "proved"):
            killed += 1
        elif status == "survived" and row["waived"].strip():
            waived += 1
            line += " waived: %s" % row["waived"].strip()
        else:
            failed += 1
        print(line)
    for row in skipped:
        waived += 1
        print("%s %s %s:%s not run, waived: %s" % (row["id"], row["unit"], row["file"], row["line"],
                                                 row["waived"].strip()))
    if waived:
        print("mutants: %d waived survivors" % waived)
    print("mutants: %d passed, %d failed" % (killed, failed))
    return 0 if failed == 0 else 1


def main():
    os.chdir(ROOT)
    # the copies build with the compiler cache and under the memory gate of the tree
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    os.environ.setdefault("SEA_GATE_DIR", os.path.join(ROOT, "build", "gate"))
    parser = argparse.ArgumentParser(description="one-line RTL mutants of dv/mutants/mutants.tsv")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default=SEED)
    draw_parser.add_argument("--dry-run", action="store_true", help="print the rows only")
    draw_parser.add_argument("--add", action="store_true", help="add rows to a table that has some")
    draw_parser.add_argument("--units", nargs="+", choices=UNITS,
                             help="draw from these units only, shared by their logic lines")
    survey_parser = sub.add_parser("survey", help="list candidate lines and their kinds")
    survey_parser.add_argument("--unit", choices=UNITS)
    run_parser = sub.add_parser("run", help="plant rows in copies and run their tests")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--units", nargs="+", choices=UNITS)
    run_parser.add_argument("--ci", action="store_true", help="rows of the units in " + CI_UNITS)
    run_parser.add_argument("--jobs", type=int)
    run_parser.add_argument("--timeout", type=int, default=3600, help="seconds per test run")
    run_parser.add_argument("--full", action="store_true",
                            help="run a test to its end after a check has failed")
    run_parser.add_argument("--no-baseline", dest="baseline", action="store_false",
                            help="skip the runs without a mutant")
    args = parser.parse_args()
    return {"draw": draw, "survey": survey, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
