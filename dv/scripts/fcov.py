#!/usr/bin/env python3
import argparse
import os
import re
import sys

COVER_LINE = re.compile(r"^cover (\S+) (\S+) hits (\d+)\s*$")
COVER_START = re.compile(r"^cover ")
PASS_LINE = re.compile(r"\b\d+ passed, 0 failed\b")
FAIL_LINE = re.compile(r"\b\d+ passed, [1-9]\d* failed\b")
TESTS_SHOWN = 3


def passed(log_dir, test, text):
    try:
        with open(os.path.join(log_dir, test + ".rc"), encoding="utf-8") as rc_file:
            rc = rc_file.read().strip()
    except OSError:
        return False
    return rc == "0" and PASS_LINE.search(text) is not None and FAIL_LINE.search(text) is None


def read_logs(log_dir, tests):
    bins = {}
    order = []
    missing = []
    unparsed = []
    cover_lines = 0
    for test in tests:
        path = os.path.join(log_dir, test + ".log")
        try:
            with open(path, encoding="utf-8", errors="replace") as log:
                text = log.read()
        except OSError:
            missing.append(test)
            continue
        ok = passed(log_dir, test, text)
        for line in text.splitlines():
            match = COVER_LINE.match(line)
            if not match:
                if COVER_START.match(line):
                    unparsed.append("%s: %s" % (test, line.rstrip()))
                continue
            cover_lines += 1
            key = (match.group(1), match.group(2))
            if key not in bins:
                bins[key] = {"hits": 0, "tests": [], "failing": []}
                order.append(key)
            hits = int(match.group(3))
            if hits == 0:
                continue
            if ok:
                bins[key]["hits"] += hits
                bins[key]["tests"].append(test)
            else:
                bins[key]["failing"].append(test)
    return bins, order, missing, unparsed, cover_lines


def test_list(names):
    if len(names) <= TESTS_SHOWN:
        return ", ".join(names)
    return "%s and %d more" % (", ".join(names[:TESTS_SHOWN]), len(names) - TESTS_SHOWN)


def rst_table(rows, headers):
    widths = [max(len(headers[c]), *(len(r[c]) for r in rows)) for c in range(len(headers))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(headers, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(v.ljust(w) for v, w in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(
        description="Merge the cover lines of the test logs into one table of bins.")
    parser.add_argument("--logs", required=True, help="folder of NAME.log and NAME.rc")
    parser.add_argument("--out", help="write the reStructuredText table here as well")
    parser.add_argument("--partial", action="store_true",
                        help="merge the logs there are and name the tests without one")
    parser.add_argument("tests", nargs="+", help="test names of the suite")
    args = parser.parse_args()

    bins, order, missing, unparsed, cover_lines = read_logs(args.logs, args.tests)
    if unparsed:
        print("fcov: %d cover lines not in the form 'cover GROUP BIN hits N', first: %s" %
              (len(unparsed), unparsed[0]), file=sys.stderr)
        return 1
    if missing:
        print("fcov: no log for %d tests: %s" % (len(missing), " ".join(missing)), file=sys.stderr)
        if not args.partial:
            return 1
    if cover_lines == 0:
        print("fcov: no cover line in any log of %s" % args.logs, file=sys.stderr)
        return 1

    rows = []
    missed = 0
    for key in order:
        entry = bins[key]
        if entry["hits"] > 0:
            status = "hit"
            where = test_list(entry["tests"])
        else:
            status = "missed"
            missed += 1
            where = ("only in failing " + test_list(entry["failing"])) if entry["failing"] else ""
        rows.append([key[0], key[1], str(entry["hits"]), status, where])

    table = rst_table(rows, ["Group", "Bin", "Hits", "Status", "Tests that hit it"])
    summary = "%d bins, %d hit, %d missed, from %d logs" % (
        len(rows), len(rows) - missed, missed, len(args.tests) - len(missing))
    if missing:
        summary += "; not run: " + " ".join(missing)
    print(table)
    print(summary)
    if args.out:
        with open(args.out, "w", encoding="utf-8") as out:
            out.write(table + "\n\n" + summary + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
