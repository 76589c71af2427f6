#!/usr/bin/env python3
# Mutant apply
"""Replace one line of a copied source with its mutant.

The row's line number is tried first. When other changes have moved the line,
the old text is looked up in the same file and used if it occurs exactly once.
Exit status 0 means applied (the line used is printed), 2 means the line is
gone (the file is missing, or the old text occurs nowhere or more than once).
"""

import pathlib
import sys


def main():
    path, number, old, new = pathlib.Path(sys.argv[1]), int(sys.argv[2]), sys.argv[3], sys.argv[4]
    if not path.is_file():
        print(f"{path.name} is missing")
        return 2
    lines = path.read_text().split("\n")

    # Find the line, at its number or moved
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        index = number - 1
    else:
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            print(f"old text found {len(matches)} times in {path.name}")
            return 2
        index = matches[0]

    # Replace it with the same indentation
    text = lines[index]
    lines[index] = text[: len(text) - len(text.lstrip())] + new
    path.write_text("\n".join(lines))
    print(f"line {index + 1}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
