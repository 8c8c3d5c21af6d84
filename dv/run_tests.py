#!/usr/bin/env python3
"""Run the top-level test lists under one simulator and summarize."""
import argparse
import concurrent.futures
import os
import re
import resource
import subprocess
import sys
import threading
import time

RESULT = re.compile(r"^TEST (PASSED|FAILED) (\S+)")
FIGURE = re.compile(r"^FIGURE (\S+) (\S+) (\S+)")
WALL_FACTOR = 4


def parse_entry(line, path):
    """A list line is a test name, optionally followed by seed=N."""
    words = line.split()
    if words[0].endswith(":"):
        raise SystemExit(f"{path}: a run label is only allowed in the known-issues list: '{line}'")
    seed = None
    for word in words[1:]:
        match = re.fullmatch(r"seed=(\d+)", word)
        if not match:
            raise SystemExit(f"{path}: cannot parse '{line}'")
        seed = int(match.group(1))
    return words[0], seed


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(parse_entry(line, path))
    return entries


def read_known(path, label):
    """Known-issue lines, each optionally starting with 'LABEL:' to hold for that run only."""
    known = set()
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 1)
            if words[0].endswith(":"):
                if words[0][:-1] != label:
                    continue
                line = words[1]
            known.add(label_of(*parse_entry(line, path)))
    return known


def label_of(name, seed):
    return name if seed is None else f"{name} seed={seed}"


def longest_first(entries, path):
    """Runs in the order of their CPU time in the table, longest first. A run that the table does
    not name starts first, because nothing says that it is short."""
    if not path or not os.path.exists(path):
        return entries
    seconds = {}
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                seconds[" ".join(words[:-1])] = float(words[-1])
    return sorted(entries, key=lambda entry: -seconds.get(label_of(*entry), float("inf")))


def run_one(command, name, seed, log_dir, timeout, seeded):
    log_path = os.path.join(log_dir, f"{name}_seed{seed}.log" if seeded else f"{name}.log")
    argv = [part.replace("{test}", name).replace("{seed}", str(seed)) for part in command]
    start = time.time()
    # The run writes straight to its log and is reaped with wait4, which gives its CPU time.
    # The limit is on CPU time, so that a loaded machine does not end a run early; the
    # wall-clock limit only catches a run that sleeps.
    with open(log_path, "w") as handle:
        proc = subprocess.Popen(argv, stdout=handle, stderr=subprocess.STDOUT)
        resource.prlimit(proc.pid, resource.RLIMIT_CPU, (timeout, timeout + 10))
        timer = threading.Timer(WALL_FACTOR * timeout, proc.kill)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timed_out = not timer.is_alive()
        timer.cancel()
        proc.returncode = code = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        if timed_out or cpu >= timeout - 1:
            handle.write(f"\nlimit of {timeout} s of CPU time or {WALL_FACTOR * timeout} s of wall-clock "
                         f"time reached\n")
            code = -1
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    verdicts = [m.group(1) for m in map(RESULT.match, output.splitlines()) if m and m.group(2) == name]
    figures = [m.groups() for m in map(FIGURE.match, output.splitlines()) if m]
    # Verilator reports a failed assertion and goes on, so its error lines fail the run too
    errors = [line for line in output.splitlines() if line.startswith("%Error")]
    passed = code == 0 and verdicts == ["PASSED"] and not errors
    return (label_of(name, seed if seeded else None), passed, time.time() - start,
            cpu, figures, log_path)


def main():
    if sys.argv[1:2] == ["--total"]:
        return total(sys.argv[2])
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", nargs="+", default=[])
    parser.add_argument("--tests", nargs="*", default=[], help="list lines given directly")
    parser.add_argument("--known", default=None, help="tests listed as known issues")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900, help="CPU seconds a run")
    parser.add_argument("--label", default="sim")
    parser.add_argument("--cpu-table", default=None, help="CPU seconds of earlier runs, to start the longest first")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    entries = []
    for path in args.lists:
        entries += read_list(path)
    entries += [parse_entry(line, "--tests") for line in args.tests]
    known = set()
    if args.known and os.path.exists(args.known):
        known = read_known(args.known, args.label)
    os.makedirs(args.logs, exist_ok=True)
    entries = longest_first(entries, args.cpu_table)
    if not entries:
        print(f"{args.label}: no tests listed")
        return 1

    # A known-issue line without a seed covers every seed of that test
    def is_known(label):
        return label in known or label.split()[0] in known

    results = []
    started = time.time()
    cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, command, name, args.seed if seed is None else seed,
                               args.logs, args.timeout, seed is not None)
                   for name, seed in entries]
        for future in concurrent.futures.as_completed(futures):
            name, passed, seconds, cpu_seconds, figures, log_path = future.result()
            cpu += cpu_seconds
            tag = "PASS" if passed else ("KNOWN" if is_known(name) else "FAIL")
            print(f"{args.label}: {tag:5} {name} ({seconds:.0f} s, cpu {cpu_seconds:.0f} s) "
                  f"{'' if passed else log_path}", flush=True)
            for fig in figures:
                print(f"{args.label}: FIGURE {' '.join(fig)}", flush=True)
            results.append((name, passed))

    failed = [n for n, ok in results if not ok and not is_known(n)]
    known_failed = [n for n, ok in results if not ok and is_known(n)]
    passed = [n for n, ok in results if ok]
    print(f"{args.label}: {len(results)} runs in {time.time() - started:.0f} s, cpu {cpu:.0f} s")
    print(f"{args.label}: {len(known_failed)} known issues failed as listed: {', '.join(sorted(known_failed))}")
    print(f"{args.label}: {len(passed)} passed, {len(failed)} failed")
    with open(os.path.join(args.logs, "summary.txt"), "w") as handle:
        handle.write(f"{len(passed)} {len(failed)} {len(known_failed)}\n")
    return 1 if failed else 0


def total(build):
    """Adds up the unit verdicts and the top-level summaries found below the build folder."""
    passed = failed = known = 0
    for dirpath, dirs, files in os.walk(build):
        # the mutant copies hold verdicts of their own, and the formal jobs a summary that make
        # formal reports
        dirs[:] = [d for d in dirs if d not in ("mutants", "formal")]
        for fname in files:
            path = os.path.join(dirpath, fname)
            if fname.endswith(".verdict"):
                word = open(path).read().strip()
                passed += word == "PASS"
                failed += word == "FAIL"
                known += word == "KNOWN"
            elif fname == "summary.txt":
                p, f, k = (int(x) for x in open(path).read().split())
                passed, failed, known = passed + p, failed + f, known + k
    print(f"test: {known} known issues failed as listed")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
