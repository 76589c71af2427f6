#!/usr/bin/env python3
# Mutant apply
"""Replace one line of a copied source with its mutant; fail if the line no longer holds the old text."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as source:
    lines = source.read().split("\n")
text = lines[number - 1]
if text.strip() != old:
    sys.exit(1)
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
with open(path, "w") as source:
    source.write("\n".join(lines))
