#!/usr/bin/env python3
"""Pass or fail one layout from the reports of the flow: every net routed, no DRC violation left by
the router, and no negative setup or hold slack at either corner."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SIGNOFF_LINES = [
    (re.compile(r"corner (\w+) (setup|hold) worst_slack (-?[0-9.]+)$"), "slack"),
    (re.compile(r"signal_nets (\d+)$"), "signal_nets"),
    (re.compile(r"unrouted_nets (\d+)$"), "unrouted_nets"),
    (re.compile(r"instances (\d+)$"), "instances"),
    (re.compile(r"core_area_um2 ([0-9.]+)$"), "core_area"),
]

DRC_LINES = [
    re.compile(r"violation type: .+"),
    re.compile(r"\s*srcs: .*"),
    re.compile(r"\s*comment: .*"),
    re.compile(r"\s*bbox = .*"),
    re.compile(r"\s*$"),
]

ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
DESIGN_AREA = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec")


class CheckError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise CheckError(f"{path} is missing")
    return path.read_text(errors="replace").splitlines()


def read_signoff(path):
    values = {"slack": {}}
    for number, line in enumerate(read_lines(path), 1):
        for pattern, key in SIGNOFF_LINES:
            match = pattern.match(line)
            if not match:
                continue
            if key == "slack":
                values["slack"][(match[1], match[2])] = float(match[3])
            else:
                values[key] = float(match[1])
            break
        else:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in values["slack"]:
                raise CheckError(f"{path}: no {check} slack for corner {corner}")
    for key in ("signal_nets", "unrouted_nets", "instances", "core_area"):
        if key not in values:
            raise CheckError(f"{path}: no line for {key}")
    if values["signal_nets"] == 0:
        raise CheckError(f"{path}: no signal nets counted")
    return values


def count_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if not any(pattern.fullmatch(line) for pattern in DRC_LINES):
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
        if line.startswith("violation type:"):
            count += 1
    return count


def last_match(path, pattern):
    found = None
    for line in read_lines(path):
        match = pattern.search(line)
        if match:
            found = match
    if found is None:
        raise CheckError(f"{path}: no line matches '{pattern.pattern}'")
    return found


def flow_seconds(log_dir):
    total = 0.0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise CheckError(f"{log_dir} holds no step logs")
    for log in logs:
        for line in read_lines(log):
            match = ELAPSED.search(line)
            if match:
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True, type=Path, help="WORK_HOME of the flow")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    reports = args.work / "reports" / args.platform / args.top / args.variant
    logs = args.work / "logs" / args.platform / args.top / args.variant
    failures = []
    try:
        signoff = read_signoff(reports / "6_signoff.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        route_log = int(last_match(logs / "5_2_route.log", ROUTE_VIOLATIONS)[1])
        area = last_match(logs / "6_report.log", DESIGN_AREA)
        seconds = flow_seconds(logs)
    except CheckError as error:
        print(f"pnr {args.top}: {error}")
        return 1

    print(f"pnr {args.top}: {int(signoff['instances'])} instances with fill and tap cells, "
          f"design area {area[1]} um^2 "
          f"({area[2]}% of a core of {signoff['core_area']:.0f} um^2), "
          f"layout steps {seconds / 60:.1f} min")
    for corner in CORNERS:
        setup = signoff["slack"][(corner, "setup")]
        hold = signoff["slack"][(corner, "hold")]
        print(f"pnr {args.top}: {corner} worst setup slack {setup:+.1f} ps, "
              f"worst hold slack {hold:+.1f} ps")
        for check, slack in (("setup", setup), ("hold", hold)):
            if slack < 0:
                failures.append(f"negative {check} slack at {corner}")
    print(f"pnr {args.top}: {drc} router DRC violations in the report, {route_log} in the last "
          f"router iteration, {int(signoff['unrouted_nets'])} of {int(signoff['signal_nets'])} "
          f"signal nets unrouted")
    if drc or route_log:
        failures.append("router DRC violations")
    if signoff["unrouted_nets"]:
        failures.append("unrouted nets")

    for failure in failures:
        print(f"pnr {args.top}: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
