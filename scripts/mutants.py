#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants.tsv.

draw: shuffles the eligible lines of every unit with shuf and a fixed random
source, takes each unit's share of the count and appends one row per line,
with the first operator of OPERATORS that applies to it. Rows already in the
table are kept and their lines are not drawn again.

run: applies every row to its own copy of rtl/ and dv/ under
build/mutants/<id>/, builds the row's test as scripts/run_tests.sh does and
runs it. A failing test or a fired cycle watchdog is a kill. A build error or
a wall-clock time-out is never a kill.

A line is eligible when it is an assignment (assign, a net declared with a
value, a blocking or nonblocking assignment), an if or case condition, or a
case item with a statement. Comments, declarations, includes, port lists,
instance connections, for headers, parameter-only conditions, system tasks and
the reset branch of a clocked block are not.

A line is control logic when an identifier of its target or its condition ends
in one of the words of CONTROL_WORDS, or in a word ending in one of SUFFIXES, not
counting a stage suffix or "next" (an FSM state, a handshake, a counter, an
enable and the like). A line that adds a constant to its own target or subtracts
one from it is a counter, so it is control as well. Every other line is datapath.
"""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver"]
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
    "rtl/host/sjp_host.v": "top_large +TEST=registers,bad_command,queue_full,cpl_queue_full,"
                           "rsa_public_1024",
    "rtl/host/sjp_axi_master.v": "top_large +TEST=rsa_public_1024,bus_error,abort_running",
}

TOP_TEST = ("tb_sjp_top", "-GLANES=32 -GCONTEXTS=16 -GMAX_BITS=4096",
            "dv/tb/sjp_axil_if.sv dv/tb/sjp_axi_if.sv dv/tb/sjp_tb_pkg.sv dv/tb/tb_sjp_top.sv",
            "+verilator+seed+1 +SEED=1", "-Idv/tb")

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

DECLARATION = re.compile(
    r"^(input|output|inout|reg|integer|genvar|localparam|parameter|function|endfunction|task|"
    r"endtask|module|endmodule|generate|endgenerate|begin|end\b(?!\s+else\s+if)|endcase|default\s*:\s*(begin)?$|"
    r"always|initial|for\s*\(|`|\.|\)|#|sjp_\w+\s*(#|\w)|else\s*(begin)?$)")
ASSIGN_OP = re.compile(r"(?<![=!<>])(<=|=)(?!=)")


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

def protected_mask(code, cond, op_span, kind):
    """Masks the parts of a line no operator may touch: the assignment target and
    operator, case labels, index and width expressions and replication counts."""
    mask = list(code)
    if op_span is not None:
        start = len(code) - len(code.lstrip())
        if cond is not None:
            start = cond[1] + 1
        for i in range(start, op_span[1]):
            mask[i] = " "
    elif kind == "item":
        pass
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
    """Yields (name, start, end, replacement) for the first applicable operator."""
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
    masked = protected_mask(code, cond, op_span, kind)
    found = find_operator(masked, code, kind, cond, op_span)
    if not found:
        return None
    name, start, end, replacement = found
    return name, original[:start] + replacement + original[end:]


# Table

def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_rows(rows, append):
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a" if append else "w") as handle:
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


def draw(args):
    existing = read_table()
    taken = {(row["file"], row["old"].strip()) for row in existing}
    next_id = 1 + max([int(row["id"]) for row in existing] or [0])
    source = os.path.join(tempfile.mkdtemp(), "random_source.bin")
    random_source(source, args.seed)

    pools = {}
    for unit, folder, pattern, _test in UNITS:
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
    for unit, folder, pattern, test in UNITS:
        count = share[unit]
        control = count // 2
        if count % 2:
            control += 1 if spare_to_control else 0
            spare_to_control = not spare_to_control
        want = {"control": control, "datapath": count - control}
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
                    "test": test or TOP_TESTS[path], "waiver": ""})
                next_id += 1
    write_rows(rows, append=bool(existing))
    for unit in sizes:
        print(f"{unit}: {sizes[unit]} eligible lines, {share[unit]} drawn")
    print(f"{len(rows)} rows added to {os.path.relpath(TABLE, ROOT)}")


# Run

def test_entry(test):
    """Returns (top, parameters, sources, run arguments, Verilator flags) for a test."""
    name, *extra = test.split()
    if name == "top_large":
        top, params, sources, runargs, vflags = TOP_TEST
        return top, params, sources, " ".join([runargs] + extra), vflags
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for text in handle:
            fields = [field.strip() for field in text.split("|")]
            if fields[0] == name:
                return fields[1], fields[2], fields[3], " ".join([fields[4]] + extra), fields[5]
    raise SystemExit(f"unknown test {test}")


def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(target, folder))


def verilate(source, objdir, test, log):
    top, params, sources, _runargs, vflags = test_entry(test)
    command = (f"verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style "
               f"--x-assign unique --x-initial unique -F rtl/sjp.f {vflags} {params} {sources} "
               f"dv/checkers/*.sv --top-module {top} -Mdir {objdir}")
    with open(log, "w") as out:
        return subprocess.run(command, shell=True, cwd=source, stdout=out,
                              stderr=subprocess.STDOUT).returncode == 0


def make(objdir, top, log, jobs):
    command = ["make", "-C", objdir, "-f", f"V{top}.mk", "-j", str(jobs), "OPT_FAST=-O1",
               "OPT_SLOW=-O0", "OPT_GLOBAL=-O1", f"V{top}"]
    with open(log, "a") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode == 0


def reuse_objects(base, objdir):
    """Takes every object of the baseline build whose generated sources are unchanged,
    so that make only compiles what the mutant changed."""
    for name in os.listdir(base):
        here = os.path.join(objdir, name)
        there = os.path.join(base, name)
        if not os.path.isfile(there):
            continue
        if os.path.exists(here):
            with open(here, "rb") as a, open(there, "rb") as b:
                if a.read() == b.read():
                    stat = os.stat(there)
                    os.utime(here, ns=(stat.st_atime_ns, stat.st_mtime_ns))
        elif not name.endswith((".cpp", ".h", ".mk", ".dat")):
            shutil.copy2(there, here)


def simulate(source, objdir, test, log, limit):
    top, _params, _sources, runargs, _vflags = test_entry(test)
    # exec, so that a time-out stops the model itself and not only the shell
    command = f"exec stdbuf -oL {objdir}/V{top} +verilator+rand+reset+2 {runargs}"
    started = time.time()
    with open(log, "w") as out:
        try:
            code = subprocess.run(command, shell=True, cwd=source, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=limit).returncode
        except subprocess.TimeoutExpired:
            # a failure the testbench reported before the limit still counts
            return ("fail" if first_failure(log) else "timeout"), time.time() - started
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = re.search(r"^[0-9]+ passed, 0 failed", text, re.M) is not None
    return ("pass" if code == 0 and passed else "fail"), time.time() - started


def first_failure(log):
    with open(log, errors="replace") as handle:
        for text in handle:
            if re.search(r"\bFAIL\b|%Error|Assertion failed|watchdog|[1-9][0-9]* failed", text):
                return text.strip()[:120]
    return ""


def apply_row(row, source):
    path = os.path.join(source, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return False
    at = min(hits, key=lambda i: abs(i + 1 - number))
    indent = lines[at][:len(lines[at]) - len(lines[at].lstrip())]
    lines[at] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run(args):
    rows = read_table()
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    jobs = max(1, (os.cpu_count() or 2) // 2)
    started = time.time()

    # baseline: one build of the unchanged tree per test, reused by its mutants
    tests = sorted({row["test"] for row in rows})
    build_names = {}
    for test in tests:
        top, params, sources, _runargs, vflags = test_entry(test)
        build_key = hashlib.md5(f"{top} {params} {sources} {vflags}".encode()).hexdigest()[:8]
        build_names[test] = f"{top}-{build_key}"
    base_source = os.path.join(build, "base", "src")
    copy_tree(base_source)
    slots = threading.Semaphore(jobs)
    lock = threading.Lock()
    built = {}

    def prepare(key):
        objdir = os.path.join(build, "base", key)
        test = next(t for t in tests if build_names[t] == key)
        log = os.path.join(build, "base", key + ".build.log")
        with slots:
            return verilate(base_source, objdir, test, log) and \
                make(objdir, test_entry(test)[0], log, 2)

    def check(test):
        key = build_names[test]
        with lock:
            if key not in built:
                built[key] = pool.submit(prepare, key)
        if not built[key].result():
            result = ("no build", 0.0)
        else:
            tag = hashlib.md5(test.encode()).hexdigest()[:6]
            log = os.path.join(build, "base", f"{test.split()[0]}-{tag}.log")
            with slots:
                result = simulate(base_source, os.path.join(build, "base", key), test, log,
                                  args.timeout)
        print(f"baseline {test}: {result[0]} in {result[1]:.0f} s", flush=True)
        return result

    def one(row):
        test = row["test"]
        key = build_names[test]
        if baseline[test].result()[0] != "pass":
            return row, "pending", 0.0, "baseline does not pass"
        with slots:
            return mutant(row, test, key)

    def mutant(row, test, key):
        folder = os.path.join(build, row["id"])
        source = os.path.join(folder, "src")
        copy_tree(source)
        if not apply_row(row, source):
            return row, "line gone", 0.0, ""
        objdir = os.path.join(folder, "obj")
        log = os.path.join(folder, "build.log")
        begin = time.time()
        if not verilate(source, objdir, test, log):
            return row, "no build", time.time() - begin, "verilator"
        reuse_objects(os.path.join(build, "base", key), objdir)
        if not make(objdir, test_entry(test)[0], log, 2):
            return row, "no build", time.time() - begin, "c++"
        limit = max(120.0, 4 * baseline[test].result()[1])
        result, seconds = simulate(source, objdir, test, os.path.join(folder, "test.log"), limit)
        if result == "timeout":
            return row, "timeout", seconds, f"over {limit:.0f} s"
        if seconds >= limit:
            return row, "killed", seconds, "before the time-out: " + first_failure(
                os.path.join(folder, "test.log"))
        if result == "fail":
            return row, "killed", seconds, first_failure(os.path.join(folder, "test.log"))
        return row, "survived", seconds, ""

    # the pools only wait, the semaphore keeps at most jobs builds or runs going
    with ThreadPoolExecutor(len(tests) + len(set(build_names.values()))) as pool, \
            ThreadPoolExecutor(len(rows) + len(tests) or 1) as workers:
        baseline = {test: workers.submit(check, test) for test in tests}
        futures = [workers.submit(one, row) for row in rows]
        results = [future.result() for future in futures]

    with open(os.path.join(build, "results.tsv"), "w") as out:
        out.write("id\tunit\tclass\ttest\tresult\tseconds\tdetail\n")
        for row, result, seconds, detail in results:
            out.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['test']}\t{result}\t"
                      f"{seconds:.0f}\t{detail}\n")
            print(f"{row['id']:>3} {row['unit']:8} {result:9} {row['file']}:{row['line']} "
                  f"{row['operator']} {detail}")

    counts = {}
    for _row, result, _seconds, _detail in results:
        counts[result] = counts.get(result, 0) + 1
    not_killed = [row for row, result, _s, _d in results if result in ("survived", "timeout")]
    waived = [row for row in rows if row["waiver"]]
    unwaived = [row for row in not_killed if not row["waiver"]]
    others = ", ".join(f"{counts[k]} {k}" for k in ("timeout", "no build", "line gone", "pending")
                       if k in counts)
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived"
          + (f" ({others})" if others else ""))
    print(f"run took {time.time() - started:.0f} s")
    if len(waived) > 2:
        print(f"{len(waived)} waivers, at most two are allowed")
        return 1
    return 1 if len(unwaived) > 2 else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("draw", help="append newly drawn rows to dv/mutants.tsv")
    p.add_argument("--count", type=int, default=TOTAL)
    p.add_argument("--seed", default=SEED)
    p = sub.add_parser("run", help="apply every row to a copy and run its test")
    p.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    p.add_argument("--only", default="", help="comma-separated row ids")
    p.add_argument("--timeout", type=float, default=1800.0, help="baseline limit in seconds")
    p = sub.add_parser("list", help="print the eligible lines of one file")
    p.add_argument("file")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "run":
        return run(args)
    for number, original, _code, kind in eligible_lines(args.file):
        found = mutate(original)
        print(f"{number:5} {kind:8} {found[0] if found else '-':16} {original.strip()}")
        if found:
            print(f"{'':31}{found[1].strip()}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
