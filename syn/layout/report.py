#!/usr/bin/env python3
"""Sign-off figures of unit layouts: routed nets, router DRC and slack per corner."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PATH_LINE = re.compile(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?\d+(?:\.\d+)?)$")


def fail(message):
    print(f"report: {message}")
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return [line.rstrip() for line in path.read_text().splitlines() if line.strip()]


def read_counts(path):
    counts = {}
    for line in read_lines(path):
        words = line.split()
        if len(words) != 2 or not words[1].isdigit():
            fail(f"{path}: line not understood: {line}")
        counts[words[0]] = int(words[1])
    for key in ("signal_nets", "unrouted_nets"):
        if key not in counts:
            fail(f"{path}: no {key}")
    return counts


# Summary reports: a header, a rule, then start, end and slack a line
def read_paths(path):
    lines = read_lines(path)
    paths = []
    body = False
    for line in lines:
        if line.startswith("---"):
            body = True
            continue
        if not body:
            if line.split()[0] not in ("Startpoint", "Endpoint"):
                fail(f"{path}: line not understood: {line}")
            continue
        match = PATH_LINE.match(line.strip())
        if not match:
            fail(f"{path}: line not understood: {line}")
        paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not paths:
        fail(f"{path}: no timed path")
    return sorted(paths)


# Clock arrival at the registers: the earliest and latest of every edge
CLOCK_LINES = (
    re.compile(r"^Clock \S+$"),
    re.compile(r"^(rise|fall) -> (rise|fall)$"),
    re.compile(r"^min\s+max$"),
    re.compile(r"^-+$"),
    re.compile(r"^-?\d+\.\d+\s+-?\d+\.\d+ source latency$"),
    re.compile(r"^-?\d+\.\d+\s+network latency \S+$"),
    re.compile(r"^-?\d+\.\d+ skew$"),
)
LATENCY_LINE = re.compile(r"^(-?\d+\.\d+)\s+(-?\d+\.\d+) latency$")


def read_latency(path):
    earliest = []
    latest = []
    for line in read_lines(path):
        line = line.strip()
        match = LATENCY_LINE.match(line)
        if match:
            earliest.append(float(match.group(1)))
            latest.append(float(match.group(2)))
        elif not any(pattern.match(line) for pattern in CLOCK_LINES):
            fail(f"{path}: line not understood: {line}")
    if not earliest:
        fail(f"{path}: no clock latency")
    return min(earliest), max(latest)


def router_drc(log_dir):
    path = log_dir / "5_2_route.json"
    if not path.is_file():
        fail(f"missing report {path}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"{path}: no {key}")
    return int(metrics[key])


def unit_figures(work):
    unit = work.name
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    counts = read_counts(reports / "6_signoff.rpt")
    drc = router_drc(logs)
    slacks = {}
    latency = {corner: read_latency(reports / f"6_clock_{corner}.rpt") for corner in CORNERS}
    failing = []
    for corner in CORNERS:
        for delay, check in (("max", "setup"), ("min", "hold")):
            paths = read_paths(reports / f"6_paths_{corner}_{delay}.rpt")
            slacks[corner, check] = paths[0][0]
            failing += [(corner, check, *path) for path in paths if path[0] < 0]
    passed = counts["unrouted_nets"] == 0 and drc == 0 and not failing
    return unit, counts, drc, slacks, latency, failing, passed


def main(folders):
    if not folders:
        fail("usage: report.py BUILD_FOLDER..")
    results = [unit_figures(Path(folder)) for folder in folders]

    print(f"{'unit':14} {'nets':>8} {'unrouted':>8} {'drc':>5} "
          + " ".join(f"{c + ' ' + k:>10}" for c in CORNERS for k in ("setup", "hold"))
          + "  result")
    for unit, counts, drc, slacks, latency, failing, passed in results:
        print(f"{unit:14} {counts['signal_nets']:>8} {counts['unrouted_nets']:>8} {drc:>5} "
              + " ".join(f"{slacks[c, k]:>10.1f}" for c in CORNERS for k in ("setup", "hold"))
              + ("  pass" if passed else "  FAIL"))

    for unit, counts, drc, slacks, latency, failing, passed in results:
        print(f"clock {unit} " + ", ".join(f"{corner} {latency[corner][0]:.1f} to {latency[corner][1]:.1f} ps"
                                           for corner in CORNERS))

    for unit, counts, drc, slacks, latency, failing, passed in results:
        for corner, check, slack, start, end in failing:
            print(f"failing {unit} {corner} {check} {slack:.1f} ps from {start} to {end}")

    sys.exit(0 if all(result[-1] for result in results) else 1)


if __name__ == "__main__":
    main(sys.argv[1:])
