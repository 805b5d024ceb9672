#!/usr/bin/env python3
import argparse
import collections
import re
import sys

NUMBER = r"(-?[0-9.]+)"


class ReportError(Exception):
    pass


def read_lines(folder, name):
    try:
        with open(f"{folder}/{name}") as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"missing report {name}: {error.strerror}")


def unread(name, number, line):
    raise ReportError(f"{name}:{number}: unparsed line: {line}")


def parse_results(folder):
    values = {}
    rules = {
        "cells": rf"cells {NUMBER}$",
        "registers": rf"registers {NUMBER}$",
        "area": rf"area {NUMBER}$",
        "worst": rf"worst slack {NUMBER}$",
        "tns": rf"total negative slack {NUMBER}$",
        "cpu": rf"cpu {NUMBER} s$",
        "memory": rf"peak memory {NUMBER} MB$",
    }
    for number, line in enumerate(read_lines(folder, "results.rpt"), 1):
        if line.startswith("# generated-by") or line.startswith("slacks are by ideal clocks"):
            continue
        for key, rule in rules.items():
            match = re.match(rule, line)
            if match:
                values[key] = match.group(1)
                break
        else:
            unread("results.rpt", number, line)
    missing = [key for key in rules if key not in values]
    if missing:
        raise ReportError(f"results.rpt: missing {', '.join(missing)}")
    return values


def parse_macros(folder):
    lines = read_lines(folder, "macros.rpt")
    if not lines:
        raise ReportError("macros.rpt: empty")
    match = re.match(r"macros ([0-9]+)$", lines[0])
    if not match:
        unread("macros.rpt", 1, lines[0])
    kinds = collections.Counter()
    for number, line in enumerate(lines[1:], 2):
        match = re.match(r"\S+ (\S+)$", line)
        if not match:
            unread("macros.rpt", number, line)
        kinds[match.group(1)] += 1
    if sum(kinds.values()) != int(lines[0].split()[1]):
        raise ReportError("macros.rpt: count and list disagree")
    return kinds


def parse_ends(folder, name, may_be_empty=False):
    ends = []
    rule = rf"Endpoint (\S+), slack {NUMBER}, from (\S+)$"
    lines = read_lines(folder, name)
    if may_be_empty and [line for line in lines if line.strip()] == ["no path is found"]:
        return ends
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        match = re.match(rule, line)
        if not match:
            unread(name, number, line)
        ends.append((match.group(1), float(match.group(2)), match.group(3)))
    return ends


def parse_port_paths(folder):
    """Paths from an input port to an output port, one line per output; an empty report fails."""
    name = "port_paths.rpt"
    if not [line for line in read_lines(folder, name) if line.strip()]:
        raise ReportError(f"{name}: empty")
    return parse_ends(folder, name, may_be_empty=True)


def parse_paths(folder, name="paths.rpt"):
    paths = []
    current = None
    for number, line in enumerate(read_lines(folder, name), 1):
        if not line.strip():
            continue
        match = re.match(rf"Endpoint (\S+), slack {NUMBER}$", line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "levels": 0}
            paths.append(current)
            continue
        if current is None:
            unread(name, number, line)
        match = re.match(r"Startpoint (\S+), (rising|falling) edge of (\S+)$", line)
        if match:
            current["start"] = match.group(1)
            continue
        if re.match(r"Startpoint (\S+) \(input port", line) or re.match(r"\s+delay\s+time\s+fanout", line):
            current.setdefault("start", line.split()[1])
            continue
        if re.match(rf"\s+{NUMBER}\s+{NUMBER}\s+[v^]\s+[0-9]+\s+{NUMBER}\s+{NUMBER}\s+\S+ -> \S+ \(\S+\) \S+$", line):
            current["levels"] += 1
            continue
        if re.match(rf"\s+{NUMBER}\s+(arrival at \S+ \(\S+\)|required|slack \((violated|met|MET|VIOLATED)\))$", line):
            continue
        if re.match(rf"\s+{NUMBER}\s+{NUMBER}\s+[v^]\s+.*\(input port\)|\s+{NUMBER}\s+{NUMBER}\s+\S+\s+(input|output) (delay|external delay)", line):
            continue
        if re.match(rf"\s+{NUMBER}\s+{NUMBER}\s+clock latency$", line):
            continue
        if re.match(rf"\s+{NUMBER}\s+{NUMBER}\s+(input delay and latency|output external delay)$", line):
            current["from_port"] = True
            continue
        if re.match(rf"\s+{NUMBER}\s+{NUMBER}\s+[v^]\s+[0-9]+\s+{NUMBER}\s+{NUMBER}\s+\S+ \(port\) \S+$", line):
            continue
        unread(name, number, line)
    for path in paths:
        if "start" not in path:
            raise ReportError(f"{name}: no start point for {path['end']}")
        # the launching register counts as the first line, not as a level of logic
        if not path.get("from_port"):
            path["levels"] = max(path["levels"] - 1, 0)
    return paths


def parse_estimate(folder):
    lines = read_lines(folder, "synth.log")
    for line in lines:
        if "[FLOW-040]" not in line:
            continue
        match = re.search(rf"the clock of ([0-9]+) ps is met with ([0-9]+) ps to spare", line)
        if match:
            return int(match.group(1)), int(match.group(2))
        match = re.search(rf"the clock of ([0-9]+) ps is missed by ([0-9]+) ps", line)
        if match:
            return int(match.group(1)), -int(match.group(2))
        raise ReportError(f"synth.log: unparsed FLOW-040 note: {line}")
    raise ReportError("synth.log: no FLOW-040 note")


def unit_of(name):
    match = re.search(r"u_tile\.u_(\w+)", name) or re.match(r"u_(\w+)", name)
    if match:
        return match.group(1)
    return "tile" if "u_tile." in name else "top"


def parse_margin(folder, period):
    """Endpoints within a tenth of the period, and the worst path of each unit among them."""
    margin = 0.1 * period
    ends = parse_ends(folder, "margin.rpt", may_be_empty=True)
    paths = parse_paths(folder, "units.rpt")
    worst = {}
    for end, slack, _ in ends:
        if slack > margin + 0.01:
            raise ReportError(f"margin.rpt: {end} has {slack} ps, more than {margin:.1f} ps")
        unit = unit_of(end)
        worst[unit] = min(slack, worst.get(unit, slack))
    by_unit = {}
    for path in paths:
        unit = unit_of(path["end"])
        if unit in by_unit:
            raise ReportError(f"units.rpt: two paths for unit {unit}")
        if unit not in worst or abs(path["slack"] - worst[unit]) > 0.01:
            raise ReportError(f"units.rpt: {path['end']} is not the worst endpoint of unit {unit}")
        by_unit[unit] = path
    missing = sorted(set(worst) - set(by_unit))
    if missing:
        raise ReportError(f"units.rpt: no path for {', '.join(missing)}")
    return margin, ends, by_unit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--fail-on-setup", action="store_true",
                        help="fail on a negative worst setup slack")
    parser.add_argument("--fail-on-port-paths", action="store_true",
                        help="fail on any path from an input port to an output port")
    options = parser.parse_args()
    folder = options.folder
    try:
        results = parse_results(folder)
        macros = parse_macros(folder)
        ends = parse_ends(folder, "ends.rpt")
        near = parse_ends(folder, "near.rpt", may_be_empty=True)
        paths = parse_paths(folder)
        period, spare = parse_estimate(folder)
        margin, margin_ends, unit_paths = parse_margin(folder, period)
        port_paths = parse_port_paths(folder)
        read_lines(folder, "estimate.rpt")
        if len(ends) != 10 or len(paths) != 10:
            raise ReportError(f"expected ten worst paths, found {len(ends)} ends and {len(paths)} paths")
    except ReportError as error:
        print(f"synthesis summary failed: {error}")
        return 1

    failing = [end for end in near if end[1] < 0]
    by_unit = collections.Counter(unit_of(end) for end, _, _ in failing)
    worst_by_unit = {}
    for end, slack, _ in near:
        unit = unit_of(end)
        worst_by_unit[unit] = min(slack, worst_by_unit.get(unit, slack))
    print(f"clock period                {period} ps")
    print(f"cells                       {results['cells']}")
    print(f"registers                   {results['registers']}")
    print(f"area                        {results['area']} um2")
    print(f"macros                      {sum(macros.values())} (" +
          ", ".join(f"{count} {kind}" for kind, count in sorted(macros.items())) + ")")
    print(f"worst setup slack           {float(results['worst']):.1f} ps (ideal clocks, wires by fan-out)")
    print(f"total negative slack        {float(results['tns']):.1f} ps")
    print(f"failing endpoints           {len(failing)}" +
          (" (" + ", ".join(f"{unit} {count}" for unit, count in by_unit.most_common()) + ")" if failing else ""))
    print("worst slack by unit         " + (", ".join(
        f"{unit} {slack:.1f}" for unit, slack in sorted(worst_by_unit.items(), key=lambda item: item[1]))
        or "none") + " ps (units with an endpoint under 100 ps)")
    print(f"slack by layout estimate    {spare} ps")
    print(f"input-to-output paths       {len(port_paths)} (outputs reached from an input port)")
    for end, slack, start in port_paths:
        print(f"  {start}  ->  {end}  {slack:.1f} ps")
    counts = collections.Counter(unit_of(end) for end, _, _ in margin_ends)
    print(f"endpoints within {margin:.0f} ps      {len(margin_ends)}" + (" (" + ", ".join(
        f"{unit} {count}" for unit, count in counts.most_common()) + ")" if margin_ends else ""))
    print(f"worst path of each unit within {margin:.0f} ps (slack ps, logic levels, start, end):")
    for unit, path in sorted(unit_paths.items(), key=lambda item: item[1]["slack"]):
        print(f"  {unit:6s} {path['slack']:9.1f} {path['levels']:3d}  {path['start']}  ->  {path['end']}")
    if not unit_paths:
        print("  none")
    print("ten worst paths (slack ps, logic levels, start, end):")
    for path in paths:
        print(f"  {path['slack']:9.1f} {path['levels']:3d}  {path['start']}  ->  {path['end']}")

    # RULE
    misses = []
    worst = float(results["worst"])
    if options.fail_on_setup and not worst >= 0:
        misses.append(f"worst setup slack {worst:.1f} ps")
    if options.fail_on_port_paths and port_paths:
        misses.append(f"{len(port_paths)} input-to-output paths")
    rules = [name for name, given in (("setup slack", options.fail_on_setup),
                                      ("input-to-output paths", options.fail_on_port_paths)) if given]
    if rules:
        print(f"judged                      {', '.join(rules)}: " +
              ("missed, " + ", ".join(misses) if misses else "met"))
    else:
        print("judged                      nothing (figures only)")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
