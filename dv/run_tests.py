#!/usr/bin/env python3
"""Run the top-level test lists under one simulator and summarize."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

RESULT = re.compile(r"^TEST (PASSED|FAILED) (\S+)")
FIGURE = re.compile(r"^FIGURE (\S+) (\S+) (\S+)")


def read_list(path):
    names = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                names.append(line)
    return names


def run_one(command, name, seed, log_dir, timeout):
    log_path = os.path.join(log_dir, f"{name}.log")
    argv = [part.replace("{test}", name).replace("{seed}", str(seed)) for part in command]
    start = time.time()
    try:
        proc = subprocess.run(argv, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as err:
        output = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(output)
    verdicts = [m.group(1) for m in map(RESULT.match, output.splitlines()) if m and m.group(2) == name]
    figures = [m.groups() for m in map(FIGURE.match, output.splitlines()) if m]
    passed = code == 0 and verdicts == ["PASSED"]
    return name, passed, time.time() - start, figures, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--known", default=None, help="tests listed as known issues")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--label", default="sim")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    names = []
    for path in args.lists:
        names += read_list(path)
    known = set(read_list(args.known)) if args.known and os.path.exists(args.known) else set()
    os.makedirs(args.logs, exist_ok=True)
    if not names:
        print(f"{args.label}: no tests listed")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, command, n, args.seed, args.logs, args.timeout) for n in names]
        for future in concurrent.futures.as_completed(futures):
            name, passed, seconds, figures, log_path = future.result()
            tag = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
            print(f"{args.label}: {tag:5} {name} ({seconds:.0f} s) {'' if passed else log_path}", flush=True)
            for fig in figures:
                print(f"{args.label}: FIGURE {' '.join(fig)}", flush=True)
            results.append((name, passed))

    failed = [n for n, ok in results if not ok and n not in known]
    known_failed = [n for n, ok in results if not ok and n in known]
    passed = [n for n, ok in results if ok]
    print(f"{args.label}: {len(known_failed)} known issues failed as listed: {' '.join(sorted(known_failed))}")
    print(f"{args.label}: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
