#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per unit from a verilator_coverage data file."""
import glob
import re
import sys
from collections import defaultdict

LIMIT = 90.0


def read_points(path):
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path) as data:
        for line in data:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            if fields.get("t") in ("user", "covergroup"):
                # a cover point is known by its name, which survives edits above it
                scopes = fields.get("h", "").split(".")
                inner = [i for i, scope in enumerate(scopes) if "checker" in scope]
                name = ".".join(scopes[inner[-1] + 1:] if inner else scopes[-1:])
                key = (fields.get("f", ""), 0, "", fields.get("t", ""), name)
            points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not fields[2]:
                sys.exit(f"{path}:{number}: needs file | lines [point] | reason")
            # lines or * for the whole file, optionally one kind of point (74 cond_then)
            lines, _, point = fields[1].partition(" ")
            first, _, last = lines.replace("*", "1-1000000").partition("-")
            exclusions.append((fields[0], int(first), int(last or first), point.strip(), number))
    return exclusions


def main():
    points = read_points(sys.argv[1])
    exclusions = read_exclusions(sys.argv[2])
    used = set()

    # exclusions must name real lines that carry coverage points
    sources = {}
    for name, first, last, _, number in exclusions:
        try:
            sources[name] = sources.get(name) or open(name).read().splitlines()
        except OSError:
            sys.exit(f"exclusion {number}: no file {name}")
        if last > len(sources[name]) and last != 1000000:
            sys.exit(f"exclusion {number}: lines {first}-{last} beyond the end of {name}")

    totals = defaultdict(lambda: [0, 0, 0, 0, 0])
    missed = []
    covers = []
    for (name, line, column, kind, comment), count in sorted(points.items()):
        if kind == "user" or kind == "covergroup":
            if name.startswith("dv/"):
                covers.append((comment, name, line, count))
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        hit = [number for path, first, last, point, number in exclusions
               if path == name and first <= line <= last and point in ("", comment)]
        unit = name.split("/")[1]
        if hit:
            used.update(hit)
            totals[unit][4] += 1
            continue
        slot = 0 if kind == "line" else 2
        for group in (unit, "total"):
            totals[group][slot] += 1
            totals[group][slot + 1] += count > 0
        if count == 0:
            missed.append(f"{name}:{line} {kind} {comment}")
    totals["total"][4] = sum(totals[unit][4] for unit in totals if unit != "total")

    # a source outside the simulation file list needs a whole-file exclusion
    seen = {name for name, *_ in points}
    with open("rtl/sjp.f") as listing:
        simulated = {"rtl/" + line.strip() for line in listing if line.strip().endswith(".v")}
    unmeasured = []
    for name in sorted(glob.glob("rtl/**/*.v", recursive=True)):
        if name in seen or name in simulated:
            continue
        whole = [number for path, first, last, point, number in exclusions
                 if path == name and first == 1 and last == 1000000 and not point]
        used.update(whole)
        if not whole:
            unmeasured.append(name)

    # whole files left out of the build carry no points
    used.update(number for name, first, last, point, number in exclusions
                if name not in seen and first == 1 and last == 1000000 and not point)
    for name, first, last, _, number in exclusions:
        if number not in used:
            sys.exit(f"exclusion {number} ({name} {first}-{last}) covers no point")

    def percent(covered, count):
        return 100.0 * covered / count if count else 100.0

    print(f"{'unit':8} {'lines':>16} {'branches':>16} {'excluded':>9}")
    for unit in sorted(totals, key=lambda unit: (unit == "total", unit)):
        lines, lines_hit, branches, branches_hit, excluded = totals[unit]
        if not lines and not branches and unit != "total":
            continue
        print(f"{unit:8} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}%"
              f" {branches_hit:5}/{branches:<5} {percent(branches_hit, branches):5.1f}%"
              f" {excluded:9}")

    # cover points of the test plan
    unhit = [cover for cover in covers if cover[3] == 0]
    print(f"cover points: {len(covers) - len(unhit)}/{len(covers)} hit")
    for comment, name, line, count in unhit:
        print(f"  not hit: {comment} ({name})")

    with open(sys.argv[3], "w") as report:
        report.write("\n".join(missed) + "\n")
    print(f"uncovered points listed in {sys.argv[3]}")

    lines, lines_hit, branches, branches_hit, _ = totals["total"]
    ok = percent(lines_hit, lines) >= LIMIT and percent(branches_hit, branches) >= LIMIT
    if not ok:
        print(f"FAIL: total line or branch coverage below {LIMIT:.0f}%")
    if unhit:
        print("FAIL: cover points not hit")
    for name in unmeasured:
        print(f"FAIL: {name} is in no testbench and has no exclusion")
    if not lines:
        print("FAIL: no RTL coverage points in the data")
    return 0 if ok and not unhit and not unmeasured and lines else 1


if __name__ == "__main__":
    sys.exit(main())
