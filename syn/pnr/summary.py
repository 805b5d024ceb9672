#!/usr/bin/env python3
import re
import sys

NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"
SIGNOFF_KEYS = {
    "die_area_um2": 1,
    "die_size_um": 2,
    "core_area_um2": 1,
    "utilization_percent": 1,
    "cells": 1,
    "tap_cells": 1,
    "cell_area_um2": 1,
    "macros": 1,
    "setup_worst_slack_wc_ps": 1,
    "setup_total_negative_slack_wc_ps": 1,
    "hold_worst_slack_bc_ps": 1,
    "setup_worst_slack_bc_ps": 1,
    "hold_worst_slack_wc_ps": 1,
    "routed_nets": 1,
    "unrouted_nets": 1,
    "port_paths_wc": 1,
    "port_paths_bc": 1,
}


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"missing report {path}: {error.strerror}")


def unread(path, number, line):
    raise ReportError(f"{path}:{number}: unread line: {line}")


def parse_signoff(reports):
    path = f"{reports}/signoff.rpt"
    values = {}
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if not words or words[0] not in SIGNOFF_KEYS or len(words) != 1 + SIGNOFF_KEYS[words[0]]:
            unread(path, number, line)
        if not all(re.fullmatch(NUMBER, word) for word in words[1:]):
            unread(path, number, line)
        values[words[0]] = [float(word) for word in words[1:]]
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def parse_port_paths(reports, corner):
    """Output ports that an input port reaches, from the end-format path report of a corner."""
    path = f"{reports}/port_paths_{corner.lower()}.rpt"
    lines = [line.strip() for line in read_lines(path)]
    text = [line for line in lines if line]
    if text == ["No paths found."]:
        return []
    ends = []
    rules = [
        r"(max_delay/setup|min_delay/hold) group \S+",
        r"Required\s+Actual",
        r"Endpoint\s+Delay\s+Delay\s+Slack",
        r"-+",
    ]
    value = rf"({NUMBER[1:-1]}|INF|-INF)"
    for number, line in enumerate(lines, 1):
        if not line or any(re.fullmatch(rule, line) for rule in rules):
            continue
        match = re.fullmatch(rf"(\S+) \(output\)\s+{value}\s+{value}\s+{value} \((MET|VIOLATED)\)", line)
        if not match:
            unread(path, number, line)
        ends.append((match.group(1), match.group(4)))
    if not ends:
        raise ReportError(f"{path}: no path and no statement that there is none")
    return ends


def parse_power(reports):
    path = f"{reports}/power_wc.rpt"
    total = None
    rules = [
        r"Group\s+Internal\s+Switching\s+Leakage\s+Total",
        r"Power\s+Power\s+Power\s+Power \(Watts\)",
        r"-+",
        rf"(Sequential|Combinational|Clock|Macro|Pad)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}%",
        rf"{NUMBER}%\s+{NUMBER}%\s+{NUMBER}%",
    ]
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(rf"Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}%", text)
        if match:
            total = float(match.group(4))
            continue
        if not any(re.fullmatch(rule, text) for rule in rules):
            unread(path, number, line)
    if total is None:
        raise ReportError(f"{path}: no total")
    return total


def parse_drc(reports):
    path = f"{reports}/5_route_drc.rpt"
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox = |congestion information:|comment:)", text):
            unread(path, number, line)
    return count


def parse_route_log(logs):
    path = f"{logs}/5_2_route.log"
    nets = pins = violations = None
    for line in read_lines(path):
        match = re.search(r"\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.", line)
        if match:
            violations = int(match.group(1))
        match = re.search(r"\[INFO ANT-0002\] Found ([0-9]+) net violations", line)
        if match:
            nets = int(match.group(1))
        match = re.search(r"\[INFO ANT-0001\] Found ([0-9]+) pin violations", line)
        if match:
            pins = int(match.group(1))
    if nets is None or pins is None:
        raise ReportError(f"{path}: no antenna check result")
    if violations is None:
        raise ReportError(f"{path}: no violation count of the detailed router")
    return violations, nets, pins


HOLD_REPAIR_LOGS = {
    "4_1_cts.log": "after the clock tree",
    "5_1_grt.log": "after global routing",
}


def parse_hold_buffers(logs):
    counts = {}
    for name in HOLD_REPAIR_LOGS:
        path = f"{logs}/{name}"
        found = []
        for line in read_lines(path):
            match = re.search(r"Inserted ([0-9]+) hold buffers", line)
            if match:
                found.append(int(match.group(1)))
            elif "No hold violations found" in line:
                found.append(0)
        # A step can repair hold more than once, for example again after a setup repair.
        if not found:
            raise ReportError(f"{path}: no hold repair result")
        counts[name] = sum(found)
    return counts


def figure_count(signoff, key):
    return int(signoff[key][0])


def main():
    if len(sys.argv) != 4:
        print("usage: summary.py REPORTS LOGS RESULTS", file=sys.stderr)
        return 2
    reports, logs, results = sys.argv[1:]
    try:
        signoff = parse_signoff(reports)
        power = parse_power(reports)
        port_paths = {}
        for corner in ("WC", "BC"):
            port_paths[corner] = parse_port_paths(reports, corner)
            key = f"port_paths_{corner.lower()}"
            if len(port_paths[corner]) != figure_count(signoff, key):
                raise ReportError(f"{key}.rpt lists {len(port_paths[corner])} outputs and signoff.rpt "
                                  f"counts {figure_count(signoff, key)}")
        drc = parse_drc(reports)
        logged, nets, pins = parse_route_log(logs)
        hold_buffers = parse_hold_buffers(logs)
        if logged != drc:
            raise ReportError(f"the DRC report lists {drc} violations and the router's log {logged}")
        read_lines(f"{results}/6_final.v")
        with open(f"{results}/6_final.gds", "rb"):
            pass
    except (ReportError, OSError) as error:
        print(f"layout summary failed: {error}")
        return 1

    def figure(key, index=0):
        return signoff[key][index]

    print(f"die                         {figure('die_size_um'):.2f} x {figure('die_size_um', 1):.2f} um, "
          f"{figure('die_area_um2'):.0f} um2")
    print(f"core area                   {figure('core_area_um2'):.0f} um2")
    print(f"utilization                 {figure('utilization_percent'):.1f} % (cells and macros)")
    print(f"cells                       {figure('cells'):.0f} ({figure('cell_area_um2'):.0f} um2), "
          f"{figure('tap_cells'):.0f} of them tap cells")
    print(f"macros                      {figure('macros'):.0f}")
    steps = ", ".join(f"{count} {HOLD_REPAIR_LOGS[name]}" for name, count in hold_buffers.items())
    print(f"hold buffers                {sum(hold_buffers.values())} ({steps})")
    print(f"setup WNS at WC             {figure('setup_worst_slack_wc_ps'):.1f} ps")
    print(f"setup TNS at WC             {figure('setup_total_negative_slack_wc_ps'):.1f} ps")
    print(f"setup WNS at BC             {figure('setup_worst_slack_bc_ps'):.1f} ps")
    print(f"hold WNS at WC              {figure('hold_worst_slack_wc_ps'):.1f} ps")
    print(f"hold WNS at BC              {figure('hold_worst_slack_bc_ps'):.1f} ps")
    print(f"power at WC                 {power * 1000:.1f} mW")
    print(f"routed nets                 {figure_count(signoff, 'routed_nets')}")
    print(f"unrouted nets               {figure_count(signoff, 'unrouted_nets')}")
    print(f"router DRC violations       {drc}")
    print(f"antenna violations          {nets} nets, {pins} pins")
    for corner in ("WC", "BC"):
        print(f"input-to-output paths       {len(port_paths[corner])} at {corner} "
              "(outputs reached from an input port)")
        for end, slack in port_paths[corner]:
            print(f"  {end}  {slack} ps")

    # SIGN-OFF RULE
    misses = []
    for check, key in (("setup", "setup_worst_slack_wc_ps"), ("setup", "setup_worst_slack_bc_ps"),
                       ("hold", "hold_worst_slack_wc_ps"), ("hold", "hold_worst_slack_bc_ps")):
        if not figure(key) >= 0:
            misses.append(f"{check} slack at {key.split('_')[-2].upper()} {figure(key):.1f} ps")
    for corner in ("WC", "BC"):
        if port_paths[corner]:
            misses.append(f"{len(port_paths[corner])} input-to-output paths at {corner}")
    if figure_count(signoff, "unrouted_nets"):
        misses.append(f"{figure_count(signoff, 'unrouted_nets')} unrouted nets")
    if drc:
        misses.append(f"{drc} router DRC violations")
    if nets or pins:
        misses.append(f"antenna violations on {nets} nets and {pins} pins")
    print("sign-off                    " + ("missed: " + ", ".join(misses) if misses else "met"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
