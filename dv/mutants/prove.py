"""Equivalence proofs of waived mutants"""

import resource
import subprocess
import sys
import time

from draw import ROOT, read_rows
from run import plant, prepare

PROOFS = ROOT / "dv" / "mutants" / "equivalent"
WORK = ROOT / "build" / "mutants-equivalent"


def prove(row):
    config = PROOFS / f"{row['id']}.eqy"
    if not config.exists():
        print(f"mutants-equivalent: {row['id']} is waived but has no proof in {config.relative_to(ROOT)}")
        return False

    # Plant the fault in a copy, as make mutants does
    copy = prepare(row["id"], WORK)
    if not plant(copy, row):
        print(f"mutants-equivalent: {row['id']} line gone from {row['file']}")
        return False

    # Point the proof at the repository and at the copy
    script = WORK / f"{row['id']}.eqy"
    script.write_text(config.read_text().format(gold=ROOT, gate=copy))
    workdir = WORK / f"{row['id']}_eqy"
    log = WORK / f"{row['id']}.log"
    print(f"mutants-equivalent: {row['id']} eqy on {row['file']}:{row['line']}", flush=True)

    # Run one solver at a time
    start = time.monotonic()
    with log.open("w") as output:
        code = subprocess.run(
            ["eqy", "-j", "1", "-f", "-d", str(workdir), str(script)], stdout=output, stderr=subprocess.STDOUT
        ).returncode
    seconds = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime

    # Count only a run that ends with every partition proved
    lines = log.read_text().splitlines()
    proved = code == 0 and bool(lines) and "DONE (PASS, rc=0)" in lines[-1]
    verdict = "proved" if proved else "NOT PROVED"
    print(f"mutants-equivalent: {row['id']} {verdict} in {seconds:.0f} s, {cpu:.0f} s CPU ({log.relative_to(ROOT)})")
    return proved


def main():
    rows = [row for row in read_rows() if row["waiver"]]
    if not rows:
        print("mutants-equivalent: no row is waived")
        return
    WORK.mkdir(parents=True, exist_ok=True)
    results = [prove(row) for row in rows]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
