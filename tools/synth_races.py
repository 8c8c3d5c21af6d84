#!/usr/bin/env python3
"""List every synthesis warning of one code, past the 20 that gatesyn shows per code.

gatesyn prints at most 20 distinct warnings of a code, lowest line numbers first, and counts the
rest in a note ("N more like these"). That count can be larger than the number of distinct
lines, so the lines are listed and matched, not counted. When the note is there, the design
is linked once more (synth.tcl with SYN_LINK_ONLY=1) for each file that the log or the waiver
file names for the code, from a copy of the tree in which every other source file starts with
PAD blank lines, so that file's warnings come first. A last run moves all those files down
instead. Any warning it shows then lies in a file that neither names, and the run fails.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

WARNING = re.compile(r"^Warning: \[(?P<code>[A-Z]+-\d+)\] (?P<file>[^\s:]+):(?P<line>\d+): (?P<text>.*)$")
HIDDEN = re.compile(r"^Note: \[(?P<code>[A-Z]+-\d+)\] (?P<count>\d+) more like these")
SHOWN = 20
PAD = 4096
SOURCE_DIRS = ("rtl", "syn")
SOURCE_ENDS = (".sv", ".v")


def rel(path, root):
    path = os.path.normpath(path)
    return path[len(root) + 1:] if path.startswith(root + os.sep) else path


def parse(text, code, root):
    shown, hidden = [], 0
    for line in text.splitlines():
        match = WARNING.match(line)
        if match and match.group("code") == code:
            shown.append((rel(match.group("file"), root), int(match.group("line")), match.group("text")))
        more = HIDDEN.match(line)
        if more and more.group("code") == code:
            hidden += int(more.group("count"))
    return shown, hidden


def waived_files(path, code):
    files = set()
    with open(path) as handle:
        for line in handle:
            fields = [field.strip() for field in line.split("|")]
            if len(fields) == 4 and fields[0] == code and fields[1] != "-":
                files.add(fields[1])
    return files


def sources(root):
    found = []
    for top in SOURCE_DIRS:
        for folder, _, names in os.walk(os.path.join(root, top)):
            for name in names:
                found.append(rel(os.path.join(folder, name), root))
    return sorted(found)


def link_run(name, padded, root, work, code, env):
    """Links a copy of the tree with the files of padded moved down; returns the warnings."""
    tree = os.path.join(work, name)
    shutil.rmtree(tree, ignore_errors=True)
    for path in sources(root):
        with open(os.path.join(root, path)) as handle:
            text = handle.read()
        if path.endswith(SOURCE_ENDS) and path in padded:
            if text.count("\n") >= PAD:
                return None, f"{path} has {PAD} lines or more, so PAD must grow"
            text = "\n" * PAD + text
        os.makedirs(os.path.dirname(os.path.join(tree, path)), exist_ok=True)
        with open(os.path.join(tree, path), "w") as handle:
            handle.write(text)
    run_env = dict(env, SHP_ROOT=tree, SYN_OUT=tree, SYN_LINK_ONLY="1")
    result = subprocess.run([env.get("SYNTH", "gatesyn"), os.path.join(root, "tools", "synth.tcl")],
                            env=run_env, capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(tree + ".log", "w") as handle:
        handle.write(log)
    shutil.rmtree(tree, ignore_errors=True)
    if result.returncode != 0:
        return None, f"the link run {name} ended with status {result.returncode} ({tree}.log)"
    shown, _ = parse(log, code, tree)
    if not shown:
        return None, f"the link run {name} shows no warning of {code} ({tree}.log)"
    return shown, None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--work", required=True, help="folder for the copies of the tree")
    parser.add_argument("--out", required=True, help="every warning of the code, one a line")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--root", default=os.environ.get("SHP_ROOT", os.getcwd()))
    parser.add_argument("log")
    args = parser.parse_args()

    root = os.path.normpath(args.root)
    with open(args.log) as handle:
        shown, hidden = parse(handle.read(), args.code, root)
    found = {(f, text): line for f, line, text in shown}
    failures = []

    if hidden:
        targets = sorted({f for f, _, _ in shown} | waived_files(args.waivers, args.code))
        everything = [p for p in sources(root) if p.endswith(SOURCE_ENDS)]
        os.makedirs(args.work, exist_ok=True)
        jobs = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for target in targets:
                name = re.sub(r"[^A-Za-z0-9]+", "_", target)
                padded = set(everything) - {target}
                jobs[pool.submit(link_run, name, padded, root, args.work, args.code,
                                 dict(os.environ))] = target
            jobs[pool.submit(link_run, "rest", set(targets), root, args.work, args.code,
                             dict(os.environ))] = None
            for job in concurrent.futures.as_completed(jobs):
                target = jobs[job]
                warnings, error = job.result()
                if error:
                    failures.append(error)
                    continue
                if target is None:
                    # Every named file moved down: a warning above PAD is in a file named nowhere.
                    for f, line, text in warnings:
                        if line <= PAD:
                            failures.append(f"{args.code} in {f}, which neither the log nor the waivers name")
                            found[(f, text)] = line
                    continue
                own = [(f, line, text) for f, line, text in warnings if f == target]
                if len(own) >= SHOWN:
                    failures.append(f"{target} has {SHOWN} or more warnings of {args.code}, some may be hidden")
                for f, line, text in own:
                    found[(f, text)] = line
                print(f"{args.code} {target}: {len(own)}")

    with open(args.out, "w") as handle:
        for (f, text), line in sorted(found.items()):
            handle.write(f"Warning: [{args.code}] {os.path.join(root, f)}:{line}: {text}\n")
    for failure in failures:
        print(failure)
    print(f"{args.code}: the log counts {len(shown) + hidden}, {len(found)} distinct listed in {args.out}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
