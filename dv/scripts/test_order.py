#!/usr/bin/env python3
"""Order tests longest first by the times of the order file.

Each argument is TEST=BUILD in suite order. A test without a time takes the longest time of a
test of its build, and a test whose build has no time at all starts first, so that a new test is
never left to the end of the run.
"""

import sys


def read_times(path):
    times = {}
    try:
        lines = [line for line in open(path).read().split("\n") if line and not line.startswith("#")]
    except OSError:
        return times
    for line in lines[1:]:
        test, seconds = line.split("\t")[:2]
        times[test] = float(seconds)
    return times


times = read_times(sys.argv[1])
tests = [arg.split("=", 1) for arg in sys.argv[2:]]
longest = {}
for test, build in tests:
    if test in times:
        longest[build] = max(longest.get(build, 0.0), times[test])
order = sorted(tests, key=lambda tb: -times.get(tb[0], longest.get(tb[1], float("inf"))))
print(" ".join(test for test, _ in order))
