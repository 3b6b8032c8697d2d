#!/usr/bin/env python3
# Layout unit results

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ROOT = Path(__file__).resolve().parents[2]


class ReportError(Exception):
    pass


def read_mapping():
    mapping = {}
    for line in (ROOT / "syn" / "pnr" / "units.txt").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            mapping[fields[0]] = fields[1:]
    return mapping


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name} does not parse ({error.msg})") from error


def metric(metrics, key, source):
    if key not in metrics:
        raise ReportError(f"{key} is missing from {source}")
    return float(metrics[key])


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        corner = re.fullmatch(r"(\w+) (setup|hold) (-?[\d.]+(?:e[+-]?\d+)?)", line.strip())
        routing = re.fullmatch(r"unrouted (\d+)", line.strip())
        if corner:
            slack[(corner[1], corner[2])] = float(corner[3])
        elif routing:
            unrouted = int(routing[1])
        else:
            raise ReportError(f"unparsed line in {path.name}: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{corner} {check} slack is missing from {path.name}")
    if unrouted is None:
        raise ReportError(f"unrouted net count is missing from {path.name}")
    return slack, unrouted


def read_drc(log_dir):
    log = log_dir / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"{log.name} is missing")
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ReportError(f"no violation count in {log.name}")
    return int(counts[-1])


def parse_elapsed(text):
    parts = [float(part) for part in text.split(":")]
    seconds = 0.0
    for part in parts:
        seconds = seconds * 60 + part
    return seconds


def read_usage(log_dir):
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for log in sorted(log_dir.glob("*.log")):
        for match in re.finditer(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB",
                                 log.read_text()):
            seconds += parse_elapsed(match[1])
            peak_kb = max(peak_kb, int(match[2]))
            steps += 1
    if not steps:
        raise ReportError("no step times in logs/")
    return seconds, peak_kb


def read_unit(unit_dir, unit):
    log_dir = unit_dir / "logs" / PLATFORM / unit / VARIANT
    report_dir = unit_dir / "reports" / PLATFORM / unit / VARIANT
    if not log_dir.is_dir():
        raise ReportError("not run")
    row = {}
    row["seconds"], row["peak_kb"] = read_usage(log_dir)
    final = read_metrics(log_dir / "6_report.json")
    row["cells"] = int(metric(final, "finish__design__instance__count__stdcell", "6_report.json"))
    row["area"] = metric(final, "finish__design__instance__area", "6_report.json")
    row["utilization"] = 100 * metric(final, "finish__design__instance__utilization",
                                      "6_report.json")
    row["slack"], row["unrouted"] = read_signoff(report_dir / "6_signoff.rpt")
    row["drc"] = read_drc(log_dir)
    return row


def verdict(row):
    faults = []
    if row["drc"]:
        faults.append(f"{row['drc']} DRC")
    if row["unrouted"]:
        faults.append(f"{row['unrouted']} unrouted nets")
    for (corner, check), slack in sorted(row["slack"].items()):
        if slack < 0:
            faults.append(f"{corner} {check} {slack:.1f} ps")
    return "pass" if not faults else "FAIL: " + ", ".join(faults)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default="build/pnr")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    mapping = read_mapping()

    header = ["unit", "cells", "area um2", "util %"]
    header += [f"{check} {corner} ps" for corner in CORNERS for check in CHECKS]
    header += ["DRC", "runtime", "peak GB", "result"]
    rows = []
    failed = False
    for unit in args.units:
        print(f"pnr: reading {unit}", file=sys.stderr)
        try:
            row = read_unit(Path(args.dir) / unit, unit)
        except ReportError as error:
            rows.append([unit] + ["-"] * (len(header) - 2) + [f"FAIL: {error}"])
            failed = True
            continue
        result = verdict(row)
        failed |= result != "pass"
        minutes = row["seconds"] / 60
        rows.append([unit, f"{row['cells']}", f"{row['area']:.0f}", f"{row['utilization']:.1f}"]
                    + [f"{row['slack'][(corner, check)]:.1f}" for corner in CORNERS
                       for check in CHECKS]
                    + [f"{row['drc']}", f"{minutes:.0f} min", f"{row['peak_kb'] / 2**20:.1f}",
                       result])

    widths = [max(len(str(line[column])) for line in [header] + rows)
              for column in range(len(header))]
    for line in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(line, widths)).rstrip())

    print()
    for unit in args.units:
        others = [name for name in mapping.get(unit, []) if name != unit]
        if others:
            print(f"{unit} stands for {', '.join(others)}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
