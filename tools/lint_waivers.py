#!/usr/bin/env python3
"""Match the warnings of a synthesis or synthesis-lint log against the waiver file."""

import argparse
import os
import re
import sys

WARNING = re.compile(r"^Warning: \[(?P<code>[A-Z]+-\d+)\] (?P<text>.*)$")
HIDDEN = re.compile(r"^Note: \[(?P<code>[A-Z]+-\d+)\] (?P<count>\d+) more like these")
PLACE = re.compile(r"^(?P<file>[^\s:]+\.s?vh?):\d+: (?P<subject>\S+) (?P<rest>.*)$")
# SV-265 names the register or cell whose clock or gate the race reaches, after the input.
RACE = re.compile(r"^a change of \S+ makes (?:registers turn that meet in the clock or gate of "
                  r"(?P<gated>\S+) and act|(?P<taker>\S+) take)")


def read_waivers(path):
    """Waiver lines: CODE | file or - | register or message | reason."""
    waivers = {}
    errors = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 4 or not all(fields):
                errors.append(f"{path}:{number}: needs CODE | file | subject | reason")
                continue
            code, place, subject, reason = fields
            key = (code, place, subject)
            if key in waivers:
                errors.append(f"{path}:{number}: second waiver for {code} {place} {subject}")
                continue
            waivers[key] = reason
    return waivers, errors


def warning_key(code, text, root):
    match = PLACE.match(text)
    if not match:
        return (code, "-", text)
    place = match.group("file")
    if root and place.startswith(root + os.sep):
        place = place[len(root) + 1:]
    subject = match.group("subject")
    race = RACE.match(f"{subject} {match.group('rest')}")
    if race:
        subject = race.group("gated") or race.group("taker")
    return (code, place, subject)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--codes", default="", help="comma list of codes to check; all if empty")
    parser.add_argument("--status", type=int, default=0, help="exit status of the run that wrote the log")
    parser.add_argument("--root", default=os.environ.get("SHP_ROOT", ""))
    parser.add_argument("log")
    args = parser.parse_args()

    codes = {code for code in args.codes.split(",") if code}
    root = os.path.normpath(args.root) if args.root else ""
    waivers, failures = read_waivers(args.waivers)
    used = set()
    waived = 0
    seen = 0

    with open(args.log) as handle:
        lines = handle.read().splitlines()

    for line in lines:
        hidden = HIDDEN.match(line)
        if hidden and (not codes or hidden.group("code") in codes):
            failures.append(f"{hidden.group('count')} warnings of {hidden.group('code')} not listed, "
                            "so they cannot be matched")
            continue
        match = WARNING.match(line)
        if not match or (codes and match.group("code") not in codes):
            continue
        seen += 1
        key = warning_key(match.group("code"), match.group("text"), root)
        label = f"[{key[0]}] {key[1]}: {key[2]}"
        if key in waivers:
            used.add(key)
            waived += 1
            print(f"waived     {label}: {waivers[key]}")
        else:
            failures.append(f"not waived {label}")

    for key in sorted(set(waivers) - used):
        if not codes or key[0] in codes:
            print(f"not seen   [{key[0]}] {key[1]}: {key[2]}")

    for failure in failures:
        print(failure)
    if args.status != 0:
        print(f"the run ended with status {args.status}")
    print(f"lint warnings: {seen} seen, {waived} waived, {seen - waived} not waived")
    sys.exit(1 if failures or args.status != 0 or not os.path.getsize(args.log) else 0)


if __name__ == "__main__":
    main()
