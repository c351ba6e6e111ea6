#!/usr/bin/env python3
"""Run the simulation tests listed in dv/**/*.tests.

A line reads NAME TOP FILELIST [seed=N] [random_init=INSTANCE_PATH] [timeout=SECONDS] [+plusarg ...],
with FILELIST relative to the repository root and '#' starting a comment. A test passes only if the
simulator exits 0 and its log holds a line 'TEST PASSED'.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

SIMULATOR = "poppy"
DEFAULT_TIMEOUT = 600
PASS_LINE = re.compile(r"^TEST PASSED\s*$", re.MULTILINE)
# a run ends at this many errors, so that a check that fires every clock cannot fill the disk
ERROR_LIMIT = 200
NAME_RE = re.compile(r"^[A-Za-z0-9_.-]+$")


class Test:
    def __init__(self, name, origin):
        self.name = name
        self.origin = origin
        self.top = None
        self.filelist = None
        self.seed = 1
        self.random_init = None
        self.timeout = DEFAULT_TIMEOUT
        self.plusargs = []
        self.error = None


def parse_line(words, origin, default_timeout):
    test = Test(words[0], origin)
    test.timeout = default_timeout
    if not NAME_RE.match(test.name):
        test.error = f"bad test name '{test.name}'"
        return test
    if len(words) < 3:
        test.error = "a test line needs NAME TOP FILELIST"
        return test
    test.top, test.filelist = words[1], words[2]
    for word in words[3:]:
        key, _, value = word.partition("=")
        if word.startswith("+"):
            test.plusargs.append(word)
        elif key == "seed" and value.isdigit():
            test.seed = int(value)
        elif key == "random_init" and value:
            test.random_init = value
        elif key == "timeout" and value.isdigit() and int(value) > 0:
            test.timeout = int(value)
        else:
            test.error = f"cannot parse '{word}'"
    return test


def read_tests(root, default_timeout, files=None):
    tests = []
    paths = [root / f for f in files] if files else sorted((root / "dv").rglob("*.tests"))
    for path in paths:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            words = text.split("#", 1)[0].split()
            if words:
                tests.append(parse_line(words, f"{path.relative_to(root)}:{number}", default_timeout))
    seen = {}
    for test in tests:
        if test.name in seen and not test.error:
            test.error = f"name also used at {seen[test.name]}"
        seen.setdefault(test.name, test.origin)
    return tests


def read_known_failures(path):
    known = {}
    if path.is_file():
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split(None, 1)
            if words:
                known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def link_tree(root, folder, scenes):
    # tests run in their own folder, which links the top-level entries of the tree so that paths
    # relative to the repository root resolve there as well
    for entry in root.iterdir():
        if entry.name in ("build", ".git"):
            continue
        (folder / entry.name).symlink_to(entry.resolve())
    # generated inputs that the tests read from the build folder
    if scenes.is_dir():
        (folder / "build").mkdir()
        (folder / "build" / "scenes").symlink_to(scenes.resolve())


def run_one(test, root, out, sim_threads, cache, scenes):
    if test.error:
        return test, "FAIL", f"{test.origin}: {test.error}", 0.0
    if not (root / test.filelist).is_file():
        return test, "FAIL", f"file list {test.filelist} is missing", 0.0

    start = time.monotonic()
    folder = out / test.name
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    log = folder / "sim.log"
    link_tree(root, folder, scenes)
    command = [SIMULATOR, "sim", "-f", test.filelist, "--top", test.top, "--seed", str(test.seed),
               "--threads", str(sim_threads), "--build-threads", str(sim_threads),
               "--status", "status.txt", "--status-ended", "--stop-after-errors", str(ERROR_LIMIT)]
    if cache:
        command += ["--cache", str(cache)]
    if test.random_init:
        command += [f"--two-state=random:{test.seed}", "--two-state-scope", test.random_init]
    command += test.plusargs
    (folder / "command.sh").write_text("cd \"$(dirname \"$0\")\" && " + " ".join(command) + "\n")

    with open(log, "wb") as handle:
        process = subprocess.Popen(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=test.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    elapsed = time.monotonic() - start
    status = (folder / "status.txt").read_text().split() if (folder / "status.txt").is_file() else []

    if code is None:
        return test, "FAIL", f"wall-clock time-out after {test.timeout} s", elapsed
    if status[:1] == ["refused"]:
        return test, "FAIL", "build error", elapsed
    if code != 0:
        return test, "FAIL", f"simulator exit {code}", elapsed
    if not passed(log):
        return test, "FAIL", "no 'TEST PASSED' line", elapsed
    return test, "PASS", "", elapsed


def passed(log):
    # a failing run can write gigabytes, so the log is scanned a line at a time
    with open(log, errors="replace") as handle:
        return any(PASS_LINE.search(line) for line in handle)


def read_times(path):
    times = {}
    if path.is_file():
        for text in path.read_text().splitlines():
            words = text.split()
            if len(words) == 2:
                try:
                    times[words[0]] = float(words[1])
                except ValueError:
                    pass
    return times


def longest_first(tests, times):
    # the times of the last run where there are any, else the wall-clock limit as a guess
    return sorted(tests, key=lambda t: (-times.get(t.name, -1.0), -t.timeout))


def select(tests, patterns):
    if not patterns:
        return tests, []
    chosen, unknown = [], []
    for pattern in patterns:
        hits = [t for t in tests if fnmatch.fnmatchcase(t.name, pattern)]
        if not hits:
            unknown.append(pattern)
        chosen += [t for t in hits if t not in chosen]
    return chosen, unknown


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--out", default="build/test", help="folder for the test folders")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="default wall-clock limit, s")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--scenes", help="folder of the generated scenes (default ROOT/build/scenes)")
    parser.add_argument("--cache", help="folder where the simulator keeps built models (default OUT/.cache)")
    parser.add_argument("--no-cache", action="store_true", help="build every model anew")
    parser.add_argument("--list", action="store_true", help="print the test names and stop")
    parser.add_argument("--tests-file", action="append", help="read the test lines of this file instead of dv/**/*.tests")
    parser.add_argument("tests", nargs="*", help="names or patterns, comma or space separated")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    out = Path(args.out).resolve()
    scenes = Path(args.scenes).resolve() if args.scenes else root / "build" / "scenes"
    tests = read_tests(root, args.timeout, args.tests_file)
    patterns = [p for word in args.tests for p in word.split(",") if p]
    tests, unknown = select(tests, patterns)
    if args.list:
        print("\n".join(t.name for t in tests))
        return 0
    known = read_known_failures(root / args.known)

    out.mkdir(parents=True, exist_ok=True)
    cache = None if args.no_cache else Path(args.cache).resolve() if args.cache else out / ".cache"
    times_file = out / ".times"
    times = read_times(times_file)
    results = []
    sim_threads = 1 if len(tests) > 1 else max(1, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, t, root, out, sim_threads, cache, scenes) for t in longest_first(tests, times)]
        for future in concurrent.futures.as_completed(futures):
            test, verdict, reason, elapsed = future.result()
            if elapsed:
                times[test.name] = elapsed
            if verdict == "FAIL" and test.name in known:
                verdict = "KNOWN-FAIL"
            note = reason
            if verdict == "PASS" and test.name in known:
                note = "listed as a known failure but passed"
            line = f"{verdict} {test.name} {elapsed:.1f}s"
            if note:
                line += f" ({note})"
            if verdict == "FAIL" and elapsed:
                line += f" log {os.path.relpath(out / test.name / 'sim.log')}"
            print(line, flush=True)
            results.append((test.name, verdict, note))

    for pattern in unknown:
        print(f"FAIL {pattern} 0.0s (no test of this name)")
        results.append((pattern, "FAIL", "no test of this name"))

    results.sort()
    times_file.write_text("".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(times.items())))
    with open(out / "results.txt", "w") as handle:
        for name, verdict, _ in results:
            handle.write(f"{verdict} {name}\n")

    passed = sum(1 for _, v, _ in results if v == "PASS")
    failed = sum(1 for _, v, _ in results if v == "FAIL")
    known_failed = [n for n, v, _ in results if v == "KNOWN-FAIL"]
    known_passed = [n for n, v, note in results if v == "PASS" and note]
    if known_passed:
        print("known failures that passed: " + ", ".join(known_passed))
    if known_failed:
        print("known failures: " + ", ".join(known_failed))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
