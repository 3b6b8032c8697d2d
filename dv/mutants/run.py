"""Mutant runner"""

import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import ROOT, TABLE, read_rows

WORK = ROOT / "build" / "mutants"
COPIED = ["rtl", "dv", "sw", "pytest.ini"]
MAX_WAIVED = 2

# A run past this is reported as a timeout, which never counts as a kill
TIMEOUT_SECONDS = int(os.environ.get("APL_MUTANT_TIMEOUT", "1200"))


def split_test(test):
    """Pytest node and, when the column names one, the cocotb test of that node"""
    node, _, testcase = test.partition(" ")
    return node, testcase.strip()


def prepare(name, work=WORK):
    copy = work / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / item)
    return copy


def plant(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow the line if it moved and is still unique
        matches = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def pytest(tree, node, testcases, log, build_only=False, timeout=None, coverage=False):
    env = dict(os.environ)
    env.pop("APL_SIM_BUILD_ONLY", None)
    env.pop("COCOTB_TEST_FILTER", None)
    if build_only:
        env["APL_SIM_BUILD_ONLY"] = "1"

    # Build a mutant without coverage, which it never reports. The baseline keeps the coverage
    # setting of make test, so that it finds that model already built, and leaves its counts out.
    if coverage:
        env["APL_COVERAGE_DISCARD"] = "1"
    else:
        env["APL_COVERAGE"] = ""

    # Stop the cocotb run at its first failure, because one failure already kills the mutant
    env["COCOTB_MAX_FAILURES"] = "1"

    # Select the cocotb tests by name, in place of the list that the pytest node passes. A name
    # without parameters selects every parametrized case of that test.
    if testcases:
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(map(re.escape, testcases)) + r")(/.*)?$"
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", node]
    with log.open("a") as output:
        # Run in its own session so that a timeout also ends the simulator
        process = subprocess.Popen(
            command, cwd=tree, env=env, stdout=output, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def baseline(node, testcases):
    """Run the named tests on the unchanged design, reusing the models that make test built"""
    log = WORK / f"base_{node.replace('/', '_').replace('::', '.')}.log"
    log.unlink(missing_ok=True)
    start = time.monotonic()
    code = pytest(ROOT, node, testcases, log, timeout=TIMEOUT_SECONDS, coverage=True)
    seconds = time.monotonic() - start
    names = ", ".join(testcases) or "every test"
    verdict = "passed" if code == 0 else "FAILED"
    print(f"mutants: baseline {node} ({names}) {verdict} in {seconds:.0f} s", flush=True)
    return code == 0


def mutant(row):
    log = WORK / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    start = time.monotonic()
    copy = prepare(row["id"])
    node, testcase = split_test(row["test"])
    testcases = [testcase] if testcase else []

    # Plant the fault and build it
    if not plant(copy, row):
        result = "line gone"
    elif pytest(copy, node, testcases, log, build_only=True) != 0:
        result = "build error"
    else:
        code = pytest(copy, node, testcases, log, timeout=TIMEOUT_SECONDS)
        result = {None: "timeout", 0: "survived", 1: "killed"}.get(code, "test error")

    # Keep the copy only for inspection of a problem row
    if result == "killed":
        shutil.rmtree(copy)
    seconds = time.monotonic() - start
    print(f"mutants: {row['id']} {result} {row['file']}:{row['line']} ({seconds:.0f} s)", flush=True)
    return result


def main():
    if not TABLE.exists():
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} is missing")
    rows = read_rows()
    if not rows:
        print("mutants: the table has no rows yet")
        return
    WORK.mkdir(parents=True, exist_ok=True)
    workers = len(os.sched_getaffinity(0))

    # Group the named cocotb tests by pytest node, where an empty name stands for the whole node
    nodes = {}
    for row in rows:
        node, testcase = split_test(row["test"])
        nodes.setdefault(node, set()).add(testcase)
    print(f"mutants: {len(rows)} rows, {len(nodes)} baseline runs, {workers} workers", flush=True)

    # Start one mutant of each node before the others. Its C++ objects then sit in ccache by the
    # time the other mutants of that node compile, and only the files that a fault changes miss.
    leaders = {}
    for row in rows:
        leaders.setdefault(split_test(row["test"])[0], row["id"])
    order = sorted(rows, key=lambda row: row["id"] not in leaders.values())

    # Run the baselines and the mutants in one pool
    with ThreadPoolExecutor(workers) as pool:
        bases = {
            node: pool.submit(baseline, node, [] if "" in names else sorted(names))
            for node, names in nodes.items()
        }
        jobs = {row["id"]: pool.submit(mutant, row) for row in order}
        passed = {node: job.result() for node, job in bases.items()}
        results = {key: job.result() for key, job in jobs.items()}

    # Count a kill only where the same tests pass on the unchanged design
    problems = sum(not ok for ok in passed.values())
    for row in rows:
        if not passed[split_test(row["test"])[0]]:
            results[row["id"]] = "baseline failed"

    # Report every row that was not killed
    counts = {}
    for row in rows:
        result = results[row["id"]]
        counts[result] = counts.get(result, 0) + 1
        if result != "killed":
            waived = f" (waived: {row['waiver']})" if row["waiver"] else ""
            problems += not row["waiver"]
            print(f"mutants: {row['id']} {result}{waived}: {row['file']}:{row['line']} {row['old']} -> {row['new']}")
    waivers = sum(1 for row in rows if row["waiver"])
    if waivers > MAX_WAIVED:
        print(f"mutants: {waivers} rows are waived, at most {MAX_WAIVED} may be")
        problems += 1
    print("mutants: " + ", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    print(f"mutants: logs in {WORK.relative_to(ROOT)}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
