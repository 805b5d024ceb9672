#!/usr/bin/env python3
"""Run a command and write its wall time and the CPU time of its processes, in seconds."""

import os
import resource
import subprocess
import sys
import time

out = sys.argv[1]
start = time.monotonic()
rc = subprocess.call(sys.argv[2:])
wall = time.monotonic() - start
usage = resource.getrusage(resource.RUSAGE_CHILDREN)
with open(out, "w") as f:
    f.write(f"wall\t{wall:.2f}\ncpu\t{usage.ru_utime + usage.ru_stime:.2f}\nrc\t{rc}\n")
sys.exit(rc)
