#!/usr/bin/env python3
"""Find the fastest test that kills each row of mutants.tsv and write picks.tsv."""
import argparse
import os
import subprocess
import sys
import tempfile
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
PICKS = os.path.join(HERE, "picks.tsv")
TIMES = os.path.join(ROOT, "dv", "tests", "times.tsv")
TOP_BENCHES = ("dv/tb/top/", "dv/tb/top_smoke/")
COPIED = ["Makefile", "tools", "rtl", "dv", "syn"]
HEADER = [
    "# Written by dv/mutants/pick.py: each row's mutant run against the tests whose bench holds",
    "# its file, unit benches first, then the top-level tests given. cpu_s is the build and run",
    "# CPU time in seconds, the build of a bench counted with each of its tests.",
]


def rows():
    with open(TABLE) as table:
        lines = [line.rstrip("\n") for line in table if not line.startswith("#")]
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:] if line]


def tests():
    """Every test of the suite, with its bench files and build."""
    out = subprocess.run(["make", "-s", "--no-print-directory", "-C", ROOT, "mutant-tests"],
                         check=True, capture_output=True, text=True).stdout
    found = {}
    for line in out.splitlines():
        name, benches, build = (line.split("\t") + ["", ""])[:3]
        found[name] = {"benches": benches.split(), "build": build}
    return found


def bench_files(path, seen=None):
    """Source files of a file list, nested lists included."""
    seen = set() if seen is None else seen
    words = open(os.path.join(ROOT, path)).read().split()
    files = set()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if nested not in seen:
                seen.add(nested)
                files |= bench_files(nested, seen)
            index += 2
            continue
        if word.endswith((".v", ".sv")):
            files.add(word)
        index += 1
    return files


def design_times():
    found = {}
    if os.path.exists(TIMES):
        for line in open(TIMES):
            parts = line.split()
            if len(parts) == 2 and not line.startswith("#"):
                try:
                    found[parts[0]] = float(parts[1])
                except ValueError:
                    pass
    return found


def read_time(path):
    values = {}
    if os.path.exists(path):
        for line in open(path):
            key, _, value = line.strip().partition("\t")
            values[key] = value
    return float(values.get("cpu", 0.0)), float(values.get("wall", 0.0))


def first_failure(log):
    if not os.path.exists(log):
        return ""
    for line in open(log, errors="replace"):
        low = line.lower()
        if "error" in low or "fail" in low or "watchdog" in low or "assert" in low:
            return " ".join(line.split())[:160]
    return ""


def judge(copy, test, limit):
    """Runs one test in the copy; result, CPU seconds of build and run, first failure line."""
    rc_path = os.path.join(copy, "build", "test", test + ".rc")
    log = os.path.join(copy, "build", "test", test + ".log")
    command = ["timeout", str(limit), "make", "-C", copy, "BUILD=build", "build/test/%s.rc" % test]
    code = subprocess.call(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if code == 124:
        return "time-out"
    if not os.path.exists(rc_path):
        return "build error"
    passed = open(rc_path).read().strip() == "0" and " passed, 0 failed" in open(log, errors="replace").read()
    return "survived" if passed else "killed"


def pick(row, suite, order, top_tests, log_dir):
    work = tempfile.mkdtemp()
    copy = os.path.join(work, "copy")
    os.mkdir(copy)
    subprocess.run("tar -cf - %s | tar -xf - -C %s" % (" ".join(COPIED), copy), shell=True,
                   cwd=ROOT, check=True)
    found = subprocess.run([sys.executable, os.path.join(HERE, "apply.py"), os.path.join(copy, row["file"]),
                            row["old"], row["new"], row["line"]],
                           check=True, capture_output=True, text=True).stdout.strip()
    results = []
    if found == "0":
        subprocess.call(["rm", "-rf", work])
        return [(row["id"], "-", "line gone", 0.0, "")]

    holds = {name: row["file"] in set().union(*(bench_files(b) for b in info["benches"]))
             for name, info in suite.items()}
    unit = [t for t in suite if holds[t] and not any(b.startswith(TOP_BENCHES) for b in suite[t]["benches"])]
    unit.sort(key=lambda t: (order.get(t, 1e9), t))
    top = [t for t in top_tests if t in suite and holds[t]]
    if row["test"] not in unit and row["test"] not in top:
        top.append(row["test"])

    built = {}
    best = None
    for group in (unit, top):
        for test in group:
            build = suite[test]["build"]
            # A test still running long after the best kill cannot be the fastest. The limit is
            # wall time, so it leaves room for a loaded machine.
            limit = 1200 if best is None else int(best * 6) + 20
            start = time.monotonic()
            result = judge(copy, test, limit)
            wall = time.monotonic() - start
            run_cpu, _ = read_time(os.path.join(copy, "build", "test", test + ".time"))
            if build and build not in built:
                built[build] = read_time(os.path.join(copy, "build", "sim", build + ".time"))[0]
            cpu = run_cpu + built.get(build, 0.0)
            note = first_failure(os.path.join(copy, "build", "test", test + ".log")) if result == "killed" else ""
            if result == "time-out":
                note = "stopped after %d s, slower than the best kill" % limit
            results.append((row["id"], test, result, cpu if result != "time-out" else wall, note))
            if log_dir and result == "killed":
                os.makedirs(log_dir, exist_ok=True)
                subprocess.call(["cp", os.path.join(copy, "build", "test", test + ".log"),
                                 os.path.join(log_dir, "%s.%s.log" % (row["id"], test))])
            if result == "killed" and (best is None or cpu < best):
                best = cpu
        if best is not None:
            break
    subprocess.call(["rm", "-rf", work])
    return results


def choose(picks_path):
    """The test of each row from picks.tsv. A row keeps its test unless a killing test is faster
    by more than the noise of one measurement beside other work, 1 s and a quarter of the time.
    A row that no test tried kills keeps its test."""
    tried = {}
    for line in open(picks_path):
        if line.startswith("#") or line.startswith("id\t"):
            continue
        name, test, result, cpu = line.rstrip("\n").split("\t")[:4]
        tried.setdefault(name, []).append((test, result, float(cpu)))
    chosen = {}
    for row in rows():
        runs = [(cpu, test) for test, result, cpu in tried.get(row["id"], []) if result == "killed"]
        if not runs:
            chosen[row["id"]] = row["test"]
            continue
        cpu, fastest = min(runs)
        own = [c for c, test in runs if test == row["test"]]
        if own and (own[0] - cpu <= 1.0 or own[0] - cpu <= 0.25 * own[0]):
            fastest = row["test"]
        chosen[row["id"]] = fastest
    return chosen


def write_table(chosen):
    """Rewrites the test column of mutants.tsv, and nothing else."""
    with open(TABLE) as table:
        lines = table.read().split("\n")
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if line.startswith("#") or len(fields) != 7 or fields[0] == "id":
            continue
        fields[6] = chosen[fields[0]]
        lines[index] = "\t".join(fields)
    with open(TABLE, "w") as table:
        table.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to try, all by default")
    parser.add_argument("--skip", default="", help="rows not to try")
    parser.add_argument("--top", default="smoke_2x2", help="top-level tests to try after the unit benches")
    parser.add_argument("--out", default=PICKS)
    parser.add_argument("--logs", default="", help="folder for the log of every killing run")
    parser.add_argument("--write", action="store_true",
                        help="set the test column of mutants.tsv from picks.tsv, run nothing")
    args = parser.parse_args()
    if args.write:
        chosen = choose(args.out)
        before = {row["id"]: row["test"] for row in rows()}
        write_table(chosen)
        for name, test in chosen.items():
            print("%s\t%s\t%s" % (name, before[name], test))
        return

    suite = tests()
    order = design_times()
    chosen = [row for row in rows() if (not args.ids or row["id"] in args.ids)
              and row["id"] not in args.skip.split()]
    with open(args.out, "w") as out:
        out.write("\n".join(HEADER) + "\n")
        out.write("id\ttest\tresult\tcpu_s\tnote\n")
        for row in chosen:
            for line in pick(row, suite, order, args.top.split(), args.logs):
                out.write("%s\t%s\t%s\t%.1f\t%s\n" % line)
                out.flush()
                print("%s\t%s\t%s\t%.1f\t%s" % line, flush=True)


if __name__ == "__main__":
    main()
