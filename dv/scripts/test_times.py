#!/usr/bin/env python3
"""Build and run times of the last make test: a table by test, or the order file."""

import argparse
import os
import sys


def read_time(path):
    """Wall and CPU seconds of one timed step, or None where the step left no time."""
    try:
        fields = dict(line.split("\t", 1) for line in open(path).read().split("\n") if line)
        return float(fields["wall"]), float(fields["cpu"])
    except (OSError, KeyError, ValueError):
        return None


parser = argparse.ArgumentParser()
parser.add_argument("--build", required=True)
parser.add_argument("--builds", help="table of test, build name and build options")
parser.add_argument("--rst")
parser.add_argument("--order")
parser.add_argument("--partial", action="store_true", help="list tests without a time instead of failing")
parser.add_argument("--keep", action="store_true", help="keep the old time of every test without a new one")
args = parser.parse_args()

rows = []
for line in open(args.builds):
    test, build, options = (line.rstrip("\n").split("\t") + ["", ""])[:3]
    rows.append((test, build, options))

missing = []
table = []
for test, build, options in rows:
    run = read_time(os.path.join(args.build, "test", test + ".time"))
    compiled = read_time(os.path.join(args.build, "sim", build + ".time")) if build else None
    if run is None or (build and compiled is None):
        missing.append(test)
        continue
    table.append((test, options, compiled, run))

if missing and not args.partial:
    print("no time for: " + " ".join(missing), file=sys.stderr)
    sys.exit(1)

if args.order:
    kept = []
    if args.keep:
        measured = {test for test, _, _, _ in table}
        try:
            lines = [line for line in open(args.order).read().split("\n") if line and not line.startswith("#")]
        except OSError:
            lines = []
        for line in lines[1:]:
            test, seconds = line.split("\t")[:2]
            if test not in measured:
                kept.append((test, float(seconds)))
    order = [(test, run[1]) for test, _, _, run in table] + kept
    with open(args.order, "w") as out:
        out.write("# Written by make test-order from the CPU times of make test and make regress.\n")
        unlisted = [test for test in missing if test not in {row[0] for row in kept}]
        if unlisted:
            out.write(f"# {len(unlisted)} tests of the suite had no time and are not listed.\n")
        out.write("test\trun_cpu_s\n")
        for test, seconds in sorted(order, key=lambda row: -row[1]):
            out.write(f"{test}\t{seconds:.1f}\n")

if args.rst:
    header = ("Test", "Bench and build options", "Compile (s)", "Run (s)")
    lines = []
    for test, options, compiled, run in sorted(table, key=lambda row: -row[3][1]):
        build_cpu = f"{compiled[1]:.1f}" if compiled else "in run"
        lines.append((f"``{test}``", options, build_cpu, f"{run[1]:.1f}"))
    widths = [max(len(r[i]) for r in lines + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    with open(args.rst, "w") as out:
        out.write(rule + "\n")
        out.write("  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip() + "\n")
        out.write(rule + "\n")
        for r in lines:
            out.write("  ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip() + "\n")
        out.write(rule + "\n")
        builds = {}
        for _, options, compiled, _ in table:
            if compiled:
                builds[options] = compiled[1]
        total_run = sum(row[3][1] for row in table)
        out.write(f"\n{len(table)} tests, {len(builds)} builds: {sum(builds.values()):.0f} s of CPU "
                  f"to build and {total_run:.0f} s to run.\n")
        if missing:
            out.write(f"\nNot measured ({len(missing)}): {', '.join(missing)}.\n")
