#!/usr/bin/env python3
"""Merge the Verilator coverage data of the test runs and report lines, branches and cover points."""
import argparse
import collections
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Verilator 5.052 writes one record per point, with its type (t), kind (o) and the lines it
# spans (S). Statement blocks are t=line with o=block. The arms of an if that has an else, and
# case items, are t=line too, with o=if, elsif, else or case. An if without an else gives a
# t=branch pair, o=if and o=else, and ?: gives t=branch cond_then and cond_else. A branch point
# may span no line. Every arm counts as a branch, and every point that spans lines counts for
# those lines. Cover properties are t=user. Its lcov export is not used, because it reports as branches
# only the points that share a line, and it counts cover properties as lines.
BLOCK_KINDS = {"block"}
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")
LINES_FIELD = re.compile(r"^\d+(-\d+)?(,\d+(-\d+)?)*$")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def read_list(path, seed):
    """Test names and seeds of a top-level list, in the runner's format."""
    runs = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                runs.append(parse_run(line, seed, path))
    return runs


def parse_run(line, seed, where):
    words = line.split()
    for word in words[1:]:
        match = re.fullmatch(r"seed=(\d+)", word)
        if not match:
            fail(f"{where}: cannot parse '{line}'")
        seed = int(match.group(1))
    return words[0], seed


def read_known(path):
    """Test names of the known-issues list, whatever run label or seed they carry."""
    names = set()
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0].endswith(":"):
                words = words[1:]
            if words:
                names.add(words[0])
    return names


def expected_files(args):
    """Each data file with the known issue that may leave it unwritten, or None."""
    known = read_known(args.known) if args.known else set()
    files = []
    runs = []
    for path in args.lists:
        runs += read_list(path, args.seed)
    for name, seed in sorted(set(runs)):
        files.append((os.path.join(args.data, "verilator", f"{name}_seed{seed}.dat"),
                      name if name in known else None))
    for line in args.random_start:
        name, seed = parse_run(line, args.seed, "--random-start")
        files.append((os.path.join(args.data, "verilator-random-start", f"{name}_seed{seed}.dat"),
                      name if name in known else None))
    for unit in args.units:
        files.append((os.path.join(args.data, "unit", f"{unit}.dat"),
                      unit if unit in args.known_units else None))
    return files


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Sums the merged points over instances, keyed by file, line, column, type and kind."""
    points = collections.Counter()
    with open(path, errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path}: not a coverage data file")
        for number, line in enumerate(handle, 2):
            line = line.rstrip("\n")
            match = RECORD.match(line)
            if not match:
                fail(f"{path}:{number}: cannot parse '{line[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: cannot parse field '{item[:40]}'")
                fields[key] = value
            try:
                key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"],
                       fields.get("S", ""))
            except (KeyError, ValueError):
                fail(f"{path}:{number}: a point without file, line, type or kind")
            points[key] += int(match.group(2))
    return points


def shipped_files(filelist):
    files = {}
    with open(filelist) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("+") or line.startswith("//"):
                continue
            rel = os.path.relpath(line.replace("${SHP_ROOT}", ROOT), ROOT)
            parts = rel.split(os.sep)
            if parts[0] != "rtl" or len(parts) < 3:
                fail(f"{filelist}: '{line}' is not in a unit folder under rtl/")
            files[rel] = parts[1]
    return files


def source(rel, cache={}):
    if rel not in cache:
        with open(os.path.join(ROOT, rel)) as handle:
            cache[rel] = [line.rstrip("\n") for line in handle]
    return cache[rel]


def macro_lines(text, name):
    """Lines of every invocation of a macro, continuation lines included."""
    found = set()
    pattern = re.compile(r"^\s*`" + re.escape(name) + r"\s*\(")
    for index, line in enumerate(text):
        if pattern.match(line):
            depth = 0
            for follow in range(index, len(text)):
                found.add(follow + 1)
                depth += text[follow].count("(") - text[follow].count(")")
                if depth <= 0:
                    break
    return found


def region_lines(text, directive):
    """Lines that simulation compiles and synthesis does not: from each `ifndef to its `endif,
    or from the `else of each `ifdef to its `endif, nesting counted."""
    found = set()
    depth = 0
    taking = False
    for index, line in enumerate(text):
        stripped = line.strip()
        if depth == 0:
            if stripped == "`" + directive:
                depth = 1
                taking = directive.startswith("ifndef")
                if taking:
                    found.add(index + 1)
            continue
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            depth += 1
        elif stripped.startswith("`endif"):
            depth -= 1
        elif depth == 1 and stripped.startswith("`else"):
            taking = not taking
        if taking or (depth == 1 and stripped.startswith("`else")):
            found.add(index + 1)
    return found


def function_lines(text, name):
    """Lines of a function, from its header to its endfunction."""
    found = set()
    pattern = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    for index, line in enumerate(text):
        if pattern.match(line):
            for follow in range(index, len(text)):
                found.add(follow + 1)
                if text[follow].strip().startswith("endfunction"):
                    break
    return found


def function_body_lines(text):
    found = set()
    inside = False
    for index, line in enumerate(text):
        stripped = line.strip()
        if re.match(r"^function\b", stripped):
            inside = True
        elif stripped.startswith("endfunction"):
            inside = False
        elif inside:
            found.add(index + 1)
    return found


def read_exclusions(path, files):
    """Each rule gives the excluded lines per file and its reason."""
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            try:
                words = shlex.split(line)
            except ValueError:
                fail(f"{path}:{number}: cannot parse")
            if len(words) < 4:
                fail(f"{path}:{number}: a rule needs a kind, a place, a match and a reason")
            kind, place, match, reason = words[0], words[1], words[2], " ".join(words[3:])
            lines = {}
            if kind in ("macro", "region", "function"):
                targets = files if place == "*" else [place]
                finder = {"macro": macro_lines, "region": region_lines,
                          "function": function_lines}[kind]
                for rel in targets:
                    if rel not in files:
                        fail(f"{path}:{number}: {rel} is not a shipped file")
                    found = finder(source(rel), match)
                    if found:
                        lines[rel] = found
            elif kind == "return-arm":
                targets = files if place == "*" else [place]
                pattern = re.compile(match)
                for rel in targets:
                    text = source(rel)
                    inside = function_body_lines(text)
                    found = {n for n in inside if pattern.search(text[n - 1])}
                    if found:
                        lines[rel] = found
            elif kind == "nocode":
                if place not in files:
                    fail(f"{path}:{number}: {place} is not a shipped file")
                lines[place] = set()
            elif kind == "line":
                rel, _, at = place.rpartition(":")
                if rel not in files or not at.isdigit():
                    fail(f"{path}:{number}: '{place}' is not a line of a shipped file")
                text = source(rel)
                at = int(at)
                if at > len(text) or text[at - 1].strip() != match:
                    fail(f"{path}:{number}: {place} no longer reads '{match}'")
                lines[rel] = {at}
            else:
                fail(f"{path}:{number}: unknown kind '{kind}'")
            # Code under a function or line rule must never run; macro and region rules take
            # simulation-only processes that do.
            rules.append({"text": f"{kind} {place} {match}", "reason": reason, "lines": lines,
                          "first_only": kind in ("line", "return-arm"),
                          "only_if_arm": kind == "return-arm",
                          "never_runs": kind in ("function", "line", "return-arm"),
                          "points": 0, "hits": 0})
    return rules


def read_known_unhit(path):
    known = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                fail(f"{path}:{number}: a cover point needs its reason")
            known[words[0]] = words[1].strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of the runs' data files")
    parser.add_argument("--lists", nargs="*", default=[])
    parser.add_argument("--random-start", nargs="*", default=[])
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--known", default=None, help="known-issues list of the top-level tests")
    parser.add_argument("--known-units", nargs="*", default=[])
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--cover-dir", required=True, help="folder of the bound cover modules")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-unhit", required=True)
    parser.add_argument("--merge", required=True, help="command that merges data files")
    parser.add_argument("--out", required=True, help="merged data file")
    parser.add_argument("--uncovered", action="store_true", help="list uncovered lines and arms")
    args = parser.parse_args()

    files = shipped_files(args.filelist)
    units = sorted(set(files.values()))
    listed = expected_files(args)
    missing = [path for path, known in listed if not known and not os.path.isfile(path)]
    if missing:
        for path in missing:
            print(f"coverage: missing data file {os.path.relpath(path, ROOT)}")
        fail(f"{len(missing)} of {len(listed)} data files missing")
    # A run that stops at its first error writes no data. Only a listed known issue may do that.
    for path, known in listed:
        if known and not os.path.isfile(path):
            print(f"coverage: not merged, {known} is a known issue and stopped before writing "
                  f"{os.path.relpath(path, ROOT)}")
    expected = [path for path, _ in listed if os.path.isfile(path)]
    extra = sorted(set(os.path.join(dirpath, name) for dirpath, _, names in os.walk(args.data)
                       for name in names if name.endswith(".dat")) - set(p for p, _ in listed)
                   - {os.path.abspath(args.out)})
    for path in extra:
        print(f"coverage: not merged, no run lists it: {os.path.relpath(path, ROOT)}")

    proc = subprocess.run(shlex.split(args.merge) + ["--write", args.out] + expected,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0 or not os.path.isfile(args.out):
        print(proc.stdout)
        fail("merging the data files failed")
    points = read_points(args.out)
    print(f"coverage: merged {len(expected)} data files, {len(points)} points")

    rules = read_exclusions(args.exclusions, files)
    known = read_known_unhit(args.known_unhit)
    cover_dir = os.path.relpath(os.path.abspath(args.cover_dir), ROOT)

    # LINES AND BRANCHES
    line_hits = collections.defaultdict(dict)   # file -> line -> count
    arms = collections.defaultdict(list)        # file -> [count]
    covers = collections.Counter()
    missed_arms = collections.defaultdict(set)
    kinds_seen = collections.Counter()
    for (path, line, column, kind, name, spans), count in points.items():
        rel = os.path.relpath(path if os.path.isabs(path) else os.path.join(ROOT, path), ROOT)
        if kind == "user":
            if rel in files or rel.startswith(cover_dir + os.sep):
                covers[f"{os.path.splitext(os.path.basename(rel))[0]}.{name}"] += count
            continue
        if rel not in files:
            continue
        if kind == "toggle":
            continue
        if kind not in ("line", "branch") or name not in BLOCK_KINDS | ARM_KINDS:
            fail(f"{rel}:{line}: point of type {kind} and kind {name} not understood")
        if spans and not LINES_FIELD.match(spans):
            fail(f"{rel}:{line}: cannot parse its lines '{spans}'")
        if not spans and kind != "branch":
            fail(f"{rel}:{line}: a {kind} point of kind {name} that spans no line")
        spanned = parse_lines(spans) if spans else set()
        lines = spanned | {line}
        # A line rule takes the points that start on its line, the others every point they touch
        rule = next((r for r in rules
                     if ({line} if r["first_only"] else lines) & r["lines"].get(rel, set())
                     and (not r["only_if_arm"] or (kind == "branch" and name == "if"))), None)
        if rule:
            rule["points"] += 1
            rule["hits"] += count
            continue
        kinds_seen[name] += 1
        if name in ARM_KINDS:
            arms[rel].append(count)
            if not count:
                missed_arms[rel].add((line, name))
        for number in spanned:
            line_hits[rel][number] = max(line_hits[rel].get(number, 0), count)

    table = {unit: [0, 0, 0, 0] for unit in units}
    for rel, unit in files.items():
        entry = table[unit]
        entry[0] += sum(1 for c in line_hits[rel].values() if c)
        entry[1] += len(line_hits[rel])
        entry[2] += sum(1 for c in arms[rel] if c)
        entry[3] += len(arms[rel])

    status = 0
    print()
    print(f"{'unit':10} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    totals = [0, 0, 0, 0]
    nocode = {rel for r in rules if r["text"].startswith("nocode ") for rel in r["lines"]}
    for rule in rules:
        if rule["text"].startswith("nocode "):
            rel = next(iter(rule["lines"]))
            rule["points"] = -1 if line_hits[rel] or arms[rel] else 0
    for unit in units:
        hit, total, arm_hit, arm_total = table[unit]
        if total == 0 and all(rel in nocode for rel, u in files.items() if u == unit):
            print(f"{unit:10} no statements (types and constants only)")
            continue
        if total == 0:
            print(f"coverage: unit {unit} has no points in the data")
            status = 1
            continue
        totals = [a + b for a, b in zip(totals, table[unit])]
        arm_pct = f"{100.0 * arm_hit / arm_total:>7.1f}%" if arm_total else f"{'-':>8}"
        print(f"{unit:10} {hit:>7}/{total:<7} {100.0 * hit / total:>6.1f}% "
              f"{arm_hit:>7}/{arm_total:<7} {arm_pct}")
    line_pct = 100.0 * totals[0] / max(totals[1], 1)
    branch_pct = 100.0 * totals[2] / max(totals[3], 1)
    print(f"{'design':10} {totals[0]:>7}/{totals[1]:<7} {line_pct:>6.1f}% "
          f"{totals[2]:>7}/{totals[3]:<7} {branch_pct:>7.1f}%")

    if args.uncovered:
        print()
        print("uncovered lines (L) and arms (B):")
        for rel in sorted(files):
            text = source(rel)
            marks = [(n, "L") for n, c in line_hits[rel].items() if not c]
            marks += [(n, f"B {kind}") for n, kind in missed_arms[rel]]
            for number, mark in sorted(marks):
                print(f"  {rel}:{number} {mark:12} {text[number - 1].strip()[:90]}")

    # EXCLUSIONS
    print()
    print("exclusions applied (points removed, rule, reason):")
    for rule in rules:
        if rule["text"].startswith("nocode "):
            print(f"  {'-':>6} {rule['text']}: {rule['reason']}")
            if rule["points"] < 0:
                print(f"coverage: '{rule['text']}' has points in the data")
                status = 1
            continue
        print(f"  {rule['points']:6} {rule['text']}: {rule['reason']}")
        if rule["never_runs"] and rule["hits"]:
            print(f"coverage: '{rule['text']}' excludes code that ran {rule['hits']} times")
            status = 1
        if rule["points"] == 0:
            print(f"coverage: exclusion '{rule['text']}' matches no point")
            status = 1

    # COVER POINTS
    print()
    print("cover points (hits, point):")
    unhit = []
    for name in sorted(covers):
        tag = ""
        if covers[name] == 0:
            tag = "  KNOWN " + known[name] if name in known else "  NOT HIT"
            if name not in known:
                unhit.append(name)
        print(f"  {covers[name]:10} {name}{tag}")
    for name in sorted(set(known) - set(covers)):
        print(f"coverage: known unhit point {name} is not in the data")
        status = 1
    for name in sorted(n for n in known if covers.get(n, 0) > 0):
        print(f"coverage: known unhit point {name} is hit now, take it off the list")
        status = 1
    if not covers:
        print("coverage: no cover points in the data")
        status = 1

    print()
    print(f"coverage: design lines {line_pct:.1f}% (target {LINE_TARGET:.0f}%), "
          f"branches {branch_pct:.1f}% (target {BRANCH_TARGET:.0f}%)")
    print(f"coverage: {len(covers)} cover points, {sum(1 for c in covers.values() if c)} hit, "
          f"{len([n for n in known if n in covers])} known unhit, {len(unhit)} not hit")
    if line_pct < LINE_TARGET or branch_pct < BRANCH_TARGET:
        status = 1
    if unhit:
        status = 1
    print(f"coverage: {'PASS' if status == 0 else 'FAIL'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
