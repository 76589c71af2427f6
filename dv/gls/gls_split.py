#!/usr/bin/env python3
"""Split a gve_top netlist by unit"""

import os
import re
import sys

MODULE_LINE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
UNIT_NAME = re.compile(r"^\\gve_([a-z]+)\$gve_top\.u_\1$")


def fail(message):
    print(f"gls split: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) < 4:
        fail("usage: gls_split.py NETLIST OUT_DIR UNIT...")
    netlist, out_dir = sys.argv[1:3]
    units = sys.argv[3:]
    os.makedirs(out_dir, exist_ok=True)

    # Give each kept unit a plain name, because it becomes a library of its own
    renames = {f"\\gve_{unit}$gve_top.u_{unit}": f"gls_{unit}" for unit in units}
    print(f"gls split: {netlist} into {out_dir}")

    # Write every module to the file of its unit, and gve_top to top.v
    written = {}
    out = None
    try:
        with open(netlist, encoding="utf-8") as source:
            for line in source:
                match = MODULE_LINE.match(line)
                if match:
                    name = match.group(1)
                    if name == "gve_top":
                        target = "top"
                    elif name in renames:
                        target = renames[name][len("gls_"):]
                    elif UNIT_NAME.match(name):
                        fail(f"unit module {name} is not in the unit list")
                    else:
                        fail(f"module {name} is neither gve_top nor a kept unit")
                    if target in written:
                        fail(f"module {name} comes twice")
                    out = open(os.path.join(out_dir, f"{target}.v"), "w", encoding="utf-8")
                    written[target] = 0
                    line = line.replace(name + " ", renames.get(name, name) + " ", 1)
                elif out is None:
                    continue
                elif target == "top":
                    words = line.split(maxsplit=1)
                    if words and words[0] in renames:
                        line = line.replace(words[0], renames[words[0]], 1)
                        written[target] += 1
                else:
                    written[target] += line.count("_ASAP7_75t_R ")
                out.write(line)
                if line.startswith("endmodule"):
                    out.close()
                    out = None
    except OSError as error:
        fail(f"cannot split {netlist}: {error}")
    if out is not None:
        fail(f"{netlist} ends inside a module")

    # Check that every unit and the top were found
    missing = [unit for unit in units + ["top"] if unit not in written]
    if missing:
        fail(f"{netlist} lacks {', '.join(missing)}")
    if written["top"] != len(units):
        fail(f"gve_top instantiates {written['top']} of the {len(units)} units")
    for unit in units:
        print(f"  gls_{unit:<8} {written[unit]:>8} cells")


if __name__ == "__main__":
    main()
