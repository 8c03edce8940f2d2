#!/usr/bin/env python3
"""Check the layouts of syn/pnr.sh from the flow's reports and logs."""
import re
import sys

SECTIONS = [
    "standard cells", "SRAM macros", "core area um2", "utilization percent",
    "unrouted signal nets", "worst max slack slow", "worst max slack fast",
    "worst min slack slow", "worst min slack fast", "worst recovery slack slow",
    "worst recovery slack fast", "worst removal slack slow", "worst removal slack fast",
    "failing hold endpoints at SRAM macro inputs slow",
    "failing hold endpoints at SRAM macro inputs fast", "power grid VDD", "power grid VSS"
]
DRC_LINE = re.compile(r"\s*(violation type: .+|srcs: .*|bbox = \( .+ \) - \( .+ \) on Layer \S+)$")


def read(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ValueError(f"cannot read {path} ({error.strerror})")


def sections(path):
    values = {}
    lines = read(path)
    for index in range(0, len(lines), 2):
        match = re.fullmatch(r"== (.+)", lines[index])
        if not match or index + 1 >= len(lines) or lines[index + 1].startswith("=="):
            raise ValueError(f"{path}:{index + 1}: unparsed line '{lines[index]}'")
        values[match.group(1)] = lines[index + 1]
    missing = [name for name in SECTIONS if name not in values]
    if missing:
        raise ValueError(f"{path}: section '{missing[0]}' missing")
    return values


def number(values, name, kind=float):
    try:
        return kind(values[name])
    except ValueError:
        raise ValueError(f"section '{name}' holds '{values[name]}', not a number")


def drc_count(path):
    count = 0
    for index, line in enumerate(read(path)):
        if not DRC_LINE.match(line):
            raise ValueError(f"{path}:{index + 1}: unparsed line '{line}'")
        count += "violation type:" in line
    return count


def last_match(path, pattern, what):
    found = [m for m in (re.search(pattern, line) for line in read(path)) if m]
    if not found:
        raise ValueError(f"{path}: no {what}")
    return found[-1]


def flow_worst_slack(path):
    lines = read(path)
    for index, line in enumerate(lines):
        if line.strip() == "finish report_worst_slack":
            for value in lines[index + 2:index + 6]:
                match = re.fullmatch(r"worst slack max (\S+)", value.strip())
                if match:
                    return float(match.group(1))
    raise ValueError(f"{path}: section 'finish report_worst_slack' missing or unparsed")


def check(work, unit):
    base = f"{work}/%s/ihp-sg13g2/{unit}_large/base"
    reports, logs = base % "reports", base % "logs"
    values = sections(f"{reports}/6_pnr_check.rpt")
    drc = drc_count(f"{reports}/5_route_drc.rpt")
    overflow = last_match(f"{logs}/5_1_grt.log", r"^Total\s+\d+\s+\d+\s+[\d.]+%\s+\d+ /\s+\d+ /\s+(\d+)$",
                          "total overflow of the final congestion report")
    router = last_match(f"{logs}/5_2_route.log", r"DRT-0199\]\s+Number of violations = (\d+)",
                        "detailed route violation count")
    last_match(f"{logs}/5_2_route.log", r"DRT-0198\] Complete detail routing", "end of routing")
    slack = {(check, corner): number(values, f"worst {check} slack {corner}")
             for check in ("max", "min", "recovery", "removal") for corner in ("slow", "fast")}
    flow_setup = flow_worst_slack(f"{reports}/6_finish.rpt")

    failures = []
    if int(overflow.group(1)):
        failures.append(f"global routing overflow {overflow.group(1)}")
    if int(router.group(1)) != drc:
        failures.append(f"router log ends at {router.group(1)} violations, its report lists {drc}")
    if abs(flow_setup - min(slack["max", "slow"], slack["max", "fast"])) > 0.01:
        failures.append(f"flow's worst setup slack {flow_setup} differs from the corners")
    if number(values, "unrouted signal nets", int):
        failures.append(f"{values['unrouted signal nets']} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    names = {"max": "setup", "min": "hold", "recovery": "recovery", "removal": "removal"}
    for (check, corner), value in slack.items():
        if value < 0:
            failures.append(f"{names[check]} slack {value} ns at {corner}")
    for net in ("VDD", "VSS"):
        if values[f"power grid {net}"] != "connected":
            failures.append(f"{net} grid not connected")

    print(f"pnr {unit} (large): {values['standard cells']} cells, {values['SRAM macros']} SRAM macros,"
          f" core {float(values['core area um2']) / 1e6:.3f} mm2,"
          f" utilization {values['utilization percent']}%")
    print(f"pnr {unit} (large): worst setup slack slow {slack['max', 'slow']:+.3f} ns"
          f" (fast {slack['max', 'fast']:+.3f} ns), worst hold slack slow"
          f" {slack['min', 'slow']:+.3f} ns, fast {slack['min', 'fast']:+.3f} ns, DRC {drc}")
    print(f"pnr {unit} (large): worst recovery slack slow {slack['recovery', 'slow']:+.3f} ns"
          f" (fast {slack['recovery', 'fast']:+.3f} ns), worst removal slack slow"
          f" {slack['removal', 'slow']:+.3f} ns, fast {slack['removal', 'fast']:+.3f} ns")
    return failures


def main():
    work, units = sys.argv[1], sys.argv[2:]
    failed = not units
    for unit in units:
        try:
            failures = check(work, unit)
        except ValueError as error:
            failures = [str(error)]
        print(f"{'FAIL' if failures else 'PASS'} pnr {unit}" +
              "".join(f"\n  {failure}" for failure in failures))
        failed |= bool(failures)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
