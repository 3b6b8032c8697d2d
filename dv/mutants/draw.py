"""Mutant line draw"""

import argparse
import re
import subprocess
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
RANDOM_SOURCE = ROOT / "dv" / "mutants" / "random_source.bin"
COLUMNS = ["id", "file", "line", "old", "new", "test", "waiver"]
HEADER = """\
# Mutant table. Every row is a deliberate test bug, planted only in a copy of the
# repository under build/mutants/<id>/ to show that the named test catches it.
# The product sources never carry these faults.
# Columns: id, file, line, old text, new text, test that catches it, waiver reason.
# The test is a pytest path or node, optionally followed by one cocotb test name.
# Rows come from draw.py and later draws only add rows. A row leaves the table only
# if it does not build or its line is gone. At most two rows carry a waiver reason.
"""

# Split statements into target and expression
ASSIGNMENT = re.compile(
    r"^(?P<head>\s*(?:assign\s+|\w+\s*:\s*)?[A-Za-z_][\w.]*(?:\[[^\]]*\])*\s*(?:<=|=)\s*)"
    r"(?P<expr>[^;]+)(?P<tail>;\s*)$"
)
CONDITION = re.compile(r"^(?P<head>\s*(?:end else )?if \()(?P<expr>.*)(?P<tail>\)(?: begin)?\s*)$")
DECLARATION = re.compile(
    r"^\s*(localparam|parameter|logic|wire|bit|int|integer|typedef|input|output|genvar|for)\b"
)
CONTROL_WORDS = {
    "valid", "ready", "state", "credit", "credits", "stall", "full", "empty", "grant",
    "busy", "done", "ptr", "req", "ack", "en", "enable", "start", "last", "count",
}
ZERO = re.compile(r"^('0|'d0|\d+'[bdh]0+|0)$")
ONE = re.compile(r"^('1|1'b1)$")

# Fault operators, tried in this order on the expression only
OPERATORS = [
    ("eq to ne", r"==", "!="),
    ("ne to eq", r"!=", "=="),
    ("and to or", r"&&", "||"),
    ("or to and", r"\|\|", "&&"),
    ("bitand to bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor to bitand", r"(?<![|])\|(?![|=])", "&"),
    ("step one to step zero", r"([+-]) 1'b1\b", r"\1 1'b0"),
    ("step one to step zero", r"([+-]) 1\b(?!')", r"\1 0"),
    ("lt to le", r"(?<![<])<(?![<=])", "<="),
    ("gt to ge", r"(?<![->])>(?![>=])", ">="),
    ("drop inversion", r"!(?!=)", ""),
]


def parse(text):
    if "//" in text or DECLARATION.match(text):
        return None, None
    for kind, pattern in (("assign", ASSIGNMENT), ("if", CONDITION)):
        match = pattern.match(text)
        if match and "unused" not in match["head"]:
            return kind, match
    return None, None


def faults(text):
    kind, match = parse(text)
    if not match:
        return []
    head, expr, tail = match["head"], match["expr"], match["tail"]
    found = []
    for name, pattern, replacement in OPERATORS:
        mutated = re.sub(pattern, replacement, expr, count=1)
        if mutated != expr:
            found.append((name, head + mutated + tail))
    if kind == "if":
        found.append(("invert condition", f"{head}!({expr}){tail}"))
    ternary = re.fullmatch(r"(?P<sel>[^?]+\? )(?P<a>[^?:]+) : (?P<b>[^?:]+)", expr)
    if ternary:
        found.append(("swap ternary arms", f"{head}{ternary['sel']}{ternary['b']} : {ternary['a']}{tail}"))
    if found or kind != "assign":
        return found

    # Fall back to a stuck value when no operator applies
    if not ZERO.match(expr.strip()):
        found.append(("constant zero", f"{head}'0{tail}"))
    if not ONE.match(expr.strip()):
        found.append(("constant one", f"{head}'1{tail}"))
    return found


def is_control(text):
    kind, _ = parse(text)
    words = {word.lower() for word in re.split(r"[^A-Za-z]+", text)}
    return kind == "if" or "?" in text or bool(words & CONTROL_WORDS)


def read_rows():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def shuffle(candidates, count):
    if count == 0 or not candidates:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("".join(f"{path}\t{number}\n" for path, number in candidates))
        listing.flush()
        drawn = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}", listing.name],
            check=True,
            capture_output=True,
            text=True,
        ).stdout.split("\n")
    return [(path, int(number)) for path, number in (line.split("\t") for line in drawn if line)]


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="pytest path that must catch the faults")
    parser.add_argument("units", nargs="+", help="RTL unit folders, such as rtl/front")
    args = parser.parse_args()

    # Collect candidate lines not yet in the table
    rows = read_rows()
    taken = {(row["file"], row["old"]) for row in rows}
    control, data = [], []
    for unit in args.units:
        for path in sorted((ROOT / unit).glob("**/*.sv")):
            relative = path.relative_to(ROOT).as_posix()
            for number, line in enumerate(path.read_text().splitlines(), 1):
                text = line.strip()
                if faults(line) and (relative, text) not in taken:
                    (control if is_control(line) else data).append((relative, number))
    print(f"draw: {len(control)} control and {len(data)} data lines in {' '.join(args.units)}")

    # Draw half from control logic
    control_count = min(len(control), max(args.count - len(data), (args.count + 1) // 2))
    drawn = shuffle(control, control_count) + shuffle(data, args.count - control_count)

    # Pick each fault and append the rows
    if not TABLE.exists():
        TABLE.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    number = max((int(row["id"][1:]) for row in rows), default=0)
    with TABLE.open("a") as table:
        for path, line_number in drawn:
            number += 1
            line = (ROOT / path).read_text().splitlines()[line_number - 1]
            choices = faults(line)
            name, new = choices[number % len(choices)]
            fields = [f"m{number:03d}", path, str(line_number), line.strip(), new.strip(), args.test, ""]
            table.write("\t".join(fields) + "\n")
            print(f"draw: m{number:03d} {path}:{line_number} {name}")


if __name__ == "__main__":
    main()
