#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run each on a copy of the tree."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line; the first that applies is taken.
OPERATORS = [
    ("eq-to-ne", re.compile(r" == "), " != "),
    ("ne-to-eq", re.compile(r" != "), " == "),
    ("and-to-or", re.compile(r" && "), " || "),
    ("or-to-and", re.compile(r" \|\| "), " && "),
    ("ge-to-gt", re.compile(r" >= "), " > "),
    ("lt-to-le", re.compile(r" < "), " <= "),
    ("gt-to-ge", re.compile(r" > "), " >= "),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("drop-not", re.compile(r"!(?=[A-Za-z_(])"), ""),
    ("drop-invert", re.compile(r"~(?=[A-Za-z_(])"), ""),
    ("bitand-to-bitor", re.compile(r" & "), " | "),
    ("bitor-to-bitand", re.compile(r" \| "), " & "),
    ("plus-to-minus", re.compile(r" \+ "), " - "),
    ("minus-to-plus", re.compile(r" - "), " + "),
]

CONTROL_WORDS = re.compile(r"state|_q\b.*<=.*(Idle|Wait|Run|Stop|Done|PD_|Q_)|\bif\b|\bcase\b|==|!=|&&|\|\|")
SKIP = re.compile(r"if \(!\w*rst|^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|assert|\w+_A:)|SHP_ASSERT|SHP_COVER|\$error|\$display|\|->|\|=>|\$stable|\$past|\$rose|\$fell|\bfor \(")


def apply_operator(text):
    for name, pattern, replacement in OPERATORS:
        if pattern.search(text):
            return name, pattern.sub(replacement, text, count=1)
    return None, None


def changed_lines(path, since):
    """Numbers of the lines of path that were added or changed after revision since."""
    out = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT, capture_output=True,
                         text=True, check=True).stdout
    lines = set()
    for hunk in re.finditer(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", out, re.M):
        start = int(hunk.group(1))
        count = 1 if hunk.group(2) is None else int(hunk.group(2))
        lines.update(range(start, start + count))
    return lines


def candidates(unit_dir, match=None, since=None):
    rows = []
    for dirpath, _, files in os.walk(os.path.join(ROOT, unit_dir)):
        for fname in sorted(files):
            if not fname.endswith(".sv") or (match and not re.search(match, fname)):
                continue
            path = os.path.join(dirpath, fname)
            allowed = changed_lines(path, since) if since else None
            with open(path) as handle:
                sim_only = False
                for number, text in enumerate(handle, start=1):
                    body = text.split("//", 1)[0].rstrip("\n")
                    if re.match(r"\s*`ifndef SYNTHESIS", body):
                        sim_only = True
                    elif re.match(r"\s*`endif", body):
                        sim_only = False
                    if sim_only or not body.strip() or SKIP.search(body):
                        continue
                    if allowed is not None and number not in allowed:
                        continue
                    name, _ = apply_operator(body)
                    if name:
                        kind = "control" if CONTROL_WORDS.search(body) else "data"
                        rows.append((os.path.relpath(path, ROOT), number, kind))
    return rows


def shuf(lines, count, seed):
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((str(seed) * 4096).encode())
    try:
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                             input="\n".join(lines) + "\n", text=True, capture_output=True, check=True)
    finally:
        os.unlink(source.name)
    return [line for line in out.stdout.splitlines() if line]


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def save(rows):
    header = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            header = [line for line in handle if line.startswith("#")]
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates(args.dir, args.match, args.since)
            if (c[0], str(c[1])) not in taken]
    control = [f"{f}:{n}" for f, n, k in pool if k == "control"]
    data = [f"{f}:{n}" for f, n, k in pool if k == "data"]
    want_control = (args.count + 1) // 2
    picked = shuf(control, want_control, args.seed)
    picked += shuf(data, args.count - len(picked), args.seed + 1)
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for entry in picked:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        body = text.split("//", 1)[0]
        operator, new_body = apply_operator(body)
        kind = "control" if CONTROL_WORDS.search(body) else "data"
        rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number, "kind": kind,
                     "operator": operator, "old": body.strip(), "new": new_body.strip(),
                     "test": args.test, "waiver": ""})
        next_id += 1
    save(rows)
    print(f"drew {len(picked)} rows for {args.unit}")
    return 0


EQY_TEMPLATE = """[gold]
read_slang -D SYNTHESIS shp_pkg.sv {cells} gold.sv --top {top}
prep -top {top}

[gate]
read_slang -D SYNTHESIS shp_pkg.sv {cells} gate.sv --top {top}
prep -top {top}

[strategy simple]
use sat
depth 5
"""


def prove_equivalent(row, work, target):
    """Prove the mutated module equal to the original with eqy, both read for synthesis.

    The wrapper cells are read beside it, so that a module holding a synchronizer elaborates.
    """
    proof = os.path.join(work, "eqy")
    os.makedirs(proof, exist_ok=True)
    shutil.copy(os.path.join(ROOT, "rtl", "pkg", "shp_pkg.sv"), proof)
    shutil.copy(os.path.join(ROOT, "rtl", "pkg", "shp_assert.svh"), proof)
    cells = sorted(name for name in os.listdir(os.path.join(ROOT, "rtl", "cells"))
                   if name.endswith(".sv"))
    for name in cells:
        shutil.copy(os.path.join(ROOT, "rtl", "cells", name), proof)
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(proof, "gold.sv"))
    shutil.copy(target, os.path.join(proof, "gate.sv"))
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(proof, "mutant.eqy"), "w") as handle:
        handle.write(EQY_TEMPLATE.format(top=top, cells=" ".join(cells)))
    proc = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=proof, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(proc.stdout)
    return "equivalent" if proc.returncode == 0 and "DONE (PASS" in proc.stdout else "survived"


def locate(lines, row):
    """Line index of the row's text: its recorded line, else the nearest line holding the same text."""
    number = int(row["line"]) - 1
    if number < len(lines) and row["old"] in lines[number]:
        return number
    found = [i for i, text in enumerate(lines) if text.strip() == row["old"].strip()]
    return min(found, key=lambda i: abs(i - number)) if found else None


def relocate(args):
    rows = load()
    for row in rows:
        with open(os.path.join(ROOT, row["file"])) as handle:
            number = locate(handle.readlines(), row)
        if number is None:
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']} line gone")
        elif number + 1 != int(row["line"]):
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']} moved to line {number + 1}")
            row["line"] = str(number + 1)
    save(rows)
    return 0


def keep_only(work, keep):
    """Empty a mutant's copy but for one log, because thirty copies with their builds fill a small disk."""
    for name in os.listdir(work):
        if name != keep:
            path = os.path.join(work, name)
            if os.path.isdir(path):
                shutil.rmtree(path)
            else:
                os.unlink(path)


def run_row(row, jobs):
    work = os.path.join(ROOT, "build", "mutants", f"m{int(row['id']):02d}")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns(".git", "build"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = locate(lines, row)
    if number is None:
        return "line gone"
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    if row["waiver"].startswith("equivalent"):
        outcome = prove_equivalent(row, work, target)
        keep_only(work, "eqy.log")
        return outcome
    # A unit run ends at its first failed check or error, because one failure already kills the row
    proc = subprocess.run(["make", "-C", work, f"JOBS={jobs}", "UNIT_PLUSARGS=+STOP_AT_FIRST_FAIL", "SIM_ERROR_LIMIT=1"]
                          + row["test"].split(),
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "mutant.log"), "w") as handle:
        handle.write(proc.stdout)
    keep_only(work, "mutant.log")
    if proc.returncode == 0:
        return "survived"
    if re.search(r"TEST FAILED|Assertion|assertion|\$error|[1-9]\d* failed|watchdog", proc.stdout):
        return "killed"
    return "build error"


def run(args):
    rows = [r for r in load() if r["test"] and (not args.ids or r["id"] in args.ids)]
    if not rows:
        print("mutants: no rows with a test to run")
        return 1
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        futures = {pool.submit(run_row, row, args.jobs): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome[row["id"]] = future.result()
            print(f"mutant {row['id']:>3} {row['unit']:8} {row['file']}:{row['line']} {row['operator']:16} "
                  f"{outcome[row['id']]}", flush=True)
    killed = sum(1 for v in outcome.values() if v == "killed")
    equivalent = sum(1 for v in outcome.values() if v == "equivalent")
    waived = [r for r in rows if outcome[r["id"]] == "survived" and r["waiver"]
              and not r["waiver"].startswith("equivalent")]
    bad = [r for r in rows if outcome[r["id"]] not in ("killed", "equivalent") and r not in waived]
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {len(waived)} waived, "
          f"{len(bad)} not killed")
    if len(waived) > 2:
        print("mutants: more than two waivers")
        return 1
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--unit", required=True)
    d.add_argument("--dir", required=True)
    d.add_argument("--match", default=None, help="regular expression on the file name")
    d.add_argument("--since", default=None, help="draw only lines added or changed after this revision")
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--seed", type=int, required=True)
    d.add_argument("--test", required=True, help="make arguments that run the catching test")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--parallel", type=int, default=1, help="rows run side by side")
    r.add_argument("--ids", nargs="*", default=None, help="run only these rows")
    sub.add_parser("relocate", help="move each row to the line that now holds its text")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "relocate": relocate}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
