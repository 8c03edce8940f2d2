#!/usr/bin/env python3
"""Line, branch and cover-point figures of a merged verilator_coverage data file."""
import glob
import re
import sys
from collections import defaultdict

LIMIT = 90.0


def read_points(path):
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path) as data:
        for number, line in enumerate(data, 1):
            match = pattern.match(line.rstrip("\n"))
            if not match:
                if line.startswith("# SystemC::Coverage") or not line.strip():
                    continue
                sys.exit(f"{path}:{number}: not a coverage point")
            items = match.group(1).split("\x01")[1:]
            if not all("\x02" in item for item in items):
                sys.exit(f"{path}:{number}: not a coverage point")
            fields = dict(item.split("\x02", 1) for item in items)
            if not fields.get("f") or not fields.get("l", "").isdigit() or not fields.get("t"):
                sys.exit(f"{path}:{number}: point without file, line or type")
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


def read_plan(path):
    # names in the first section, which ends at the underline of the next heading
    with open(path) as plan:
        lines = plan.read().splitlines()
    names = []
    for line in lines[2:]:
        if line and set(line) <= set("=-~^"):
            break
        names += re.findall(r"``(c_\w+)``", line)
    if not names:
        sys.exit(f"{path}: no cover points in the first section")
    return names


def main():
    points = read_points(sys.argv[1])
    exclusions = read_exclusions(sys.argv[2])
    planned = read_plan(sys.argv[3])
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
    files = defaultdict(lambda: [0, 0])
    missed = []
    covers = []
    reached = []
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
            # a point that an exclusion calls unreachable must not be reached
            partial = [number for path, first, last, point, number in exclusions
                       if number in hit and not (first == 1 and last == 1000000)]
            if count > 0 and partial:
                reached.append(f"{name}:{line} {kind} {comment} (exclusion {partial[0]})")
            continue
        slot = 0 if kind == "line" else 2
        for group in (unit, "total"):
            totals[group][slot] += 1
            totals[group][slot + 1] += count > 0
        files[name][0] += 1
        files[name][1] += count > 0
        if count == 0:
            missed.append(f"{name}:{line} {kind} {comment}")
    totals["total"][4] = sum(totals[unit][4] for unit in totals if unit != "total")

    # every source needs points in the data or a whole-file exclusion
    seen = {name for name, *_ in points}
    unmeasured = []
    for name in sorted(glob.glob("rtl/**/*.v", recursive=True)):
        if name in seen:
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

    print("lowest files (lines and branches):")
    lowest = sorted(files, key=lambda name: (files[name][1] / files[name][0], name))
    for name in lowest[:5]:
        count, hit = files[name]
        print(f"  {name} {hit}/{count} {percent(hit, count):5.1f}%")

    # Every cover point in the data must be hit, and the test plan's must be
    # there. One that the plan does not name is only reported.
    unhit = [cover for cover in covers if cover[3] == 0]
    print(f"cover points: {len(covers) - len(unhit)}/{len(covers)} hit")
    for comment, name, line, count in unhit:
        print(f"  not hit: {comment} ({name})")
    found = {comment for comment, *_ in covers}
    absent = [name for name in planned if name not in found]
    for name in absent:
        print(f"  not in the data: {name}")
    for name in sorted(found - set(planned)):
        print(f"  not in the test plan: {name}")

    with open(sys.argv[4], "w") as report:
        report.write("\n".join(missed) + "\n")
    print(f"uncovered points listed in {sys.argv[4]}")

    lines, lines_hit, branches, branches_hit, _ = totals["total"]
    ok = percent(lines_hit, lines) >= LIMIT and percent(branches_hit, branches) >= LIMIT
    if not ok:
        print(f"FAIL: total line or branch coverage below {LIMIT:.0f}%")
    if unhit:
        print("FAIL: cover points not hit")
    if absent:
        print("FAIL: cover points of the test plan missing from the data")
    for name in unmeasured:
        print(f"FAIL: {name} has no coverage points in the data and no whole-file exclusion")
    for name in reached:
        print(f"FAIL: excluded point reached: {name}")
    if not lines or not branches:
        print("FAIL: no RTL line or branch points in the data")
    return 0 if (ok and not unhit and not absent and not unmeasured and not reached and lines
                 and branches) else 1


if __name__ == "__main__":
    sys.exit(main())
