#!/usr/bin/env python3

import argparse
import concurrent.futures
import hashlib
import os
import re
import subprocess
import sys
import time
from collections import defaultdict

TARGET = 90.0

# Units in the order of the table, each with the RTL file names it owns
UNITS = [
    "euf_ing", "euf_stg", "euf_inj", "euf_rtr", "euf_ntf", "euf_ejc", "euf_seq", "euf_mode",
    "euf_rfi", "euf_requant", "euf_pwr", "euf_csr", "euf_tgt", "euf_tile", "euf_top", "common"
]

# The loop limits keep the test tasks of the top bench from being unrolled, and the split
# options keep the array's evaluation in functions of a size the compiler handles at -O1.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--x-initial",
    "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Wno-MULTIDRIVEN", "--unroll-count", "1", "--unroll-stmts", "1", "--output-split", "20000",
    "--output-split-cfuncs", "5000", "--skip-identical"
]
OPT = "-O1"

# A coroutine cannot be split. A file whose longest function is a coroutine past this many lines
# (a test with all its tasks inlined) is compiled without optimization, which takes a fraction of
# the time, while the model's evaluation stays at OPT.
LARGE_COROUTINE = 2000


def unit_of(path):
    """Unit of an RTL file, or None for a file outside rtl/."""
    if not path.startswith("rtl/"):
        return None
    if path.startswith("rtl/common/") or path.startswith("rtl/include/"):
        return "common"
    name = os.path.splitext(os.path.basename(path))[0]
    owners = [unit for unit in UNITS if name == unit or name.startswith(unit + "_")]
    return max(owners, key=len) if owners else name


# TEST TABLE
def read_tests(path):
    tests = []
    with open(path) as table:
        for row in table:
            fields = row.rstrip("\n").split("\t")
            if len(fields) != 5 or not fields[0]:
                continue
            name, benches, top, seed, args = fields
            args = re.sub(r"-G\s+", "-G", args).split()
            build = [a for a in args if a.startswith("-G") or a.startswith("+define+")]
            run = [a for a in args if a not in build]
            if not any(a.startswith("+verilator+seed+") for a in run):
                run.append("+verilator+seed+" + seed)
            tests.append({
                "name": name,
                "benches": benches.split(),
                "top": top,
                "build": build,
                "run": run
            })
    return tests


def build_key(test):
    text = " ".join(test["benches"] + [test["top"]] + test["build"])
    label = "_".join(re.sub(r"[^A-Za-z0-9]+", "", a) for a in test["build"])
    digest = hashlib.sha1(text.encode()).hexdigest()[:8]
    return f"{test['top']}_{label}_{digest}" if label else f"{test['top']}_{digest}"


# BUILD AND RUN
class JobServer:
    """A pool of job tokens in a named pipe, shared by the compiles of every build (through
    make's jobserver) and by the runs, so that no more than the given number of jobs run."""

    def __init__(self, path, jobs):
        if os.path.exists(path):
            os.remove(path)
        os.mkfifo(path)
        self.path = os.path.abspath(path)
        self.fd = os.open(path, os.O_RDWR)
        os.write(self.fd, b"+" * jobs)

    def take(self):
        return os.read(self.fd, 1)

    def give(self, token):
        os.write(self.fd, token)

    def make_env(self):
        # A make started here holds one job of its own, which is the token its caller took.
        env = dict(os.environ)
        env["MAKEFLAGS"] = f"-j --jobserver-auth=fifo:{self.path}"
        return env


JOBS = None


def longest_function(path):
    """Length in lines and signature of the longest function of a generated C++ file."""
    longest = (0, "")
    start = 0
    signature = ""
    with open(path, errors="replace") as handle:
        for number, row in enumerate(handle):
            if row[:1].isalpha() and row.rstrip().endswith(") {"):
                start, signature = number, row
            elif row.startswith("}"):
                longest = max(longest, (number - start, signature))
    return longest


def build(out, key, test):
    token = JOBS.take()
    try:
        return build_now(out, key, test)
    finally:
        JOBS.give(token)


def build_now(out, key, test):
    obj = os.path.join(out, "obj", key)
    log = os.path.join(out, "obj", key + ".log")
    os.makedirs(obj, exist_ok=True)
    model = "V" + test["top"]
    cmd = ["verilator"] + VERILATOR_FLAGS + ["--top-module", test["top"], "-Mdir", obj]
    for bench in test["benches"]:
        cmd += ["-f", bench]
    cmd += test["build"]
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return key, False, log
        large = os.path.join(obj, "large.mk")
        rules = f"OPT_FAST = {OPT}\nOPT_SLOW = -O0\n"
        for name in sorted(os.listdir(obj)):
            if not name.endswith(".cpp"):
                continue
            lines, signature = longest_function(os.path.join(obj, name))
            if lines > LARGE_COROUTINE and signature.startswith("VlCoroutine"):
                rules += f"{name[:-4]}.o: OPT_FAST = -O0\n"
                rules += f"{name[:-4]}.o: VK_PCH_I_FAST = -include {model}__pch.h\n"
        # An unchanged rule file keeps its date, so that make rebuilds nothing of an unchanged
        # model.
        old = open(large).read() if os.path.exists(large) else None
        if old != rules:
            with open(large, "w") as handle_rules:
                handle_rules.write(rules)
        cmd = ["make", "-C", obj, "-f", model + ".mk", "-f", "large.mk", model]
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT,
                                env=JOBS.make_env())
    binary = os.path.join(obj, model)
    return key, result.returncode == 0 and os.path.exists(binary), log


def run(out, key, test, timeout):
    token = JOBS.take()
    begin = time.time()
    try:
        return run_now(out, key, test, timeout) + (time.time() - begin, )
    finally:
        JOBS.give(token)


def run_now(out, key, test, timeout):
    name = test["name"]
    binary = os.path.join(out, "obj", key, "V" + test["top"])
    dat = os.path.join(out, "tests", name + ".dat")
    log = os.path.join(out, "tests", name + ".log")
    for stale in (dat, os.path.join(out, "tests", name + ".rc")):
        if os.path.exists(stale):
            os.remove(stale)
    cmd = [binary] + test["run"] + ["+verilator+coverage+file+" + dat]
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        try:
            rc = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT,
                                timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            rc = "timeout"
    with open(os.path.join(out, "tests", name + ".rc"), "w") as handle:
        handle.write(f"{rc}\n")
    return judge(out, name)


def random_start(test):
    """A run that starts from Verilator's random reset values rather than from zero."""
    return any(re.fullmatch(r"\+verilator\+rand\+reset\+[12]", arg) for arg in test["run"])


def judge(out, name):
    """A run passes on exit code 0, a closing pass line, no error line and a coverage file."""
    log = os.path.join(out, "tests", name + ".log")
    dat = os.path.join(out, "tests", name + ".dat")
    try:
        with open(os.path.join(out, "tests", name + ".rc")) as handle:
            rc = handle.read().strip()
        with open(log, errors="replace") as handle:
            text = handle.read()
    except OSError:
        return name, False, "not run", log
    closing = re.findall(r"\b\d+ passed, 0 failed", text)
    failed = re.search(r"\b\d+ passed, [1-9]\d* failed", text)
    errors = "%Error" in text
    passed = rc == "0" and bool(closing) and not failed and not errors and os.path.exists(dat)
    return name, passed, rc, log


# COVERAGE DATA
def read_points(path):
    """Coverage points of the RTL, merged over instances: {(file, line, col, kind, label): (count, lines)}."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for row in handle:
            match = pattern.match(row.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            source = os.path.normpath(fields.get("f", ""))
            if not source.startswith("rtl/") or fields.get("t") not in ("line", "branch"):
                continue
            key = (source, int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                   fields.get("o", ""))
            span = set()
            for part in fields.get("S", "").split(","):
                if "-" in part:
                    low, high = part.split("-")
                    span.update(range(int(low), int(high) + 1))
                elif part:
                    span.add(int(part))
            count = int(match.group(2))
            old = points.get(key)
            if old:
                points[key] = (max(old[0], count), old[1] | span)
            else:
                points[key] = (count, span)
    return points


def read_exclusions(doc):
    """Rows of the list table titled "Coverage exclusions": (file, text, points, reason)."""
    rows = []
    inside = False
    with open(doc) as handle:
        for row in handle:
            if row.startswith(".. list-table:: Coverage exclusions"):
                inside = True
                continue
            if not inside:
                continue
            if row.strip() and not row.startswith(" "):
                break
            item = row.strip()
            if item.startswith("* - "):
                rows.append([item[4:]])
            elif item.startswith("- ") and rows:
                rows[-1].append(item[2:])
            elif item and rows and not item.startswith(":"):
                rows[-1][-1] += " " + item
    cells = [[cell.strip().strip("`") for cell in row] for row in rows]
    for row in cells:
        if len(row) != 4:
            raise SystemExit(f"coverage exclusion row without four cells: {row}")
    return [tuple(row) for row in cells[1:]]


def find_text(lines, text):
    """Line numbers that a row's text names. "A ... B" names the first line holding B after the
    one line holding A, for a line whose own text occurs more than once in the file."""
    anchor, _, piece = text.rpartition(" ... ")
    found = [n + 1 for n, line in enumerate(lines) if (anchor or piece) in line]
    if not anchor or len(found) != 1:
        return found
    return [n + 1 for n in range(found[0], len(lines)) if piece in lines[n]][:1]


def apply_exclusions(points, exclusions, root, reset_points):
    """Marks excluded lines and branches; returns (excluded lines, excluded branches, problems,
    notes). An excluded point that only runs from a random start state reached is a note, since
    such a run evaluates registers without reset at values that no run from reset gives them."""
    lines_out = set()
    branches_out = set()
    problems = []
    notes = []
    sources = {}
    for source, text, points_cell, reason in exclusions:
        # A branch row may name one arm by Verilator's label (if, else, cond_then, cond_else)
        kind, _, arm = points_cell.partition(" ")
        if kind not in ("line", "branch", "both") or (arm and kind == "line") \
                or arm not in ("", "if", "else", "cond_then", "cond_else"):
            problems.append(f"exclusion with unknown points: {points_cell}")
            continue
        if source not in sources:
            try:
                with open(os.path.join(root, source)) as handle:
                    sources[source] = handle.read().split("\n")
            except OSError:
                problems.append(f"exclusion names a missing file: {source}")
                continue
        found = find_text(sources[source], text)
        if len(found) != 1:
            problems.append(f"exclusion text found {len(found)} times in {source}: {text}")
            continue
        line = found[0]
        hit_points = []
        for key, (count, span) in points.items():
            if key[0] != source:
                continue
            if kind in ("line", "both") and line in span:
                lines_out.add((source, line))
                if count:
                    hit_points.append(key)
            if kind in ("branch", "both") and key[3] == "branch" and key[1] == line \
                    and arm in ("", key[4]):
                branches_out.add(key)
                if count:
                    hit_points.append(key)
        if kind in ("line", "both") and (source, line) not in lines_out:
            problems.append(f"exclusion matches no line point: {source}:{line}")
        from_reset = [key for key in hit_points if reset_points.get(key, (0, ))[0]]
        if from_reset:
            problems.append(f"excluded but reached from reset: {source}:{line} ({text})")
        elif hit_points:
            notes.append(f"excluded, reached only from a random start state: {source}:{line} "
                         f"({text})")
    return lines_out, branches_out, problems, notes


def figures(points, lines_out, branches_out):
    lines = defaultdict(int)
    for (source, _, _, _, _), (count, span) in points.items():
        for line in span:
            lines[(source, line)] = max(lines[(source, line)], count)
    result = defaultdict(lambda: [0, 0, 0, 0, 0, 0, 0, 0])
    for (source, line), count in lines.items():
        row = result[unit_of(source)]
        row[0] += count > 0
        row[1] += 1
        if (source, line) not in lines_out:
            row[4] += count > 0
            row[5] += 1
    for key, (count, _) in points.items():
        if key[3] != "branch":
            continue
        row = result[unit_of(key[0])]
        row[2] += count > 0
        row[3] += 1
        if key not in branches_out:
            row[6] += count > 0
            row[7] += 1
    return result, lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_uncovered(path, points, lines, lines_out, branches_out, root):
    texts = {}

    def text_of(source, line):
        if source not in texts:
            with open(os.path.join(root, source), errors="replace") as handle:
                texts[source] = handle.read().split("\n")
        return texts[source][line - 1].strip() if line <= len(texts[source]) else ""

    with open(path, "w") as handle:
        for (source, line), count in sorted(lines.items()):
            if count == 0 and (source, line) not in lines_out:
                handle.write(f"line    {source}:{line}  {text_of(source, line)}\n")
        for key in sorted(points):
            if key[3] == "branch" and points[key][0] == 0 and key not in branches_out:
                handle.write(f"branch  {key[0]}:{key[1]}:{key[2]} {key[4]}  "
                             f"{text_of(key[0], key[1])}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--doc", default="doc/verification.rst")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--known", default="")
    parser.add_argument("--only", default="", help="run only these tests (for a partial look)")
    parser.add_argument("--report", action="store_true",
                        help="no builds or runs, only the figures of the runs already made")
    opts = parser.parse_args()
    root = os.getcwd()
    tests = read_tests(opts.tests)
    if opts.only:
        tests = [t for t in tests if t["name"] in opts.only.split()]
    known = set(opts.known.split())
    os.makedirs(os.path.join(opts.out, "tests"), exist_ok=True)

    if opts.report:
        outcome = {}
        for test in tests:
            name, passed, rc, log = judge(opts.out, test["name"])
            outcome[name] = (passed, rc, log)
    else:
        outcome = build_and_run(opts, tests)
    return report(opts, tests, outcome, known, root)


def build_and_run(opts, tests):
    # Every build starts at once and waits for a job token, the benches with the most tests
    # first, and a bench's runs start once it is built.
    builds = {}
    share = defaultdict(int)
    for test in tests:
        builds.setdefault(build_key(test), test)
        share[build_key(test)] += 1
    order = sorted(builds, key=lambda key: -share[key])
    global JOBS
    JOBS = JobServer(os.path.join(opts.out, "jobs.fifo"), opts.jobs)
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(order)) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as run_pool:
        pending = set()
        for key in order:
            pending.add(build_pool.submit(build, opts.out, key, builds[key]))
            time.sleep(0.2)
        runs = set()
        while pending or runs:
            done, _ = concurrent.futures.wait(pending | runs,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                if job in pending:
                    pending.discard(job)
                    key, ok, log = job.result()
                    print(f"{stamp()} build {key}: {'ok' if ok else 'FAILED, log ' + log}",
                          flush=True)
                    for test in tests:
                        if build_key(test) != key:
                            continue
                        if ok:
                            runs.add(run_pool.submit(run, opts.out, key, test, opts.timeout))
                        else:
                            outcome[test["name"]] = (False, "no build", log)
                else:
                    runs.discard(job)
                    name, passed, rc, log, seconds = job.result()
                    outcome[name] = (passed, rc, log)
                    print(f"{stamp()} run {name}: "
                          f"{'pass' if passed else f'FAIL (rc={rc}, log {log})'}, "
                          f"{seconds:.0f} s", flush=True)

    return outcome


def stamp():
    return time.strftime("%H:%M:%S")


def report(opts, tests, outcome, known, root):
    # Merge of the passing runs
    dats = [os.path.join(opts.out, "tests", t["name"] + ".dat") for t in tests
            if outcome[t["name"]][0]]
    merged = os.path.join(opts.out, "merged.dat")
    if not dats:
        print("no passing run to merge")
        return 1
    subprocess.run(["verilator_coverage", "--write", merged] + dats, check=True)
    # The exclusions are checked against the runs from reset alone
    reset_dats = [os.path.join(opts.out, "tests", t["name"] + ".dat") for t in tests
                  if outcome[t["name"]][0] and not random_start(t)]
    if reset_dats == dats:
        merged_reset = merged
    elif reset_dats:
        merged_reset = os.path.join(opts.out, "merged_reset.dat")
        subprocess.run(["verilator_coverage", "--write", merged_reset] + reset_dats, check=True)
    else:
        print("no passing run from reset to check the exclusions against")
        return 1
    annotate = os.path.join(opts.out, "annotate")
    subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    # Figures
    points = read_points(merged)
    exclusions = read_exclusions(opts.doc)
    reset_points = points if merged_reset == merged else read_points(merged_reset)
    lines_out, branches_out, problems, notes = apply_exclusions(points, exclusions, root,
                                                                reset_points)
    result, lines = figures(points, lines_out, branches_out)
    write_uncovered(os.path.join(opts.out, "uncovered.txt"), points, lines, lines_out,
                    branches_out, root)

    header = ("| Unit | Lines | Branches | Lines, with exclusions | Branches, with exclusions |\n"
              "|---|---|---|---|---|\n")
    table = header
    below = []
    order = UNITS + sorted(set(result) - set(UNITS))
    for unit in order:
        row = result[unit] if unit in result else [0] * 8
        cells = []
        for hit, total in ((row[0], row[1]), (row[2], row[3]), (row[4], row[5]), (row[6],
                                                                                  row[7])):
            cells.append(f"{percent(hit, total):.1f}% ({hit}/{total})" if total else "no points")
        table += f"| {unit} | " + " | ".join(cells) + " |\n"
        for hit, total, kind in ((row[4], row[5], "lines"), (row[6], row[7], "branches")):
            if total and percent(hit, total) < TARGET:
                below.append(f"{unit}: {kind} below {TARGET:.0f}% with exclusions")
    with open(os.path.join(opts.out, "summary.md"), "w") as handle:
        handle.write(table)
    print(table)

    failed = [t["name"] for t in tests if not outcome[t["name"]][0]]
    unknown = [name for name in failed if name not in known]
    missing = [name for name in failed if outcome[name][1] == "not run"]
    print(f"runs: {len(tests) - len(failed)} passed, {len(failed) - len(missing)} failed "
          f"({len([n for n in failed if n in known])} of them known issues), "
          f"{len(missing)} not run")
    for name in failed:
        if name in missing:
            print(f"not run: {name}")
        else:
            print(f"failed run: {name} "
                  f"({'known issue' if name in known else 'rc=' + str(outcome[name][1])})")
    for note in notes:
        print(note)
    for problem in problems:
        print("exclusion problem: " + problem)
    for item in below:
        print("target missed: " + item)
    return 1 if unknown or problems or below else 0


if __name__ == "__main__":
    sys.exit(main())
