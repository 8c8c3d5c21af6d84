#!/usr/bin/env python3
"""Run SymbiYosys jobs side by side and print one result line per job.

A job is FILE[:TASK], with FILE relative to the formal folder. Only a job
that ends in PASS passes. A job that fails, errors, stays undecided, passes
a time limit or leaves no result fails the run.
"""

import argparse
import concurrent.futures
import os
import re
import resource
import signal
import subprocess
import sys
import threading
import time

FORMAL_DIR = os.path.dirname(os.path.abspath(__file__))


def job_config(sby_file, task):
    """Options and engines of one task, as sby reads them."""
    cmd = ["sby", "--dumpcfg", os.path.basename(sby_file)] + ([task] if task else [])
    text = subprocess.run(cmd, cwd=os.path.dirname(sby_file), capture_output=True, text=True,
                          check=True).stdout
    section = None
    options = {}
    engines = []
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif section == "[options]" and line:
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "[engines]" and line:
            engines.append(line)
    return options, engines


def depth_text(options, engines):
    mode = options.get("mode")
    if mode == "prove" and all(e.startswith("abc pdr") for e in engines):
        return "unbounded"
    if "depth" not in options:
        return None
    if mode == "prove":
        return "induction depth %s" % options["depth"]
    return "depth %s" % options["depth"]


def run_job(job, build, cpu_limit, wall_limit):
    name = job.replace("/", "_").replace(":", "_").replace(".sby", "")
    path, _, task = job.partition(":")
    sby_file = os.path.join(FORMAL_DIR, path)
    log = os.path.join(build, name + ".log")
    result = {"job": job, "log": log, "cpu": 0.0, "wall": 0.0}
    try:
        options, engines = job_config(sby_file, task)
    except (subprocess.CalledProcessError, OSError) as err:
        result.update(status="ERROR", detail="no configuration (%s)" % err)
        return result
    depth = depth_text(options, engines)
    if depth is None:
        result.update(status="ERROR", detail="no depth given for mode %s" % options.get("mode"))
        return result

    def limit_cpu():
        resource.setrlimit(resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 5))

    env = dict(os.environ, TMPDIR="/tmp")
    cmd = ["sby", "-f", "-d", os.path.join(build, name), os.path.basename(sby_file)]
    cmd += [task] if task else []
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=os.path.dirname(sby_file), stdout=out,
                                stderr=subprocess.STDOUT, env=env, preexec_fn=limit_cpu,
                                start_new_session=True)
        timed_out = threading.Event()

        def stop():
            timed_out.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(wall_limit, stop)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
    result["wall"] = time.monotonic() - start
    result["cpu"] = usage.ru_utime + usage.ru_stime

    with open(log, errors="replace") as handle:
        text = handle.read()
    done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    if timed_out.is_set():
        result.update(status="TIMEOUT", detail="wall-clock limit of %d s" % wall_limit)
    elif re.search(r"returncode[ =]*-?(24|152)\b|SIGXCPU|CPU time limit", text):
        result.update(status="TIMEOUT", detail="CPU limit of %d s" % cpu_limit)
    elif not done:
        result.update(status="ERROR", detail="no result in the log")
    else:
        result.update(status=done[-1], detail=depth)
    if result["status"] == "PASS" and options.get("mode") == "cover":
        steps = [int(s) for s in re.findall(r"Reached cover statement in step (\d+)", text)]
        if steps:
            result["detail"] += ", last cover reached in step %d" % max(steps)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, help="folder for the logs and sby work folders")
    parser.add_argument("--jobs", type=int, default=1, help="jobs run side by side")
    parser.add_argument("--cpu-limit", type=int, default=600,
                        help="CPU seconds allowed to each process of a job")
    parser.add_argument("--wall-limit", type=int, default=1800, help="wall-clock seconds per job")
    parser.add_argument("job", nargs="+", help="FILE[:TASK] under formal/")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    start = time.monotonic()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_job, job, args.build, args.cpu_limit, args.wall_limit): job
                   for job in args.job}
        for future in concurrent.futures.as_completed(futures):
            res = future.result()
            results[res["job"]] = res
            print("formal: %-40s %-8s %s (%.0f s CPU, %.0f s wall)"
                  % (res["job"], res["status"], res["detail"], res["cpu"], res["wall"]), flush=True)

    wall = time.monotonic() - start
    cpu = sum(r["cpu"] for r in results.values())
    failed = [j for j in args.job if results[j]["status"] != "PASS"]
    lines = ["%-40s %-8s %s" % (j, results[j]["status"], results[j]["detail"]) for j in args.job]
    lines.append("%d jobs, %d failed, %.0f s wall, %.0f s CPU, %d side by side"
                 % (len(args.job), len(failed), wall, cpu, args.jobs))
    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("formal summary:")
    print("\n".join("  " + line for line in lines))
    for job in failed:
        print("formal: %s failed, see %s" % (job, results[job]["log"]))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
