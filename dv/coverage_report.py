"""Coverage report"""

import argparse
import fnmatch
import functools
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COVERAGE = ROOT / "build" / "coverage"
MODELS = ROOT / "build" / "sim" / "models"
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

# Cover statements reported for each instance, with the instance path after the name. The path is
# the statement's hierarchy less the given number of trailing names.
PER_INSTANCE = [
    ("A FIFO or queue full with input waiting", "apl_fifo_chk", "cover_full", 2),
    ("A queue full with an entry waiting", "apl_queue_fill_chk", "cover_full_waiting", 1),
]

INFO_LINE = re.compile(r"^(TN:.*|SF:.+|DA:\d+,\d+|BRDA:\d+,\d+,[^,]+,(\d+|-)|BRF:\d+|BRH:\d+|LF:\d+|LH:\d+|end_of_record)$")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_INSERT = re.compile(
    r'__vlCoverInsert\((vlSelf|vlSymsp)->__Vcoverage \+ (\d+), first, (?:true|false), "([^"]*)", (\d+), (\d+), '
    r'"([^"]*)", "([^"]*)", "([^"]*)"'
)
COVER_COUNT = re.compile(r"(vlSelf|vlSymsp)->__Vcoverage\[(\d+)\]")
MODEL_CLASS = re.compile(r"^(.*?)(?:__\d+)?(?:__Slow)?\.cpp$")
FUNCTION_START = re.compile(r"^\s*function\b")
FUNCTION_END = re.compile(r"^\s*endfunction\b")


def fail(text):
    sys.exit(f"coverage: {text}")


def read_waivers():
    """Waived lines by file and excluded cover points by instance, each with its reason"""
    if not WAIVERS.exists():
        fail(f"{WAIVERS.relative_to(ROOT)} is missing")
    waivers = []
    exclusions = []
    for number, line in enumerate(WAIVERS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        if line.startswith("cover "):
            match = re.match(r"^cover\s+(\w+)\.(\w+)\s+(\S+)\s+(\S.*)$", line)
            if not match:
                fail(f"{WAIVERS.name} line {number} has no reason or cannot be parsed: {line}")
            checker, label, instance, reason = match.groups()
            exclusions.append(
                {"checker": checker, "label": label, "instance": instance, "reason": reason, "used": 0}
            )
            continue
        match = re.match(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
        if not match:
            fail(f"{WAIVERS.name} line {number} has no reason or cannot be parsed: {line}")
        path, first, last, reason = match.groups()
        first = int(first) if first else 1
        last = int(last) if last else (first if match.group(2) else 1 << 30)
        waivers.append({"path": path, "first": first, "last": last, "reason": reason, "used": 0})
    return waivers, exclusions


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
    runtime, dropped = drop_elaboration_points(merged)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(runtime)], check=True)
    return merged, info, dropped


@functools.cache
def function_ranges(source):
    """First and last line of every function in one RTL file"""
    ranges = []
    start = None
    for number, line in enumerate((ROOT / source).read_text().splitlines(), start=1):
        if start is None and FUNCTION_START.match(line):
            start = number
        elif start is not None and FUNCTION_END.match(line):
            ranges.append((start, number))
            start = None
    return tuple(ranges)


def function_of(source, line):
    return next((span for span in function_ranges(source) if span[0] <= line <= span[1]), None)


def model_points():
    """Line and branch points of every built model, split into those with code and those without.

    A point is keyed by file, line, column and kind. It has code when the model's C++ counts its
    counter anywhere, through the class's own array or the global one."""
    declared = set()
    counted = set()
    models = sorted(path for path in MODELS.glob("*") if path.is_dir()) if MODELS.exists() else []
    for model in models:
        inserts = []
        increments = set()
        for cpp in model.glob("*.cpp"):
            owner = MODEL_CLASS.match(cpp.name).group(1)
            text = cpp.read_text(errors="replace")
            if "__Vcoverage" not in text:
                continue
            for match in COVER_INSERT.finditer(text):
                scope, index, file, line, column, _, page, comment = match.groups()
                if page.startswith(("v_line/", "v_branch/")):
                    inserts.append((owner if scope == "vlSelf" else "", int(index), (file, int(line), int(column), comment)))
            for match in COVER_COUNT.finditer(text):
                scope, index = match.groups()
                increments.add((owner if scope == "vlSelf" else "", int(index)))
        for owner, index, key in inserts:
            source = rtl_path(key[0])
            if source is None:
                continue
            key = (source, *key[1:])
            declared.add(key)
            if (owner, index) in increments:
                counted.add(key)
    return declared, counted


def drop_elaboration_points(merged):
    """Write a copy of the merged file without the points of functions that only elaboration runs.

    Verilator instruments the body of a constant function although the function runs only while
    the model is built, so its points can never count. A point is dropped only where no model has
    code for any point of its function and the point never counted."""
    declared, counted = model_points()
    if not declared:
        fail(f"no built model with coverage under {MODELS.relative_to(ROOT)}: run make test first")
    runtime_functions = {(key[0], function_of(key[0], key[1])) for key in counted}
    dropped = defaultdict(int)
    kept = []
    for line in merged.read_text().splitlines():
        match = POINT_LINE.match(line)
        if match and match.group(2) == "0":
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            source = rtl_path(fields.get("f", ""))
            if source is not None and fields.get("page", "").startswith(("v_line/", "v_branch/")):
                key = (source, int(fields["l"]), int(fields["n"]), fields.get("o", ""))
                function = function_of(source, key[1])
                if key in declared and function is not None and (source, function) not in runtime_functions:
                    dropped[source] += 1
                    continue
        kept.append(line)
    runtime = COVERAGE / "runtime.dat"
    runtime.write_text("\n".join(kept) + "\n")
    total = sum(dropped.values())
    print(f"coverage: dropped {total} points of functions that run only at elaboration, in {len(dropped)} files")
    return runtime, dict(dropped)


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


def cover_results(counts, exclusions):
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
    for name, checker, label, trailing in PER_INSTANCE:
        found = defaultdict(int)
        for (point_checker, point_label, hierarchy), count in counts.items():
            if point_checker.split("__")[0] == checker and point_label == label:
                found[hierarchy.rsplit(".", trailing)[0]] += count
        if not found:
            fail(f"cover point '{name}' has no {checker}.{label} in the coverage files")
        for where, hits in sorted(found.items()):
            result = {"name": f"{name} ({where})", "hits": hits}
            exclusion = next(
                (
                    item
                    for item in exclusions
                    if (item["checker"], item["label"]) == (checker, label) and fnmatch.fnmatchcase(where, item["instance"])
                ),
                None,
            )
            if exclusion is not None:
                exclusion["used"] += 1
                result["excluded"] = exclusion["reason"]
                if hits:
                    fail(f"excluded cover point '{result['name']}' was hit {hits} times, so its reason is wrong")
            results.append(result)
    return results


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report():
    waivers, exclusions = read_waivers()
    merged, info, dropped = merge()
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
        "cover_points": cover_results(read_cover_points(merged), exclusions),
        "unused_waivers": [f"{waiver['path']}:{waiver['first']}" for waiver in waivers if not waiver["used"]]
        + [f"cover {item['checker']}.{item['label']} {item['instance']}" for item in exclusions if not item["used"]],
        "elaboration_points": dropped,
        "no_runtime_points": sorted(set(dropped) - set(lines) - set(branches)),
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
        if "excluded" in point:
            print(f"coverage: cover point excluded     {point['name']}: {point['excluded']}")
        else:
            print(f"coverage: cover point {state:6} {point['hits']:8}  {point['name']}")
    for source in summary["no_runtime_points"]:
        print(f"coverage: {source} has no line or branch point that runs in simulation")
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
