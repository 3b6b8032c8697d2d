"""Mutant runner"""

import os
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


def prepare(name):
    copy = WORK / name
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


def pytest(copy, test, log, build_only=False, timeout=None):
    env = dict(os.environ)
    env.pop("APL_SIM_BUILD_ONLY", None)
    if build_only:
        env["APL_SIM_BUILD_ONLY"] = "1"
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", test]
    with log.open("a") as output:
        # Run in its own session so that a timeout also ends the simulator
        process = subprocess.Popen(
            command, cwd=copy, env=env, stdout=output, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def baseline(test, index):
    log = WORK / f"base{index}.log"
    log.unlink(missing_ok=True)
    start = time.monotonic()
    code = pytest(prepare(f"base{index}"), test, log)
    seconds = time.monotonic() - start
    print(f"mutants: baseline {test} {'passed' if code == 0 else 'FAILED'} in {seconds:.0f} s", flush=True)
    return code == 0, seconds


def mutant(row, timeout):
    log = WORK / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    start = time.monotonic()
    copy = prepare(row["id"])

    # Plant the fault and build it
    if not plant(copy, row):
        result = "line gone"
    elif pytest(copy, row["test"], log, build_only=True) != 0:
        result = "build error"
    else:
        code = pytest(copy, row["test"], log, timeout=timeout)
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
    workers = os.cpu_count() or 1

    # Check that every named test passes on the unchanged design
    tests = sorted({row["test"] for row in rows})
    print(f"mutants: {len(rows)} rows, {len(tests)} tests, {workers} workers", flush=True)
    with ThreadPoolExecutor(workers) as pool:
        runs = dict(zip(tests, pool.map(baseline, tests, range(len(tests)))))

    # Allow three times the clean run plus a minute before calling a timeout
    with ThreadPoolExecutor(workers) as pool:
        jobs = {}
        for row in rows:
            passed, seconds = runs[row["test"]]
            if passed:
                jobs[row["id"]] = pool.submit(mutant, row, 3 * seconds + 60)
        results = {key: job.result() for key, job in jobs.items()}

    # Report every row that was not killed
    problems = 0
    counts = {}
    for row in rows:
        result = results.get(row["id"], "baseline failed")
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
