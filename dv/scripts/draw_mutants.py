#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to dv/mutants.tsv.

Usage: draw_mutants.py COUNT SEED PREFIX=TEST [PREFIX=TEST ...]

Each RTL file belongs to the first prefix it matches. Ids continue from the
highest in the table or in dv/mutants_retired.txt, the rows that left it.

Half of the rows come from control lines and half from datapath lines. The
lines are drawn with shuf from every line of the named units where one of the
fixed operators applies, and each line gets the first operator that fits.
"""
import pathlib
import re
import subprocess
import sys

OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    (" <<< ", " << "),
    (" >>> ", " >> "),
]
CONTROL = re.compile(
    r"valid|ready|state|count|ptr|full|empty|credit|last|first|enable|busy|req|"
    r"grant|release|pending|live|drop|token|abort|flush|skip|done|start|commit")
SKIP = re.compile(
    r"^\s*(//|`|assert|assume|cover|property|localparam|parameter|input|output|"
    r"logic|typedef|import|module|function|task|else\s*\$|\$)|\$error|\$fatal|"
    r"\$display|disable iff|\|->|\|=>")
TABLE = pathlib.Path("dv/mutants.tsv")
RETIRED = pathlib.Path("dv/mutants_retired.txt")


def candidates(unit, test, claimed):
    rows = []
    for path in sorted(pathlib.Path("rtl").glob(f"{unit}*.sv")):
        if path in claimed:
            continue
        claimed.add(path)
        text = path.read_text().splitlines()
        if any("generated" in line.lower() for line in text[:5]):
            continue
        in_checks = False
        for number, line in enumerate(text, 1):
            if line.strip().startswith("`ifndef SYNTHESIS"):
                in_checks = True
            elif in_checks and line.strip().startswith("`endif"):
                in_checks = False
                continue
            if in_checks or SKIP.search(line) or text.count(line) != 1:
                continue
            for old, new in OPERATORS:
                if old in line:
                    mutated = line.replace(old, new, 1)
                    kind = "control" if CONTROL.search(line) else "data"
                    rows.append((kind, str(path), str(number), line, mutated, test))
                    break
    return rows


def shuf(rows, count, seed):
    if count <= 0 or not rows:
        return []
    lines = "\n".join("\t".join(row) for row in rows) + "\n"
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    seed_file = pathlib.Path("build/mutant_seed.bin")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input=lines, capture_output=True, text=True, check=True).stdout
    return [line.split("\t") for line in out.splitlines()]


def main():
    count = int(sys.argv[1])
    seed = sys.argv[2]
    pool = []
    claimed = set()
    for spec in sys.argv[3:]:
        unit, test = spec.split("=")
        pool += candidates(unit, test, claimed)
    known = set()
    if TABLE.exists():
        for line in TABLE.read_text().splitlines()[1:]:
            fields = line.split("\t")
            known.add((fields[2], fields[4]))
    pool = [row for row in pool if (row[1], row[3]) not in known]
    control = [row for row in pool if row[0] == "control"]
    data = [row for row in pool if row[0] == "data"]
    drawn = shuf(control, count // 2, seed) + shuf(data, count - count // 2, seed)
    if not TABLE.exists():
        TABLE.write_text("id\tkind\tfile\tline\told\tnew\ttest\n")
    # Ids of rows that left the table are never used again
    ids = [int(line.split("\t")[0][1:]) for line in TABLE.read_text().splitlines()[1:]]
    if RETIRED.exists():
        ids += [int(line.split()[0][1:]) for line in RETIRED.read_text().splitlines() if line.strip()]
    next_id = max(ids, default=0) + 1
    with TABLE.open("a") as table:
        for row in drawn:
            table.write(f"M{next_id:03d}\t" + "\t".join(row) + "\n")
            next_id += 1
    print(f"drew {len(drawn)} rows into {TABLE}")


if __name__ == "__main__":
    main()
