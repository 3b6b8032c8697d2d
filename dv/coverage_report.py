"""Coverage report"""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COVERAGE = ROOT / "build" / "coverage"
WAIVERS = ROOT / "doc" / "coverage_waivers.txt"
TARGET = 90.0

# Test plan cover points, each as (name, [(checker, label, block)]), hit when every item is hit.
# A block of None takes the label in any generate block of the checker.
COVER_POINTS = [
    ("Maintenance access meets a lookup on a bank port", [("apl_table_bank_chk", "cover_maint_meets_lookup", None)]),
    ("Maintenance access meets a commit on a bank port", [("apl_table_bank_chk", "cover_maint_meets_commit", None)]),
    ("Commits of two engines meet at the sequencer", [("apl_control_chk", "cover_commits_meet", None)]),
    ("Cuckoo chain found at its bound of moves", [("apl_cuckoo_plan_chk", "cover_chain_at_bound", None)]),
    ("Cuckoo chain failed", [("apl_cuckoo_plan_chk", "cover_chain_failed", None)]),
    ("Host stash full", [("apl_host_stash_chk", "cover_stash_full", None)]),
    ("Epoch counter wraps", [("apl_epoch_counter_chk", "cover_epoch_wrap", None)]),
    ("Deferred-free queue full", [("apl_epoch_unit_chk", "cover_deferred_full", None)]),
    ("Free held back by the deferred-free queue", [("apl_epoch_unit_chk", "cover_free_stalled", None)]),
    ("Reset with lookups in flight", [("apl_intake_chk", "cover_reset_in_traffic", None)]),
    ("Reset with a command at the head", [("apl_control_chk", "cover_reset_with_command", None)]),
] + [
    (f"Uncorrectable lookup read, {text}", [("apl_table_bank_chk", "cover_double_error", f"gen_{block}_family")])
    for block, text in (
        ("root", "root and short blocks"),
        ("node", "node banks"),
        ("result", "result table"),
        ("host_way", "host table ways"),
        ("group", "ECMP group table"),
        ("bucket", "ECMP bucket pool"),
        ("next_hop", "next-hop table"),
        ("rule", "ACL rule table"),
        ("acl_bucket", "ACL bucket tables"),
    )
]

# Cover statements reported for each instance, with the instance path after the name
PER_INSTANCE = [("A FIFO or queue full with input waiting", "apl_fifo_chk", "cover_full")]

INFO_LINE = re.compile(r"^(TN:.*|SF:.+|DA:\d+,\d+|BRDA:\d+,\d+,[^,]+,(\d+|-)|BRF:\d+|BRH:\d+|LF:\d+|LH:\d+|end_of_record)$")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def fail(text):
    sys.exit(f"coverage: {text}")


def read_waivers():
    """Waived lines by file, each waiver with its reason"""
    if not WAIVERS.exists():
        fail(f"{WAIVERS.relative_to(ROOT)} is missing")
    waivers = []
    for number, line in enumerate(WAIVERS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
        if not match:
            fail(f"{WAIVERS.name} line {number} has no reason or cannot be parsed: {line}")
        path, first, last, reason = match.groups()
        first = int(first) if first else 1
        last = int(last) if last else (first if match.group(2) else 1 << 30)
        waivers.append({"path": path, "first": first, "last": last, "reason": reason, "used": 0})
    return waivers


def merge():
    """Merge the coverage file of every run that make test listed"""
    listed = COVERAGE / "runs.txt"
    if not listed.exists():
        fail("build/coverage/runs.txt is missing: run make test first")
    names = sorted(set(listed.read_text().split()))
    missing = [name for name in names if not (COVERAGE / "runs" / name).exists()]
    if not names or missing:
        fail(f"{len(missing)} of {len(names)} runs left no coverage file, the first: {missing[:1]}")
    print(f"coverage: merging {len(names)} coverage files", flush=True)
    files = [str(COVERAGE / "runs" / name) for name in names]
    merged = COVERAGE / "merged.dat"
    info = COVERAGE / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *files], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    return merged, info


def rtl_path(source):
    path = Path(source)
    path = path if path.is_absolute() else ROOT / path
    try:
        relative = path.resolve().relative_to(ROOT)
    except ValueError:
        return None
    return relative.as_posix() if relative.parts[0] == "rtl" else None


def read_info(info, waivers):
    """Line and branch points of the shipped RTL, with waived points set aside"""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for number, line in enumerate(info.read_text().splitlines(), start=1):
        if not INFO_LINE.match(line):
            fail(f"{info.name} line {number} cannot be parsed: {line}")
        kind, _, value = line.partition(":")
        if kind == "SF":
            source = rtl_path(value)
        if source is None or kind not in ("DA", "BRDA"):
            continue
        fields = value.split(",")
        line_number = int(fields[0])
        waiver = next(
            (
                waiver
                for waiver in waivers
                if waiver["path"] == source and waiver["first"] <= line_number <= waiver["last"]
            ),
            None,
        )
        if waiver is not None:
            waiver["used"] += 1
            continue
        if kind == "DA":
            lines[source][line_number] = max(lines[source].get(line_number, 0), int(fields[1]))
        else:
            key = (line_number, fields[1], fields[2])
            count = 0 if fields[3] == "-" else int(fields[3])
            branches[source][key] = max(branches[source].get(key, 0), count)
    return lines, branches


def read_cover_points(merged):
    """Counts of the cover statements of the bound checkers"""
    counts = defaultdict(int)
    for number, line in enumerate(merged.read_text().splitlines(), start=1):
        if line.startswith("#"):
            continue
        match = POINT_LINE.match(line)
        if not match:
            fail(f"{merged.name} line {number} cannot be parsed: {line[:120]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("page", "").startswith("v_user/"):
            checker = fields["page"].split("/", 1)[1]
            counts[(checker, fields.get("o", ""), fields.get("h", ""))] += int(match.group(2))
    return counts


def cover_results(counts):
    results = []
    for name, items in COVER_POINTS:
        hits = []
        for checker, label, block in items:
            found = [
                count
                for (point_checker, point_label, hierarchy), count in counts.items()
                if point_checker.split("__")[0] == checker and point_label == label and (block is None or block in hierarchy)
            ]
            if not found:
                fail(f"cover point '{name}' has no {checker}.{label} in the coverage files")
            hits.append(sum(found))
        results.append({"name": name, "hits": min(hits)})
    for name, checker, label in PER_INSTANCE:
        found = defaultdict(int)
        for (point_checker, point_label, hierarchy), count in counts.items():
            if point_checker.split("__")[0] == checker and point_label == label:
                found[hierarchy.rsplit(".", 2)[0]] += count
        if not found:
            fail(f"cover point '{name}' has no {checker}.{label} in the coverage files")
        results += [{"name": f"{name} ({where})", "hits": hits} for where, hits in sorted(found.items())]
    return results


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report():
    waivers = read_waivers()
    merged, info = merge()
    lines, branches = read_info(info, waivers)
    if not lines:
        fail("no line of rtl/ in the merged coverage")

    # Sum lines and branches per file
    files = []
    for source in sorted(set(lines) | set(branches)):
        line_points = lines.get(source, {})
        branch_points = branches.get(source, {})
        files.append(
            {
                "file": source,
                "lines": len(line_points),
                "lines_hit": sum(1 for count in line_points.values() if count),
                "branches": len(branch_points),
                "branches_hit": sum(1 for count in branch_points.values() if count),
                "missed_lines": sorted(number for number, count in line_points.items() if not count),
                "missed_branches": sorted({key[0] for key, count in branch_points.items() if not count}),
            }
        )
    totals = {key: sum(entry[key] for entry in files) for key in ("lines", "lines_hit", "branches", "branches_hit")}
    summary = {
        "line_percent": percent(totals["lines_hit"], totals["lines"]),
        "branch_percent": percent(totals["branches_hit"], totals["branches"]),
        **totals,
        "files": files,
        "cover_points": cover_results(read_cover_points(merged)),
        "unused_waivers": [f"{waiver['path']}:{waiver['first']}" for waiver in waivers if not waiver["used"]],
    }
    (COVERAGE / "summary.json").write_text(json.dumps(summary, indent=1))

    # Print the figures, the cover points and the unused waivers
    print(
        f"coverage: lines {summary['line_percent']:.1f}% ({totals['lines_hit']} of {totals['lines']}), "
        f"branches {summary['branch_percent']:.1f}% ({totals['branches_hit']} of {totals['branches']}), "
        f"rtl/ only, {len(waivers)} waivers applied"
    )
    for point in summary["cover_points"]:
        state = "hit" if point["hits"] else "MISSED"
        print(f"coverage: cover point {state:6} {point['hits']:8}  {point['name']}")
    for waiver in summary["unused_waivers"]:
        print(f"coverage: waiver {waiver} matches no point")
    print_worst(summary)


def print_worst(summary, count=12):
    """Files that lose the most points, with their first missed lines"""
    worst = sorted(
        summary["files"],
        key=lambda entry: len(entry["missed_lines"]) + len(entry["missed_branches"]),
        reverse=True,
    )
    print("coverage: files with the most missed points (lines, branches)")
    for entry in worst[:count]:
        missed = len(entry["missed_lines"]) + len(entry["missed_branches"])
        if not missed:
            break
        shown = ", ".join(str(number) for number in entry["missed_lines"][:10])
        print(
            f"  {entry['file']}: lines {entry['lines_hit']}/{entry['lines']}, "
            f"branches {entry['branches_hit']}/{entry['branches']}, first missed lines {shown or 'none'}"
        )


def check():
    summary_file = COVERAGE / "summary.json"
    if not summary_file.exists():
        fail("build/coverage/summary.json is missing: run make coverage first")
    summary = json.loads(summary_file.read_text())
    below = [
        f"{kind} {summary[f'{kind}_percent']:.1f}%"
        for kind in ("line", "branch")
        if summary[f"{kind}_percent"] < TARGET
    ]
    if below:
        print(f"coverage: below the {TARGET:.0f}% target: {', '.join(below)}")
        print_worst(summary)
        sys.exit(1)
    print(f"coverage: lines {summary['line_percent']:.1f}% and branches {summary['branch_percent']:.1f}% meet {TARGET:.0f}%")


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="compare the last report with the target")
    if parser.parse_args().check:
        check()
    else:
        report()
