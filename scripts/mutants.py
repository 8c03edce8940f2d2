#!/usr/bin/env python3
"""Draws, locates and runs the one-line RTL mutants of dv/mutants.tsv."""

import argparse
import difflib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver",
           "result"]
HEADER = ("# Deliberate test bugs: every row is a one-line fault that scripts/mutants.py applies "
          "to a copy of rtl/ under build/mutants/, never to the product.")
TOTAL = 30
SEED = "serenje-mutants-1"

# unit, folder, files and the test that runs each row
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
# the host port has no unit testbench, so its rows run a top-level test
TOP_TESTS = {
    "rtl/host/sjp_host.v": "top_large_registers",
    "rtl/host/sjp_axi_master.v": "top_large_rsa_public_1024",
}

# A line is control logic when a name in its target or condition ends in one of
# these words, once a stage suffix or "next" is dropped
CONTROL_WORDS = ("state", "fsm", "valid", "ready", "busy", "done", "count", "counter", "cnt",
                 "enable", "en", "start", "go", "grant", "request", "abort", "last", "first",
                 "full", "empty", "ptr", "pointer", "pending", "phase", "step", "error", "irq",
                 "held", "take", "free", "active", "stall", "flush", "push", "pop", "wait",
                 "event", "overflow", "seen", "owner", "beat", "remaining", "issue", "fire",
                 "accept", "fence", "clear", "stop", "run", "hazard")

# Faults in the order they are tried: (name, pattern, replacement). The pattern is
# searched in the line's right-hand side or condition.
OPERATORS = [
    ("swap_eq_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("swap_eq_ne", r"!=(?!=)", "=="),
    ("swap_and_or", r"&&", "||"),
    ("swap_and_or", r"\|\|", "&&"),
    ("swap_add_sub", r"(?<=[\w)\]}'])\s*\+(?![+:])", " -"),
    ("swap_add_sub", r"(?<=[\w)\]}'])\s*-(?![-:>])", " +"),
    ("swap_lt_le", r"(?<![<>=!])<(?![<>=])", "<="),
    ("flip_bit", r"1'b0", "1'b1"),
    ("flip_bit", r"1'b1", "1'b0"),
    ("drop_not", r"!(?!=)", ""),
    ("off_by_one", r"\b(\d+)'d(\d+)\b",
     lambda m: f"{m.group(1)}'d{int(m.group(2)) + (1 if int(m.group(2)) + 1 < 2 ** int(m.group(1)) else -1)}"),
]


def code_of(text):
    return re.sub(r"//.*", "", text).rstrip()


def parts(code):
    """Returns (kind, target, start of the part a fault may touch) of a statement, or None.
    The kind is "if" for an if condition and "assign" for an assignment."""
    s = code.strip()
    m = re.match(r"(end\s+)?(else\s+)?if\s*\((.*)\)\s*(begin)?$", s)
    if m:
        return "if", "", code.index("(") + 1
    m = re.match(r"(else\s+|[\w']+(\s*,\s*[\w']+)*\s*:\s*)?(assign\s+|wire\s+(\[[^\]]*\]\s*)?)?"
                 r"([A-Za-z_][\w.]*(\s*\[[^\]]*\])*)\s*(<=|=)(?!=)(.+);$", s)
    if not m or s.startswith(("reg", "localparam", "parameter", "integer", "input", "output")):
        return None
    target = code.index(m.group(5), len(code) - len(s) + m.start(5))
    return "assign", m.group(5), code.index(m.group(7), target + len(m.group(5))) + len(m.group(7))


def is_control(names):
    for name in names:
        words = name.lower().split("_")
        while len(words) > 1 and re.match(r"(s\d+|h\d+|g\d+|next|q|d)$", words[-1]):
            words.pop()
        if words[-1] in CONTROL_WORDS or words[-1].endswith(CONTROL_WORDS[:8]):
            return True
    return False


def mutate(original):
    """Returns (operator, new line) for a source line, or None."""
    code = code_of(original)
    found = parts(code)
    if not found:
        return None
    kind, _target, start = found
    # index and width expressions and sized constants other than 1'b0/1 stay as they are
    body = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group()), code[start:])
    for name, pattern, replacement in OPERATORS:
        m = re.search(pattern, body)
        if m:
            at = start + m.start()
            text = replacement(m) if callable(replacement) else replacement
            return name, original[:at] + text + original[start + m.end():]
    if kind == "if":
        end = code.rindex(")")
        return "invert_if", original[:start] + "!(" + code[start:end] + ")" + original[end:]
    end = code.rindex(";")
    rhs = code[start:end].strip()
    at = code.index(rhs, start)
    return "invert_rhs", original[:at] + "~(" + rhs + ")" + original[at + len(rhs):]


def eligible_lines(path):
    """Lines of one file that a fault may go on: one-line assignments and if conditions
    inside a module body, outside reset branches, with their class."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    result = []
    in_body = False
    reset_indent = None
    in_comment = False
    for number, text in enumerate(lines, 1):
        code = code_of(text)
        s = code.strip()
        if in_comment or s.startswith("/*"):
            in_comment = "*/" not in s
            continue
        if re.match(r"module\b", s):
            in_body = False
        if not in_body:
            in_body = s.endswith(");") and not s.startswith(".")
            continue
        indent = len(code) - len(code.lstrip())
        if reset_indent is not None:
            if indent <= reset_indent and s.startswith("end"):
                reset_indent = None
            continue
        if re.match(r"if\s*\(\s*!\s*rst_n\s*\)", s):
            reset_indent = indent if s.endswith("begin") else None
            continue
        found = parts(code)
        if not found or "$" in s:
            continue
        kind, target, start = found
        names = re.findall(r"[A-Za-z_]\w*", target + " " + (code[start:] if kind == "if" else ""))
        if kind == "if" and not re.search(r"\b[a-z]\w*", code[start:]):
            continue
        if re.match(r"\s*" + re.escape(target) + r"\s*[+-]", code[start:]) and target:
            names.append("count")
        result.append((number, text, "control" if is_control(names) else "datapath"))
    return result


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


def draw(args):
    """Appends args.count rows. shuf orders every eligible line of the units that is not in
    the table yet, from a random source fixed by SEED and the table's size, and the rows
    are taken in that order with half of them in control logic."""
    existing = read_table(args.table)
    taken = {(row["file"], row["old"].strip()) for row in existing}
    pool = {"control": [], "datapath": []}
    for unit, folder, pattern, test in UNITS:
        if args.unit and unit != args.unit:
            continue
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            if not re.match(pattern, name):
                continue
            path = folder + name
            for number, text, kind in eligible_lines(path):
                if (path, text.strip()) not in taken and mutate(text):
                    pool[kind].append(f"{unit}\t{path}\t{number}\t{test or TOP_TESTS[path]}")
    source = subprocess.run(f"yes '{SEED} {len(existing)}' | head -c 1000000", shell=True,
                            capture_output=True).stdout
    random_file = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(random_file), exist_ok=True)
    with open(random_file, "wb") as handle:
        handle.write(source)

    control = (args.count + 1) // 2
    rows = []
    next_id = 1 + max([int(row["id"]) for row in existing] or [0])
    for kind, count in (("control", control), ("datapath", args.count - control)):
        shuffled = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_file}"],
                                  input="\n".join(pool[kind]) + "\n", capture_output=True,
                                  text=True, check=True).stdout.split("\n")
        for item in filter(None, shuffled):
            unit, path, number, test = item.split("\t")
            with open(os.path.join(ROOT, path)) as handle:
                original = handle.read().split("\n")[int(number) - 1]
            operator, new = mutate(original)
            rows.append({"id": str(next_id), "unit": unit, "class": kind, "file": path,
                         "line": number, "operator": operator, "old": original.strip(),
                         "new": new.strip(), "test": test, "waiver": "", "result": ""})
            next_id += 1
    write_rows(rows, append=bool(existing), path=args.table)
    print(f"{len(pool['control'])} control and {len(pool['datapath'])} datapath lines "
          f"eligible, {len(rows)} rows added to {os.path.relpath(args.table, ROOT)}")
    return 0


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
                   help="draw only from this unit")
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
    for number, original, kind in eligible_lines(args.file):
        found = mutate(original)
        print(f"{number:5} {kind:8} {found[0] if found else '-':16} {original.strip()}")
        if found:
            print(f"{'':31}{found[1].strip()}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
