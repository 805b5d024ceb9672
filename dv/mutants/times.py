#!/usr/bin/env python3
"""Prints the times of the last make mutants: the wall time, and the job time by step."""
import glob
import os
import sys
import time

folder = sys.argv[1]
steps = {"copy": 0.0, "lint": 0.0, "test": 0.0}
by_test = {}
proofs = []
for path in sorted(glob.glob(os.path.join(folder, "times", "*.tsv"))):
    for line in open(path):
        fields = line.rstrip("\n").split("\t")
        if fields[0] == "row":
            _, _, test, copy, lint, run = fields
            steps["copy"] += float(copy)
            steps["lint"] += float(lint)
            steps["test"] += float(run)
            count, total = by_test.get(test, (0, 0.0))
            by_test[test] = (count + 1, total + float(run))
        elif fields[0] == "proof":
            proofs.append((fields[1], float(fields[2])))

start = float(open(os.path.join(folder, "start")).read())
rows = sum(count for count, _ in by_test.values())
print("mutants: %d s wall in all" % round(time.time() - start))
print("mutants: %d rows took %.0f s of job time (copy %.0f s, lint %.0f s, test %.0f s)"
      % (rows, sum(steps.values()), steps["copy"], steps["lint"], steps["test"]))
for test, (count, total) in sorted(by_test.items(), key=lambda item: -item[1][1]):
    print("mutants:   %-18s %2d rows, test %.0f s" % (test, count, total))
for name, seconds in proofs:
    print("mutants: equivalence job %s took %.0f s" % (name, seconds))
