#!/usr/bin/env python3
# Mutant draw
"""Draw one-line RTL mutants over the units' source lines.

The candidate lines are shuffled by shuf with a seeded random source, and the
first lines of each class (control and data) are taken until the count is
reached. Each line gets the first operator of the fixed list that the seeded
generator picks among those that apply to it. The table is written once and
committed before any mutant is run; later draws append rows with new ids.
"""

import argparse
import pathlib
import random
import re
import subprocess
import sys
import tempfile

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("add_to_sub", r"(?<=\S) \+ (?=\S)", " - "),
    ("sub_to_add", r"(?<=\S) - (?=\S)", " + "),
    ("lt_to_le", r"(?<=\S) < (?=\S)", " <= "),
    ("gt_to_ge", r"(?<=\S) > (?=\S)", " >= "),
    ("ge_to_gt", r"(?<=\S) >= (?=\S)", " > "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("bitand_to_bitor", r"(?<=\S) & (?=\S)", " | "),
    ("bitor_to_bitand", r"(?<=\S) \| (?=\S)", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|valid|ready|state|busy|done|count|full|empty|req|grant|pending|stall|"
    r"hold|first|last|start|flush|push|pop|enable|_st\b|\bST_"
)

NOTE = ("# These rows are deliberate test bugs. Each is a one-line fault that the mutant scripts apply to a"
        " copy of the sources, never to the product.")

UNITS = ["regs", "fetch", "nbr", "intra", "xfm", "inv", "rate", "dec", "bin", "cabac", "pack", "common"]


def candidate_lines(root):
    """Yield (unit, path, line number, text) of every line an operator applies to."""
    for unit in UNITS:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            in_checks = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if in_checks:
                    if stripped.startswith("`endif"):
                        in_checks = False
                    continue
                code = stripped.split("//", 1)[0]
                if not code or code.startswith(("`", "import", "module", "parameter", "localparam", "input",
                                                "output", "typedef", ".")):
                    continue
                # Leave out reset conditions, which every test kills at once
                if "rst_n" in code:
                    continue
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    yield unit, path.relative_to(root).as_posix(), number, text


def shuffled(lines, seed):
    """Shuffle the candidate lines with shuf and a random source made from the seed."""
    generator = random.Random(seed)
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as keys:
        source.write(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
        source.flush()
        keys.write("".join(f"{index}\n" for index in range(len(lines))))
        keys.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}", keys.name], check=True,
                                capture_output=True, text=True)
    return [lines[int(index)] for index in result.stdout.split()]


def mutate(text, generator):
    """Apply one operator of the fixed list to the first place it matches."""
    code, comment = (text.split("//", 1) + [None])[:2]
    choices = [(name, pattern, new) for name, pattern, new in OPERATORS if re.search(pattern, code)]
    name, pattern, new = generator.choice(choices)
    mutated = re.sub(pattern, new, code, count=1)
    if comment is not None:
        mutated += "//" + comment
    return name, mutated


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", type=pathlib.Path, default=pathlib.Path("."))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    args = parser.parse_args()

    # Read the existing rows and notes so that a later draw only appends. Ids
    # of rows that left the table are named in the notes and never reused.
    existing = []
    notes = [NOTE]
    if args.table.exists():
        for row in args.table.read_text().splitlines():
            if row.startswith("#"):
                if row != NOTE:
                    notes.append(row)
            elif row.strip() and not row.startswith("id\t"):
                existing.append(row)
    taken = {tuple(row.split("\t")[2:4]) for row in existing}
    taken_text = {(row.split("\t")[2], row.split("\t")[6]) for row in existing}
    used_ids = [int(number) for number in re.findall(r"\bM(\d+)\b", "\n".join(existing + notes))]
    next_id = max(used_ids, default=0) + 1

    lines = list(candidate_lines(args.root))
    print(f"draw: {len(lines)} candidate lines in {len(UNITS)} units, seed {args.seed}")
    generator = random.Random(args.seed)
    # Keep half of the whole table in control logic
    control_rows = sum(1 for row in existing if row.split("\t")[4] == "control")
    control = min(args.count, max(0, (len(existing) + args.count) // 2 - control_rows))
    wanted = {"control": control, "data": args.count - control}
    rows = []
    for unit, path, number, text in shuffled(lines, args.seed):
        if (path, str(number)) in taken or (path, text.strip()) in taken_text:
            continue
        kind = "control" if CONTROL_WORDS.search(text.split("//", 1)[0]) else "data"
        if wanted[kind] == 0:
            continue
        wanted[kind] -= 1
        operator, new = mutate(text, generator)
        rows.append([f"M{next_id:02d}", unit, path, str(number), kind, operator, text.strip(), new.strip(),
                     "not run", "not run"])
        next_id += 1
        if not any(wanted.values()):
            break

    header = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tci"
    with args.table.open("w") as table:
        for note in notes:
            table.write(note + "\n")
        table.write(header + "\n")
        for row in existing:
            table.write(row + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"draw: wrote {len(rows)} new rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
