#!/usr/bin/env python3
"""Line and branch figures of rtl/*.sv and the cover point counts of merged Verilator coverage data."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import OrderedDict, defaultdict

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
ARMS = {"if", "else", "elsif", "case"}
CODE_TYPES = {"line", "branch"}
COVER_TYPES = {"user", "covergroup"}


class DataError(Exception):
    pass


def read_points(path):
    points = []
    with open(path, "r", encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1:
                if text != HEADER:
                    raise DataError(f"{path}:1: not a Verilator coverage file: {text[:60]!r}")
                continue
            if not text:
                continue
            match = POINT.match(text)
            if not match:
                raise DataError(f"{path}:{number}: unparsed line {text[:80]!r}")
            fields = OrderedDict()
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    raise DataError(f"{path}:{number}: field without a value {item!r}")
                key, value = item.split("\x02", 1)
                fields[key] = value
            for key in ("t", "f", "l"):
                if key not in fields:
                    raise DataError(f"{path}:{number}: point without the field {key!r}")
            if not fields["l"].isdigit():
                raise DataError(f"{path}:{number}: line number {fields['l']!r}")
            points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(HEADER + "\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")


def synthesis_skips(path):
    """Line numbers that are compiled in simulation but not when SYNTHESIS is defined."""
    skipped = set()
    stack = []  # per open conditional: its kind and whether synthesis reads the current arm
    directive = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
    with open(path, "r", encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            match = directive.match(text)
            if match:
                word, name = match.groups()
                if word in ("ifdef", "ifndef"):
                    kind = word if name == "SYNTHESIS" else "other"
                    stack.append([kind, kind != "ifndef"])
                elif not stack:
                    raise DataError(f"{path}:{number}: `{word} without `ifdef")
                elif word == "endif":
                    stack.pop()
                else:
                    # synthesis takes the first arm of `ifdef SYNTHESIS and never that of `ifndef
                    stack[-1][1] = stack[-1][0] != "ifdef"
                continue
            if any(not reads for _, reads in stack):
                skipped.add(number)
    if stack:
        raise DataError(f"{path}: conditional left open at the end of the file")
    return skipped


def function_lines(path, name):
    """Line numbers of the one function NAME in a file, from its header to its endfunction."""
    header = re.compile(r"^\s*(static\s+)?function\b.*\b" + re.escape(name) + r"\s*\(")
    found = []
    inside = False
    with open(path, "r", encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not inside and header.match(text):
                inside = True
                found.append(set())
            if inside:
                found[-1].add(number)
                if re.match(r"^\s*endfunction\b", text):
                    inside = False
    if len(found) > 1 or inside:
        raise DataError(f"{path}: function {name} is declared {len(found)} times or not closed")
    return found[0] if found else set()


class Rule:
    def __init__(self, number, kind, pattern, text, reason):
        self.number = number
        self.kind = kind
        self.pattern = pattern
        self.text = text
        self.reason = reason
        self.lines = defaultdict(set)
        self.points = 0

    def label(self):
        detail = f" {self.text}" if self.text else ""
        return f"line {self.number}: {self.kind} {self.pattern}{detail}"


def read_rules(path, root):
    rules = []
    with open(path, "r", encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            if " | " not in text:
                raise DataError(f"{path}:{number}: no ' | ' before a reason")
            left, reason = text.split(" | ", 1)
            if not reason.strip():
                raise DataError(f"{path}:{number}: empty reason")
            words = left.split(None, 2)
            if len(words) < 2:
                raise DataError(f"{path}:{number}: expected KIND FILES [TEXT]")
            kind, pattern = words[0], words[1]
            line_text = words[2].strip() if len(words) == 3 else ""
            if kind not in ("not-synthesized", "line", "function"):
                raise DataError(f"{path}:{number}: unknown kind {kind!r}")
            if kind in ("line", "function") and not line_text:
                raise DataError(f"{path}:{number}: a {kind} rule needs a text or a name")
            rule = Rule(number, kind, pattern, line_text, reason.strip())
            files = sorted(glob.glob(os.path.join(root, pattern)))
            if not files:
                raise DataError(f"{path}:{number}: no file matches {pattern}")
            for name in files:
                relative = os.path.relpath(name, root)
                if kind == "not-synthesized":
                    rule.lines[relative] = synthesis_skips(name)
                elif kind == "function":
                    rule.lines[relative] = function_lines(name, line_text)
                else:
                    with open(name, "r", encoding="utf-8") as source:
                        found = [n for n, t in enumerate(source, 1) if t.strip() == line_text]
                    if len(found) > 1:
                        raise DataError(f"{path}:{number}: the text is on {len(found)} lines of {relative}")
                    rule.lines[relative] = set(found)
            if kind == "line" and not any(rule.lines.values()):
                raise DataError(f"{path}:{number}: no line of {pattern} reads {line_text!r}")
            if kind == "function" and not any(rule.lines.values()):
                raise DataError(f"{path}:{number}: no function {line_text} in {pattern}")
            rules.append(rule)
    if not rules:
        raise DataError(f"{path}: no rules")
    return rules


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def tool_summary(data, folder):
    """verilator_coverage's own line and branch counts of the same data."""
    result = subprocess.run(["verilator_coverage", "--annotate", folder, "--annotate-min", "1", data],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise DataError(f"verilator_coverage exited {result.returncode}: {result.stderr.strip()[:200]}")
    counts = {}
    for text in result.stdout.splitlines():
        match = re.match(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$", text)
        if match:
            counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch"):
        if kind not in counts:
            raise DataError(f"verilator_coverage printed no {kind} summary")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True, help="folder for rtl.dat, uncovered.txt and annotated/")
    parser.add_argument("--known", help="known failures: lines 'cover POINT reason' are read")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("data", help="merged coverage data of every run")
    args = parser.parse_args()

    known = {}
    try:
        if args.known:
            with open(args.known, "r", encoding="utf-8") as handle:
                for text in handle:
                    words = text.split("#", 1)[0].split(None, 2)
                    if len(words) == 3 and words[0] == "cover":
                        known[words[1]] = words[2].strip()
        points = read_points(args.data)
        rules = read_rules(args.exclusions, args.root)
    except (DataError, OSError, UnicodeDecodeError) as error:
        print(f"FAIL coverage-data ({error})")
        return 1
    if not points:
        print(f"FAIL coverage-data (no points in {args.data})")
        return 1

    # code points of rtl/*.sv, with the instance path and parameter set dropped so that both
    # variants and every instance of a module add into one point per source statement
    code = OrderedDict()
    covers = OrderedDict()
    excluded = 0
    unknown = set()
    for fields, count in points:
        kind = fields["t"]
        if kind in COVER_TYPES:
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("page", ""),
                   fields.get("o", ""), fields.get("bin", ""), fields.get("h", "") if kind == "covergroup" else "")
            entry = covers.setdefault(key, {"fields": fields, "count": 0, "paths": set()})
            entry["count"] += count
            entry["paths"].add(fields.get("h", ""))
            continue
        if kind not in CODE_TYPES:
            unknown.add(kind)
            continue
        source = os.path.normpath(fields["f"])
        if not fnmatch.fnmatch(source, "rtl/*.sv"):
            continue
        line = int(fields["l"])
        rule = next((r for r in rules if line in r.lines.get(source, ())), None)
        if rule:
            rule.points += 1
            excluded += 1
            continue
        # one module a file, so the file names the module for every parameter set
        module = os.path.splitext(os.path.basename(source))[0]
        merged = OrderedDict((k, v) for k, v in fields.items() if k not in ("h", "page"))
        merged["page"] = f"v_{kind}/{module}"
        merged["h"] = module
        key = tuple(merged.items())
        code[key] = code.get(key, 0) + count
    if unknown:
        print(f"FAIL coverage-data (points of unexpected kinds: {', '.join(sorted(unknown))})")
        return 1
    if not code:
        print("FAIL coverage-data (no line or branch points in rtl/*.sv)")
        return 1

    os.makedirs(args.out, exist_ok=True)
    rtl_data = os.path.join(args.out, "rtl.dat")
    write_points(rtl_data, [(OrderedDict(key), count) for key, count in code.items()])

    # figures: every line point, and every arm of a decision
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    line_hit = line_total = arm_hit = arm_total = implicit_hit = implicit_total = 0
    uncovered = []
    for key, count in code.items():
        fields = dict(key)
        source = os.path.normpath(fields["f"])
        is_line = fields["t"] == "line"
        is_arm = fields["t"] == "branch" or fields.get("o") in ARMS
        if is_line:
            line_total += 1
            line_hit += count > 0
            per_file[source][0] += count > 0
            per_file[source][1] += 1
        if is_arm:
            arm_total += 1
            arm_hit += count > 0
            per_file[source][2] += count > 0
            per_file[source][3] += 1
        if fields["t"] == "branch":
            implicit_total += 1
            implicit_hit += count > 0
        if count == 0:
            uncovered.append((source, int(fields["l"]), fields["t"], fields.get("o", "")))

    try:
        tool = tool_summary(rtl_data, os.path.join(args.out, "annotated"))
    except (DataError, OSError) as error:
        print(f"FAIL coverage-data ({error})")
        return 1
    if tool["line"] != (line_hit, line_total) or tool["branch"] != (implicit_hit, implicit_total):
        print(f"FAIL coverage-data (verilator_coverage counts line {tool['line']} and branch {tool['branch']}, "
              f"this script line {(line_hit, line_total)} and branch {(implicit_hit, implicit_total)})")
        return 1

    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        for source, line, kind, comment in sorted(uncovered):
            handle.write(f"{source}:{line} {kind} {comment}\n")

    print("file                          lines hit/total      arms hit/total")
    for source in sorted(per_file):
        lh, lt, ah, at = per_file[source]
        print(f"{source:28s} {lh:6d}/{lt:<6d} {percent(lh, lt):5.1f}%  {ah:5d}/{at:<5d} {percent(ah, at):5.1f}%")
    print(f"excluded {excluded} points:")
    for rule in rules:
        print(f"  {rule.points:5d} {rule.label()} ({rule.reason})")
    print(f"uncovered points listed in {os.path.join(args.out, 'uncovered.txt')}")

    status = 0
    for name, hit, total in (("line-coverage", line_hit, line_total), ("branch-coverage", arm_hit, arm_total)):
        figure = percent(hit, total)
        verdict = "PASS" if figure >= args.target else "FAIL"
        status |= verdict == "FAIL"
        note = "" if verdict == "PASS" else f", below {args.target:g}%"
        print(f"{verdict} {name} {figure:.1f}% ({hit}/{total} points{note})")

    # cover points of the whole build, each summed over its instances and both variants
    print(f"cover points ({len(covers)}):")
    zero = []
    known_zero = 0
    for key, entry in sorted(covers.items(), key=lambda item: (item[0][0], item[0][1], item[0][2])):
        fields = entry["fields"]
        if fields["t"] == "covergroup":
            name = fields.get("h", "")
        else:
            name = fields.get("page", "").split("/", 1)[-1] + "." + fields.get("o", "")
        where = f"{os.path.normpath(fields['f'])}:{fields['l']}"
        # default, ignore and illegal bins are printed but need no hit
        kind = fields.get("bin_type", "")
        note = f", {kind} bin" if kind else ""
        print(f"  {entry['count']:10d} {name} ({where}{note})")
        if entry["count"] == 0 and not kind:
            if name in known:
                print(f"KNOWN-FAIL cover-{name} (never hit; {known[name]})")
                known_zero += 1
            else:
                zero.append(name)
    if not covers:
        print("FAIL cover-points (no cover property or covergroup bin in the build)")
        status = 1
    elif zero:
        print(f"FAIL cover-points ({len(zero)} of {len(covers)} never hit: {', '.join(zero)})")
        status = 1
    else:
        note = f" but {known_zero} known failures" if known_zero else ""
        print(f"PASS cover-points ({len(covers)} points, every one hit{note})")
    return status


if __name__ == "__main__":
    sys.exit(main())
