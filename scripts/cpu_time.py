#!/usr/bin/env python3
"""Run one command and print its wall and CPU time, its children's included."""
import resource
import subprocess
import sys
import time

if len(sys.argv) < 4 or sys.argv[2] != "--":
    sys.exit("usage: cpu_time.py LABEL -- COMMAND ...")
label = sys.argv[1]
started = time.time()
status = subprocess.call(sys.argv[3:])
usage = resource.getrusage(resource.RUSAGE_CHILDREN)
print(f"cpu-time: {label}: {time.time() - started:.0f} s wall, cpu {usage.ru_utime + usage.ru_stime:.0f} s",
      file=sys.stderr, flush=True)
sys.exit(status)
