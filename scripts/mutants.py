#!/usr/bin/env python3
"""Draws, locates and runs the one-line RTL mutants of dv/mutants.tsv."""

import argparse
import difflib
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver",
           "result"]
HEADER = ("# Deliberate test bugs: every row is a one-line fault that scripts/mutants.py applies "
          "to a copy of rtl/ under build/mutants/, never to the product.")

UNITS = [
    ("lanes", "rtl/lanes/", r"sjp_.*\.v$", "lane_large"),
    ("seq", "rtl/seq/", r"sjp_.*\.v$", "seq_large"),
    ("keys", "rtl/keys/", r"sjp_.*\.v$", "keys_large"),
    ("fwdconv", "rtl/conv/", r"sjp_fwdconv.*\.v$", "fwdconv_large"),
    ("revconv", "rtl/conv/", r"sjp_revconv.*\.v$", "revconv_large"),
    ("exp", "rtl/exp/", r"sjp_.*\.v$", "expctl_large"),
    ("ctx", "rtl/ctx/", r"sjp_.*\.v$", "ctxmgr_large"),
    ("host", "rtl/host/", r"sjp_.*\.v$", None),
]

# The host port and AXI master have no unit test, so the top-level testbench
# runs the tests that exercise each of them.
TOP_TESTS = {
    "rtl/host/sjp_host.v": "top_large_registers",
    "rtl/host/sjp_axi_master.v": "top_large_rsa_public_1024",
}

# A line is control logic when an identifier of its target or condition ends in
# one of CONTROL_WORDS or SUFFIXES, once a stage suffix or "next" is dropped, or
# when it counts its own target up or down. Every other line is datapath.
CONTROL_WORDS = {
    "state", "fsm", "valid", "ready", "busy", "done", "count", "counter", "cnt", "enable", "en",
    "start", "go", "grant", "request", "abort", "last", "first", "full", "empty", "ptr",
    "pointer", "pending", "phase", "step", "error", "irq", "held", "take", "free", "active",
    "stall", "flush", "push", "pop", "wait", "event", "overflow", "seen", "owner", "beat",
    "remaining", "issue", "fire", "accept", "fence", "clear", "stop",
    "run", "hazard",
}

# handshake names such as awready or rvalid count as control too
SUFFIXES = ("valid", "ready", "last", "state", "count", "busy", "done", "enable")

TOTAL = 30
MINIMUM = 2
SEED = "serenje-mutants-1"

# Eligible lines

# Assignments, if and case conditions and case items with a statement are
# eligible. Declarations, port lists, instance connections, for headers, system
# tasks, parameter-only conditions and the reset branch of a clocked block are not.
DECLARATION = re.compile(
    r"^(input|output|inout|reg|integer|genvar|localparam|parameter|function|endfunction|task|"
    r"endtask|module|endmodule|generate|endgenerate|begin|end\b(?!\s+else\s+if)|endcase|default\s*:\s*(begin)?$|"
    r"always|initial|for\s*\(|`|\.|\)|#|sjp_\w+\s*(#|\w)|else\s*(begin)?$)")


def strip_comments(lines):
    code = []
    in_block = False
    for text in lines:
        out = ""
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    out += " " * (end + 2 - i)
                    i = end + 2
                    in_block = False
            elif text.startswith("//", i):
                break
            elif text.startswith("/*", i):
                in_block = True
            else:
                out += text[i]
                i += 1
        code.append(out.rstrip())
    return code


def depth_change(text):
    return sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")


def matching_paren(text, start):
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def split_line(code):
    """Returns (prefix, condition span, assignment target, assignment operator span)."""
    s = code.strip()
    indent = len(code) - len(code.lstrip())
    cond = None
    rest = 0
    m = re.match(r"(end\s+)?(else\s+)?if\s*\(", s)
    if m:
        open_at = s.index("(", m.start())
        close_at = matching_paren(s, open_at)
        if close_at < 0:
            return "if", (indent + open_at + 1, len(code)), None, None
        cond = (indent + open_at + 1, indent + close_at)
        rest = close_at + 1
        kind = "if"
    elif re.match(r"case[zx]?\s*\(", s):
        open_at = s.index("(")
        close_at = matching_paren(s, open_at)
        return "case", (indent + open_at + 1, indent + max(close_at, open_at + 1)), None, None
    else:
        m = re.match(r"(else\s+)", s)
        if m:
            rest = m.end()
        kind = "statement"
    tail = s[rest:]
    target = None
    op_span = None
    head = re.match(r"\s*(assign\s+|wire\s+(signed\s+)?(\[[^\]]*\]\s*)?)?", tail)
    body_at = rest + head.end()
    body = s[body_at:]
    label = re.match(r"([A-Za-z0-9_'{}, ]+?)\s*:(?!:)\s*", body)
    if kind == "statement" and label and "?" not in body[:label.end()] and not body.startswith(
            ("assign", "wire")):
        body_at += label.end()
        body = s[body_at:]
        kind = "item"
    m = re.match(r"([A-Za-z_][\w.]*(\s*\[[^\]]*\])*|\{[^}]*\})\s*", body)
    if m:
        after = body[m.end():]
        am = re.match(r"(<=|=)(?!=)", after)
        if am:
            target = m.group(1)
            op_span = (indent + body_at + m.end(), indent + body_at + m.end() + len(am.group(1)))
            if kind == "statement" and head.group(1):
                kind = "assign"
    return kind, cond, target, op_span


def is_control(name):
    parts = name.lower().split("_")
    while len(parts) > 1 and re.match(r"(s\d+|h\d+|next|now|raw|q|d)$", parts[-1]):
        parts.pop()
    return parts[-1] in CONTROL_WORDS or parts[-1].endswith(SUFFIXES)


def eligible_lines(path):
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    code = strip_comments(lines)
    result = []
    in_module = False
    in_ports = False
    depth = 0
    open_statement = False
    reset_indent = None
    for number, text in enumerate(code, 1):
        s = text.strip()
        indent = len(text) - len(text.lstrip())
        starts_nested = depth > 0 or open_statement
        depth += depth_change(text)
        if not s:
            continue
        if s.startswith("module"):
            in_module = True
            in_ports = True
        if in_ports:
            if s.endswith(");"):
                in_ports = False
            depth = 0
            continue
        if not in_module:
            continue
        if reset_indent is not None:
            if indent == reset_indent and s.startswith("end"):
                reset_indent = None
            continue
        if re.match(r"if\s*\(\s*!\s*rst_n\s*\)", s):
            if s.endswith("begin"):
                reset_indent = indent
            continue
        if starts_nested:
            open_statement = open_statement and ";" not in s
            continue
        if DECLARATION.match(s) or "$" in s:
            continue
        kind, cond, target, op_span = split_line(text)
        if kind in ("if", "case"):
            if cond is None or re.search(r"begin\s*:", s):
                continue
            condition = text[cond[0]:cond[1]]
            if not re.search(r"\b[a-z]\w*", re.sub(r"\d+'[bdhBDH]\w+", "", condition)):
                continue
        elif target is None:
            continue
        if s.startswith("wire") and op_span is None:
            continue
        if op_span is not None and ";" not in text[op_span[1]:]:
            open_statement = True
        names = []
        if cond is not None:
            names += re.findall(r"[A-Za-z_]\w*", text[cond[0]:cond[1]])
        if target is not None:
            names += re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", target))
        if target is not None and "unused" in target:
            continue
        control = any(is_control(name) for name in names)
        if target is not None and re.match(
                r"\s*" + re.escape(target) + r"\s*[+-]\s*(\d+'[dbh])?\d+\s*;", text[op_span[1]:]):
            control = True
        result.append((number, lines[number - 1], text, "control" if control else "datapath"))
    return result


# Operators, in the order they are tried

def protected_mask(code, cond, op_span):
    """Masks the parts of a line no operator may touch: the assignment target and
    operator, case labels, index and width expressions and replication counts."""
    mask = list(code)
    if op_span is not None:
        start = len(code) - len(code.lstrip())
        if cond is not None:
            start = cond[1] + 1
        for i in range(start, op_span[1]):
            mask[i] = " "
    depth = 0
    for i, c in enumerate(code):
        if c == "[":
            depth += 1
        if depth > 0:
            mask[i] = " "
        if c == "]":
            depth -= 1
    for m in re.finditer(r"(?=\{([^{}]*)\{)", code):
        for i in range(m.start(1), m.end(1)):
            mask[i] = " "
    for m in re.finditer(r"\d+'[sS]?[bdhBDH]", code):
        for i in range(m.start(), m.end()):
            mask[i] = "#"
    return "".join(mask)


def find_operator(masked, code, kind, cond, op_span):
    """Returns (name, start, end, replacement) for the first applicable operator."""
    rhs_start = op_span[1] if op_span else 0
    candidates = []

    m = re.search(r"(?<![=!<>])(==|!=)(?!=)", masked)
    if m:
        candidates.append(("swap_eq_ne", m.start(), m.end(), "!=" if m.group() == "==" else "=="))
    else:
        candidates.append(None)

    m = re.search(r"&&|\|\|", masked)
    candidates.append(("swap_and_or", m.start(), m.end(), "||" if m and m.group() == "&&" else "&&")
                      if m else None)

    m = re.search(r"(?<=[\w)\]}'])(\s*)([+-])(?![+\-:=])", masked)
    candidates.append(("swap_add_sub", m.start(2), m.end(2), "-" if m and m.group(2) == "+" else "+")
                      if m else None)

    m = None
    for hit in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", masked):
        if hit.start() >= rhs_start or (cond and cond[0] <= hit.start() < cond[1]):
            m = hit
            break
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    candidates.append(("swap_lt_le", m.start(), m.end(), swap[m.group()]) if m else None)

    m = re.search(r"1'b[01]", code[:len(masked)])
    if m and masked[m.start()] == "#":
        candidates.append(("flip_bit", m.start(), m.end(), "1'b0" if m.group() == "1'b1" else "1'b1"))
    else:
        candidates.append(None)

    m = re.search(r"!(?!=)", masked)
    candidates.append(("drop_not", m.start(), m.end(), "") if m else None)

    if kind == "if" and cond is not None and cond[1] < len(code) and code[cond[1]] == ")":
        candidates.append(("invert_if", cond[0], cond[1], "!(" + code[cond[0]:cond[1]] + ")"))
    else:
        candidates.append(None)

    found = None
    for m in re.finditer(r"(\d+)'[dD](\d+)|(?<![\w'$.])(\d+)(?![\w'])", code):
        if m.group(1):
            if masked[m.start()] != "#" or masked[m.start(2):m.end(2)].strip() == "":
                continue
            value = int(m.group(2))
            width = int(m.group(1))
            new = value + 1 if value + 1 < (1 << width) else value - 1
            found = ("off_by_one", m.start(2), m.end(2), str(new))
        else:
            if masked[m.start():m.end()].strip() != m.group():
                continue
            found = ("off_by_one", m.start(3), m.end(3), str(int(m.group(3)) + 1))
        break
    candidates.append(found)

    m = re.search(r"(?<![&|~])([&|])(?![&|])", masked)
    candidates.append(("swap_bit_and_or", m.start(1), m.end(1), "|" if m and m.group(1) == "&" else "&")
                      if m else None)

    m = re.search(r"~(?![&|^])", masked)
    candidates.append(("drop_invert", m.start(), m.end(), "") if m else None)

    m = re.search(r"(?<!~)\^", masked)
    candidates.append(("xor_to_or", m.start(), m.end(), "|") if m else None)

    if op_span is not None and code.rstrip().endswith(";"):
        end = code.rstrip().rfind(";")
        rhs = code[op_span[1]:end].strip()
        if rhs:
            at = code.index(rhs, op_span[1])
            candidates.append(("invert_rhs", at, at + len(rhs), "~(" + rhs + ")"))

    for candidate in candidates:
        if candidate:
            return candidate
    return None


def mutate(original):
    """Returns (operator, new line) for a source line, or None."""
    code = strip_comments([original])[0]
    kind, cond, target, op_span = split_line(code)
    masked = protected_mask(code, cond, op_span)
    found = find_operator(masked, code, kind, cond, op_span)
    if not found:
        return None
    name, start, end, replacement = found
    return name, original[:start] + replacement + original[end:]


# Table

def read_table(path=TABLE):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_rows(rows, append, path=TABLE):
    new_file = not os.path.exists(path)
    with open(path, "a" if append else "w") as handle:
        if new_file or not append:
            handle.write(HEADER + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def random_source(path, seed):
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(items, source):
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def shares(sizes, total, minimum):
    share = {unit: minimum for unit in sizes}
    left = total - minimum * len(sizes)
    whole = sum(sizes.values())
    exact = {unit: left * size / whole for unit, size in sizes.items()}
    for unit in sizes:
        share[unit] += int(exact[unit])
    order = sorted(sizes, key=lambda unit: (-(exact[unit] - int(exact[unit])), unit))
    for unit in order[:total - sum(share.values())]:
        share[unit] += 1
    return share


# shuf takes each unit's share from a fixed random source, so that a draw can be
# repeated. A line already in the table is never drawn again.
def draw(args):
    existing = read_table(args.table)
    taken = {(row["file"], row["old"].strip()) for row in existing}
    next_id = 1 + max([int(row["id"]) for row in existing] or [0])
    source = os.path.join(tempfile.mkdtemp(), "random_source.bin")
    random_source(source, SEED)

    units = [entry for entry in UNITS if not args.unit or entry[0] == args.unit]
    pools = {}
    for unit, folder, pattern, _test in units:
        pool = {"control": [], "datapath": []}
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            if not re.match(pattern, name):
                continue
            path = folder + name
            for number, original, _code, kind in eligible_lines(path):
                if (path, original.strip()) in taken or mutate(original) is None:
                    continue
                pool[kind].append(f"{path}:{number}")
        pools[unit] = pool
    sizes = {unit: len(p["control"]) + len(p["datapath"]) for unit, p in pools.items()}
    share = shares(sizes, args.count, min(MINIMUM, args.count // len(sizes)))

    # split each share in half, odd shares alternating so the totals match
    rows = []
    spare_to_control = True
    for unit, folder, pattern, test in units:
        count = share[unit]
        control = count // 2
        if count % 2:
            control += 1 if spare_to_control else 0
            spare_to_control = not spare_to_control
        want = {"control": control, "datapath": count - control}
        if args.kind:
            want = {args.kind: count, "datapath" if args.kind == "control" else "control": 0}
        for kind in ("control", "datapath"):
            other = "datapath" if kind == "control" else "control"
            if want[kind] > len(pools[unit][kind]):
                want[other] += want[kind] - len(pools[unit][kind])
                want[kind] = len(pools[unit][kind])
        for kind in ("control", "datapath"):
            for item in shuffle(pools[unit][kind], source)[:want[kind]]:
                path, number = item.rsplit(":", 1)
                with open(os.path.join(ROOT, path)) as handle:
                    original = handle.read().split("\n")[int(number) - 1]
                operator, new = mutate(original)
                rows.append({
                    "id": str(next_id), "unit": unit, "class": kind, "file": path, "line": number,
                    "operator": operator, "old": original.strip(), "new": new.strip(),
                    "test": test or TOP_TESTS[path], "waiver": "", "result": ""})
                next_id += 1
    write_rows(rows, append=bool(existing), path=args.table)
    for unit in sizes:
        print(f"{unit}: {sizes[unit]} eligible lines, {share[unit]} drawn")
    print(f"{len(rows)} rows added to {os.path.relpath(args.table, ROOT)}")


# Run

RESULTS = ("KILLED", "EQUIVALENT", "WAIVED", "SURVIVED", "TIMEOUT", "NO-BUILD", "LINE-GONE",
           "ERROR")
# A mutant's test gets five times the run time of its test in make test, and at
# least a minute. Verilator and the compiler get half an hour for one model.
BUILD_LIMIT = 1800
PROOF_LIMIT = 600
LIMIT_FACTOR = 5
MIN_LIMIT = 60
MAX_WAIVERS = 2
# A failure, an assertion or the testbench's own cycle watchdog kills a row. A
# build error, a crash or the wall-clock limit never does.
FAILURE = re.compile(r"\bFAIL|%Error|%Fatal|Assertion failed|\b[1-9][0-9]* failed")
# a model that stops because it did not converge has crashed, it has not failed a check
CRASH = re.compile(r"didn't converge|DIDNOTCONVERGE")
# A row listed as equivalent keeps its eqy match and partition rules here.
PROOF_RULES = "dv/formal/sjp_mutant_equiv_{id}.eqy"
# sat proves the combinational partitions quickly, and PDR finds the invariant
# that a partition with an unmatched register needs.
PROOF_STRATEGIES = """
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
"""


def claim(row):
    """Returns ("equivalent" | "waived" | "", reason) from the waiver column."""
    text = row["waiver"].strip()
    for kind in ("equivalent", "waived"):
        if text.startswith(kind + ":"):
            return kind, text[len(kind) + 1:].strip()
    return ("", "") if not text else ("unknown", text)


def read_models(build):
    """The models of make test, as scripts/run_tests.sh lists them: test name to
    (model folder, top, Verilator command, compiler flags, run arguments)."""
    path = os.path.join(build, "tests", "tests.models")
    models = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                fields = text.rstrip("\n").split("|")
                if len(fields) == 6:
                    models[fields[0]] = fields[1:]
    return models


def clean_summary(log):
    """True when the last 'N passed, M failed' line of a log has N above 0 and M 0."""
    last = None
    with open(log, errors="replace") as handle:
        for text in handle:
            found = re.match(r"([0-9]+) passed, ([0-9]+) failed", text)
            if found:
                last = found
    return bool(last) and int(last.group(1)) > 0 and int(last.group(2)) == 0


def baseline(build, name):
    """Returns the seconds that the test took in make test, or None if it did not pass."""
    log = os.path.join(build, "tests", name + ".log")
    try:
        with open(os.path.join(build, "tests", name + ".rc")) as handle:
            if handle.read().strip() != "0" or not clean_summary(log):
                return None
        with open(log, errors="replace") as handle:
            found = re.findall(r"walltime ([0-9.]+) s", handle.read())
    except OSError:
        return None
    return float(found[-1]) if found else None


# Finding a row's line

def git(*arguments):
    result = subprocess.run(["git", "-C", ROOT] + list(arguments), capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def line_from_history(row, lines):
    """Follows the row's line from the newest commit in which the old text sits at the table's
    line number to the given file, or returns None."""
    hint = int(row["line"])
    log = git("log", "--format=%H", "-n", "100", "--", row["file"])
    for commit in (log or "").split():
        text = git("show", f"{commit}:{row['file']}")
        if text is None:
            continue
        then = text.split("\n")
        if hint > len(then) or then[hint - 1].strip() != row["old"]:
            continue
        matcher = difflib.SequenceMatcher(None, then, lines, autojunk=False)
        for tag, start, end, to, _to_end in matcher.get_opcodes():
            if tag == "equal" and start <= hint - 1 < end:
                return to + hint - 1 - start + 1
        return None
    return None


def locate(row, tree):
    """Returns (file, line, note) for a row in the tree. A line of None means the row
    cannot run, and the note says why. A text that left its file for exactly one
    place in another file is found there."""
    path = os.path.join(tree, row["file"])
    hint = int(row["line"])
    hits = []
    if os.path.exists(path):
        with open(path) as handle:
            lines = handle.read().split("\n")
        hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if hint in hits:
        return row["file"], hint, ""
    if len(hits) == 1:
        return row["file"], hits[0], f"moved from line {hint} to {hits[0]}"
    if hits:
        mapped = line_from_history(row, lines)
        places = ", ".join(str(hit) for hit in hits)
        if mapped in hits:
            return row["file"], mapped, f"moved from line {hint} to {mapped}, found by the " \
                                        f"file's history among lines {places}"
        return row["file"], None, f"old text at lines {places}, none at {hint}, and the " \
                                  f"history does not tell which"

    elsewhere = []
    for folder, _dirs, names in os.walk(os.path.join(tree, "rtl")):
        for name in sorted(names):
            other = os.path.join(folder, name)
            if not name.endswith(".v") or other == path:
                continue
            with open(other) as handle:
                for number, text in enumerate(handle, 1):
                    if text.strip() == row["old"]:
                        elsewhere.append((os.path.relpath(other, tree), number))
    state = "file gone" if not os.path.exists(path) else "old text gone"
    if len(elsewhere) == 1:
        file, number = elsewhere[0]
        return file, number, f"{state}, moved to {file}:{number}"
    if elsewhere:
        places = ", ".join(f"{file}:{number}" for file, number in elsewhere)
        return row["file"], None, f"{state}, the text is in {places}"
    return row["file"], None, state


def apply_row(row, file, line, source):
    """Puts the row's new text on its line, indented as before."""
    path = os.path.join(source, file)
    with open(path) as handle:
        lines = handle.read().split("\n")
    old = lines[line - 1]
    lines[line - 1] = old[:len(old) - len(old.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


# Building and running

def command(arguments, cwd, log, limit, append=False):
    """Runs a command into a log and returns its exit code, or None after the time limit.
    A time-out stops every process the command started."""
    with open(log, "a" if append else "w") as out:
        process = subprocess.Popen(arguments, shell=isinstance(arguments, str), cwd=cwd,
                                   stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return None


def first_line(log, pattern):
    with open(log, errors="replace") as handle:
        for text in handle:
            if re.search(pattern, text):
                return text.strip()[:150]
    return ""


def same_file(first, second):
    with open(first, "rb") as a, open(second, "rb") as b:
        one, other = a.read(), b.read()
    if first.endswith(".mk"):
        # the folder of the sources differs between builds and nothing is compiled from it
        one, other = (re.sub(rb"VM_USER_DIR = \\\n(  \S+ \\\n)*", b"", text)
                      for text in (one, other))
    return one == other


def reuse_objects(base, objdir):
    """Takes every object of the make test model whose generated sources are unchanged,
    so that make only compiles what the mutant changed. Returns the number of generated
    files that differ."""
    generated = (".cpp", ".h", ".mk")
    changed = 0
    for name in os.listdir(objdir):
        if name.endswith(generated) and not (os.path.isfile(os.path.join(base, name)) and
                                             same_file(os.path.join(base, name),
                                                       os.path.join(objdir, name))):
            changed += 1
    now = time.time()
    for name in os.listdir(base):
        here = os.path.join(objdir, name)
        there = os.path.join(base, name)
        if not os.path.isfile(there):
            continue
        if os.path.exists(here):
            # a changed source is dated now, to be newer than every copied object
            if same_file(here, there):
                stat = os.stat(there)
                os.utime(here, ns=(stat.st_atime_ns, stat.st_mtime_ns))
            else:
                os.utime(here, (now, now))
        elif not name.endswith(generated + (".dat",)):
            shutil.copy2(there, here)
    return changed


def simulate(source, binary, runargs, log, limit):
    """Returns (verdict, seconds, detail), the verdict being pass, fail, timeout or error."""
    started = time.time()
    code = command(f"exec stdbuf -oL {binary} +verilator+rand+reset+2 {runargs} "
                   f"+verilator+coverage+file+/dev/null", source, log, limit)
    seconds = time.time() - started
    failure = first_line(log, FAILURE)
    if code is None:
        return "timeout", seconds, f"over the {limit:.0f} s limit" + (
            f", after {failure}" if failure else "")
    if code < 0:
        return "error", seconds, f"model stopped by signal {-code}"
    crash = first_line(log, CRASH)
    if crash:
        return "error", seconds, crash
    if code == 0 and clean_summary(log):
        return "pass", seconds, ""
    if failure:
        return "fail", seconds, failure
    return "error", seconds, f"exit code {code} and no verdict in the log"


def design_script(source, module):
    """Reads the unit from a tree with every register starting at its reset value, because
    nothing in the design relies on a power-up value."""
    return (f"read_slang -F {os.path.join(source, 'rtl', 'sjp.f')} --top {module}\n"
            f"prep -top {module}\n"
            f"sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w {module}\n")


def prove(row, file, folder):
    """Proves the mutated unit under folder/src equivalent to the tree's with eqy.
    Returns (passed, detail)."""
    name = PROOF_RULES.format(id=row["id"])
    rules = os.path.join(ROOT, name)
    if not os.path.exists(rules):
        return False, f"no {name}"
    with open(os.path.join(ROOT, file)) as handle:
        module = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M).group(1)
    with open(rules) as handle:
        extra = handle.read()

    proof = os.path.join(folder, "proof")
    shutil.rmtree(proof, ignore_errors=True)
    os.makedirs(proof)
    config = os.path.join(proof, "equiv.eqy")
    with open(config, "w") as handle:
        handle.write(f"[gold]\n{design_script(ROOT, module)}\n"
                     f"[gate]\n{design_script(os.path.join(folder, 'src'), module)}\n"
                     f"{extra}\n{PROOF_STRATEGIES}")
    log = os.path.join(proof, "eqy.log")
    code = command(["eqy", "-f", "-j", "1", "-d", "equiv", config], proof, log, PROOF_LIMIT)
    where = os.path.relpath(log, ROOT)
    if code is None:
        return False, f"eqy over the {PROOF_LIMIT} s limit, see {where}"
    # every partition must report its own PASS, so that an empty split proves nothing
    work = os.path.join(proof, "equiv")
    targets = os.path.join(work, "summary_targets.list")
    partitions, failed = 0, []
    if os.path.exists(targets):
        with open(targets) as handle:
            for target in handle.read().split():
                partitions += 1
                status = os.path.join(work, target)
                if not os.path.exists(status) or not open(status).read().startswith("PASS"):
                    failed.append(target.split("/")[1])
    if code == 0 and os.path.exists(os.path.join(work, "PASS")) and partitions and not failed:
        return True, f"proved by eqy, {partitions} partitions"
    detail = f"{len(failed)} of {partitions} partitions not proved, first {failed[0]}" \
        if failed else f"eqy exit code {code}"
    return False, f"{detail}, see {where}"


def mutant(row, build, models):
    """Applies one row to a copy of the tree, builds its test's model from the objects of
    make test and runs it. Returns (result, seconds, detail, note)."""
    kind, reason = claim(row)
    if kind == "unknown":
        return "ERROR", 0.0, "the waiver column starts with neither 'equivalent:' nor " \
                             "'waived:'", ""
    file, line, note = locate(row, ROOT)
    if line is None:
        return "LINE-GONE", 0.0, note, ""
    name, *extra = row["test"].split()
    if name not in models:
        return "ERROR", 0.0, f"test {name} has no model of make test in {build}", note
    base_objdir, top, verilate, flags, runargs = models[name]
    seconds = baseline(build, name)
    if seconds is None or not os.path.isfile(os.path.join(base_objdir, f"V{top}")):
        return "ERROR", 0.0, f"test {name} did not pass in make test", note

    folder = os.path.join(build, "mutants", row["id"])
    source = os.path.join(folder, "src")
    objdir = os.path.join(folder, "obj")
    log = os.path.join(folder, "build.log")
    shutil.rmtree(folder, ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(source, part))
    apply_row(row, file, line, source)
    code = command(f"{verilate} -Mdir {objdir}", source, log, BUILD_LIMIT)
    if code is None or code < 0:
        return "ERROR", 0.0, f"Verilator over {BUILD_LIMIT} s or stopped, see {log}", note
    if code != 0:
        return "NO-BUILD", 0.0, first_line(log, r"%Error"), note
    if not reuse_objects(base_objdir, objdir):
        verdict, unchanged = "pass", " (its model is unchanged by the fault)"
    else:
        unchanged = ""
        if command(f"make -C {objdir} -f V{top}.mk V{top} {flags}", None, log, BUILD_LIMIT,
                   append=True) != 0:
            return "ERROR", 0.0, f"C++ build failed, see {log}", note
        if same_file(os.path.join(objdir, f"V{top}"), os.path.join(base_objdir, f"V{top}")):
            return "ERROR", 0.0, "the model was not rebuilt", note
        limit = max(MIN_LIMIT, LIMIT_FACTOR * seconds)
        verdict, seconds, detail = simulate(source, os.path.join(objdir, f"V{top}"),
                                            " ".join([runargs] + extra),
                                            os.path.join(folder, "test.log"), limit)
    if verdict == "fail":
        # a killed model is not needed again, and a top-level one is large
        shutil.rmtree(objdir, ignore_errors=True)
        stale = f" (listed as {kind}, which no longer holds)" if kind else ""
        return "KILLED", seconds, detail + stale, note
    if verdict == "timeout":
        return "TIMEOUT", seconds, detail, note
    if verdict == "error":
        return "ERROR", seconds, detail, note
    if kind == "equivalent":
        proved, detail = prove(row, file, folder)
        return ("EQUIVALENT" if proved else "ERROR"), seconds, detail + unchanged, note
    if kind == "waived":
        return "WAIVED", seconds, reason + unchanged, note
    return "SURVIVED", seconds, f"{name} passes with the fault in place" + unchanged, note


def run(args):
    started = time.time()
    build = os.path.abspath(args.build)
    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if not rows:
        print(f"mutants failed: no row of {args.table} to run")
        return 1
    if not args.only and len(rows) != TOTAL:
        print(f"mutants failed: {args.table} has {len(rows)} rows, {TOTAL} are required")
        return 1
    models = read_models(build)
    os.makedirs(os.path.join(build, "mutants"), exist_ok=True)
    if not models:
        print(f"mutants failed: no models of make test in {build}, run make test first")
        return 1

    # top-level rows first, because they take longest
    order = sorted(rows, key=lambda row: (not row["test"].startswith("top"), int(row["id"])))
    with ThreadPoolExecutor(max(1, args.jobs)) as threads:
        futures = {row["id"]: threads.submit(mutant, row, build, models) for row in order}
    outcome = {}
    for id, future in futures.items():
        try:
            outcome[id] = future.result()
        except Exception as error:
            outcome[id] = ("ERROR", 0.0, f"{type(error).__name__}: {error}", "")

    with open(os.path.join(build, "mutants", "results.tsv"), "w") as out:
        out.write("id\tunit\ttest\tresult\tseconds\tdetail\n")
        for row in rows:
            result, seconds, detail, note = outcome[row["id"]]
            out.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{result}\t{seconds:.0f}\t"
                      f"{detail}\n")
            text = f"{row['id']:>3} {result:10} {row['unit']:8} {row['file']}:{row['line']} " \
                   f"{row['operator']}" + (f": {detail}" if detail else "")
            print(text + (f" [{note}]" if note else ""))

    if args.record:
        recorded = read_table(args.table)
        for row in recorded:
            if row["id"] in outcome:
                row["result"] = outcome[row["id"]][0]
        write_rows(recorded, append=False, path=args.table)

    counts = {result: 0 for result in RESULTS}
    for result, *_ in outcome.values():
        counts[result] += 1
    waivers = sum(1 for row in read_table(args.table) if claim(row)[0] == "waived")
    failed = sum(counts[result] for result in ("SURVIVED", "TIMEOUT", "LINE-GONE", "ERROR"))
    summary = ", ".join(f"{counts[result]} {result.lower()}" for result in RESULTS
                        if counts[result] or result in ("KILLED", "SURVIVED"))
    if waivers > MAX_WAIVERS:
        print(f"the table waives {waivers} rows, at most {MAX_WAIVERS} are allowed")
        failed += 1
    if counts["NO-BUILD"]:
        print("a row that does not build leaves the table")
    if any(outcome[id][3] for id in outcome):
        print("rows moved, scripts/mutants.py locate --relocate updates the table")
    print(f"mutants {'failed' if failed else 'passed'}: {len(rows)} rows, {summary}, "
          f"in {time.time() - started:.0f} s on {args.jobs} cores")
    return 1 if failed else 0


def relocate(args):
    """Prints where every row's old text is now, and with --relocate writes the file and
    line of every row that moved and was found without doubt."""
    rows = read_table(args.table)
    changed = 0
    missing = 0
    for row in rows:
        file, line, note = locate(row, ROOT)
        if line is None:
            missing += 1
            print(f"{row['id']:>3} LINE-GONE  {row['file']}:{row['line']}: {note}")
        elif note:
            print(f"{row['id']:>3} MOVED      {file}:{line}: {note}")
            if args.relocate:
                row["file"], row["line"] = file, str(line)
                changed += 1
    if args.relocate and changed:
        write_rows(rows, append=False, path=args.table)
    print(f"{len(rows)} rows, {missing} gone" + (f", {changed} rewritten" if args.relocate
                                                 else ""))
    return 1 if missing else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    table = argparse.ArgumentParser(add_help=False)
    table.add_argument("--table", default=TABLE)
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("draw", parents=[table], help="append newly drawn rows to the table")
    p.add_argument("--count", type=int, default=TOTAL)
    p.add_argument("--unit", choices=[entry[0] for entry in UNITS],
                   help="draw only from this unit, to replace a row whose line is gone")
    p.add_argument("--class", dest="kind", choices=["control", "datapath"],
                   help="and only lines of this class")
    p = sub.add_parser("run", parents=[table], help="apply every row to a copy and run its test")
    p.add_argument("--build", default=os.path.join(ROOT, "build"),
                   help="build folder of make test, whose models are reused")
    p.add_argument("--only", default="", help="comma-separated row ids")
    p.add_argument("--jobs", type=int, required=True, help="rows run at once")
    p.add_argument("--record", action="store_true", help="write the results into the table")
    p = sub.add_parser("locate", parents=[table],
                       help="report rows whose old text moved or is gone")
    p.add_argument("--relocate", action="store_true", help="rewrite the file and line columns")
    p = sub.add_parser("list", help="print the eligible lines of one file")
    p.add_argument("file")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "run":
        return run(args)
    if args.command == "locate":
        return relocate(args)
    for number, original, _code, kind in eligible_lines(args.file):
        found = mutate(original)
        print(f"{number:5} {kind:8} {found[0] if found else '-':16} {original.strip()}")
        if found:
            print(f"{'':31}{found[1].strip()}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
