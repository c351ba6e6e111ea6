#!/usr/bin/env python3
"""Pass or fail one layout from the reports of the flow: every net routed, no DRC violation left by
the router, no negative setup or hold slack at either corner, and a minimum and a maximum delay on
every port but the clock in the final constraints."""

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
PORT_DECLARATION = re.compile(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z0-9_$]*)\s*;")
PORT_DELAY = re.compile(r"set_(input|output)_delay\s+(-?[0-9.]+)\s+(.*)\[get_ports \{([^}]+)\}\]\s*$")
CLOCK_PORT = re.compile(r"create_clock\s.*\[get_ports \{([^}]+)\}\]")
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


def read_ports(path, top):
    ports = {}
    inside = False
    for line in read_lines(path):
        if re.match(rf"\s*module\s+{re.escape(top)}\b", line):
            inside = True
            continue
        if not inside:
            continue
        if re.match(r"\s*endmodule\b", line):
            break
        match = PORT_DECLARATION.match(line)
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                step = 1 if int(high) >= int(low) else -1
                for bit in range(int(low), int(high) + step, step):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise CheckError(f"{path}: no ports of module {top}")
    return ports


def read_port_delays(path):
    """Return the clock ports and, per port, the set of (direction, min or max) delays given."""
    text = "\n".join(read_lines(path)).replace("\\\n", " ")
    clocks = set()
    delays = {}
    for number, line in enumerate(text.splitlines(), 1):
        clock = CLOCK_PORT.search(line)
        if clock:
            clocks.update(clock[1].split())
        if not re.match(r"\s*set_(input|output)_delay\b", line):
            continue
        match = PORT_DELAY.match(line.strip())
        if not match:
            raise CheckError(f"{path}: cannot parse port delay '{line.strip()}'")
        direction, _, options, names = match.groups()
        flags = options.split()
        kinds = [kind for kind in ("min", "max") if f"-{kind}" in flags] or ["min", "max"]
        for name in names.split():
            for kind in kinds:
                delays.setdefault(name, set()).add((direction, kind))
    if not clocks:
        raise CheckError(f"{path}: no clock on a port")
    return clocks, delays


def missing_port_delays(ports, clocks, delays):
    missing = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        wanted = "output" if direction == "output" else "input"
        given = delays.get(name, set())
        for kind in ("min", "max"):
            if (wanted, kind) not in given:
                missing.append(f"{name} ({wanted} {kind})")
    return missing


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
    results = args.work / "results" / args.platform / args.top / args.variant
    failures = []
    try:
        signoff = read_signoff(reports / "6_signoff.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        route_log = int(last_match(logs / "5_2_route.log", ROUTE_VIOLATIONS)[1])
        area = last_match(logs / "6_report.log", DESIGN_AREA)
        seconds = flow_seconds(logs)
        ports = read_ports(results / "6_final.v", args.top)
        clocks, delays = read_port_delays(results / "6_final.sdc")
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

    missing = missing_port_delays(ports, clocks, delays)
    print(f"pnr {args.top}: {len(ports) - len(clocks & set(ports))} port bits besides the clock, "
          f"{len(missing)} minimum or maximum delays missing in the final constraints")
    if missing:
        failures.append("ports without delays: " + ", ".join(missing[:8]) + (" ..." if len(missing) > 8 else ""))

    for failure in failures:
        print(f"pnr {args.top}: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
